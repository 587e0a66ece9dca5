// Long random runs and resets under traffic, included in module tb

// Knobs of one long run, drawn once, and the Alloc-IDs it provisions
class olv_stress_plan;
  rand int unsigned tconts;
  rand int unsigned onus;
  rand int unsigned frames;
  rand int unsigned load_percent;
  rand int unsigned crc_permille;
  rand int unsigned lateness_max;
  rand int unsigned min_grant;
  rand int unsigned poll_interval;
  rand int unsigned deadline_percent;
  rand int unsigned ready_low;
  rand int unsigned events_max;
  rand int unsigned stall_percent;
  rand int unsigned reset_percent;
  int num_tcont;
  int num_onu;
  int frame_words;
  int deadline;
  int mean_words;
  int irq_enable;
  int ids[$];
  int aliases[$];

  constraint c_sizes {
    tconts inside {[4 : num_tcont]};
    onus inside {[2 : num_onu]};
    frames inside {[100 : 300]};
  }

  constraint c_knobs {
    load_percent inside {[20 : 250]};
    crc_permille inside {[0 : 150]};
    lateness_max inside {[0 : 2000]};
    min_grant inside {[1 : 64]};
    poll_interval inside {[1 : 16]};
    deadline_percent inside {[30 : 50]};
    ready_low inside {[20 : 90]};
    events_max inside {[1 : 8]};
    stall_percent inside {[3 : 15]};
    reset_percent inside {[4 : 12]};
  }

  // One Alloc-ID per slot used, and a second one for some of those slots
  function void post_randomize();
    int slots[$];
    int aliases_per_slot;
    aliases_per_slot = 16384 / num_tcont;
    deadline = frame_words * deadline_percent / 100;
    mean_words = frame_words * load_percent / 100 / tconts + 1;
    for (int slot = 0; slot < num_tcont; slot++) slots.push_back(slot);
    slots.shuffle();
    ids.delete();
    aliases.delete();
    for (int index = 0; index < tconts; index++) begin
      int first;
      int second;
      first = $urandom_range(aliases_per_slot - 1, 0);
      second = (first + $urandom_range(aliases_per_slot - 1, 1)) % aliases_per_slot;
      ids.push_back(slots[index] + num_tcont * first);
      if (index % 4 == 0) aliases.push_back(slots[index] + num_tcont * second);
    end
    irq_enable = 0;
  endfunction
endclass

// Alloc-ID for a table command: a provisioned one, or the other one of its slot
function automatic int stress_table_id(olv_stress_plan plan);
  if (plan.aliases.size() > 0 && $urandom_range(5, 0) == 0) begin
    return plan.aliases[$urandom_range(plan.aliases.size() - 1, 0)];
  end
  return plan.ids[$urandom_range(plan.ids.size() - 1, 0)];
endfunction

// Alloc-ID for a record or a hint, which may also be one the tables never held
function automatic int stress_any_id(olv_stress_plan plan);
  if ($urandom_range(5, 0) == 0) return $urandom_range(16383, 0);
  return stress_table_id(plan);
endfunction

// Until the given cycle of the current frame; 0 when the frame ended first
task automatic stress_wait_until(int offset, output bit reached);
  int frame;
  frame = env.frames_seen;
  while (env.frames_seen == frame && env.now - env.last_strobe_cycle < offset) begin
    @(negedge env.vif.clk);
  end
  reached = (env.frames_seen == frame);
endtask

// ---------------------------------------------------------------- provisioning

task automatic stress_tcont_new(olv_stress_plan plan, int alloc_id);
  int src;
  int fixed_rate;
  int assured_rate;
  int max_words;
  int weight;
  int roll;
  src = $urandom_range(2, 0);
  roll = $urandom_range(99, 0);
  if (roll < 60) fixed_rate = 0;
  else if (roll < 95) fixed_rate = $urandom_range(20 << 8, 1);
  else fixed_rate = $urandom_range((plan.frame_words / 6) << 8, 1);
  assured_rate = $urandom_range((2 * plan.mean_words) << 8, 0);
  max_words = ((fixed_rate + 255) >> 8);
  if ($urandom_range(9, 0) != 0) max_words += $urandom_range(3 * plan.mean_words + 100, 0);
  if (max_words > WordMax) max_words = WordMax;
  weight = ($urandom_range(9, 0) == 0) ? 0 : $urandom_range(8, 1);
  if ($urandom_range(19, 0) == 0) weight = $urandom_range(255, 9);
  env.tcont_set(alloc_id, $urandom_range(plan.onus - 1, 0), src, fixed_rate, assured_rate,
                max_words, weight, $urandom_range(1, 0));
  env.traffic(alloc_id, olv_traffic_e'($urandom_range(4, 0)), plan.mean_words);
endtask

// One field of a T-CONT's shadow copy changes, or a new T-CONT when the slot holds none
task automatic stress_tcont_change(olv_stress_plan plan, int alloc_id);
  olv_model_pkg::model_tcont_conf_t conf;
  conf = env.model.shadow_tcont[alloc_id%env.cfg.num_tcont];
  if (!conf.valid || conf.alloc_id != alloc_id) begin
    stress_tcont_new(plan, alloc_id);
    return;
  end
  case ($urandom_range(6, 0))
    0: conf.weight = $urandom_range(16, 0);
    1: begin
      conf.fixed_rate = $urandom_range(24 << 8, 0);
      if ($urandom_range(3, 0) != 0 && conf.max_words < ((conf.fixed_rate + 255) >> 8)) begin
        conf.max_words = (conf.fixed_rate + 255) >> 8;
      end
    end
    2: conf.assured_rate = $urandom_range((2 * plan.mean_words) << 8, 0);
    3: conf.max_words = $urandom_range(3 * plan.mean_words + 100, (conf.fixed_rate + 255) >> 8);
    4: conf.source = $urandom_range(2, 0);
    5: conf.onu = $urandom_range(plan.onus - 1, 0);
    default: conf.hint_enable = !conf.hint_enable;
  endcase
  env.tcont_set(alloc_id, conf.onu, conf.source, conf.fixed_rate, conf.assured_rate,
                conf.max_words, conf.weight, conf.hint_enable);
endtask

task automatic stress_params(olv_stress_plan plan);
  env.param_set(ParamMinGrant, plan.min_grant);
  env.param_set(ParamPollInterval, plan.poll_interval);
  env.param_set(ParamDeadline, plan.deadline);
endtask

// Profiles, parameters, ONUs and T-CONTs from scratch, then a commit
task automatic stress_provision(olv_stress_plan plan);
  for (int profile = 0; profile < env.cfg.num_profile; profile++) begin
    env.profile_set(profile, 4 * profile + $urandom_range(24, 0));
  end
  stress_params(plan);
  for (int onu = 0; onu < plan.onus; onu++) begin
    env.onu_set(onu, $urandom_range(env.cfg.num_profile - 1, 0), $urandom_range(9, 0) != 0);
  end
  foreach (plan.ids[index]) stress_tcont_new(plan, plan.ids[index]);
  env.commit();
endtask

// ---------------------------------------------------------------- stimulus

// Records one per cycle: current, late, very late and wrapped frames, CRC failures and
// Alloc-IDs that are not provisioned
function automatic void stress_records(olv_stress_plan plan, int count, int first_delay = 1);
  for (int index = 0; index < count; index++) begin
    int frame;
    int roll;
    int bufocc;
    roll = $urandom_range(99, 0);
    frame = env.current_frame();
    if (roll < 45) frame += 0;
    else if (roll < 65) frame -= 1;
    else if (roll < 75) frame -= $urandom_range(12, 2);
    else if (roll < 80) frame += 1;
    else if (roll < 85) frame -= 256;
    else if (roll < 90) frame -= 255;
    else frame = $urandom_range(65535, 0);
    bufocc = ($urandom_range(9, 0) == 0) ? $urandom_range(BufOccMax, 0) :
        $urandom_range(4 * plan.mean_words, 0);
    env.inject_status(stress_any_id(plan), frame & 'hFFFF, $urandom_range(3, 0) != 0, bufocc,
                      $urandom_range(9, 0) == 0, $urandom_range(2 * plan.mean_words, 0),
                      first_delay + index);
  end
endfunction

// Hints at every offset, legal or not
function automatic void stress_hints(olv_stress_plan plan, int count);
  for (int index = 0; index < count; index++) begin
    int words;
    words = ($urandom_range(19, 0) == 0) ? WordMax : $urandom_range(4 * plan.mean_words, 0);
    env.hint(stress_any_id(plan), $urandom_range(7, 0), words);
  end
endfunction

function automatic int stress_quiet_words(olv_stress_plan plan);
  int roll;
  int longest;
  roll = $urandom_range(99, 0);
  longest = 3 * plan.frame_words;
  if (longest > WordMax) longest = WordMax;
  if (roll < 10) return 0;
  if (roll < 50) return $urandom_range(plan.frame_words / 4, 1);
  if (roll < 80) return $urandom_range(plan.frame_words, plan.frame_words / 4);
  return $urandom_range(longest, plan.frame_words);
endfunction

// Commands the block must refuse, with a result code or PSLVERR
task automatic stress_bad_command(olv_stress_plan plan);
  bit pslverr;
  int unsigned value;
  int alloc_id;
  alloc_id = stress_table_id(plan);
  case ($urandom_range(8, 0))
    0: begin
      if (env.cfg.num_onu < 256) begin
        env.tcont_set(alloc_id, $urandom_range(255, env.cfg.num_onu), SourceReport, 0, 0, 10, 1);
      end
    end
    1: env.tcont_set(alloc_id, 0, 3, 0, 0, 10, 1);
    2: env.tcont_set(alloc_id, 0, SourceReport, (10 << 8) + 1, 0, 10, 1);
    3: env.tcont_del($urandom_range(16383, 0));
    4: env.command(OpParamSet, 3, $urandom_range(100, 0), 0, 0, pslverr);
    5: begin
      case ($urandom_range(2, 0))
        0: env.param_set(ParamMinGrant, $urandom_range(1, 0) ? 0 : 65536);
        1: env.param_set(ParamPollInterval, $urandom_range(1, 0) ? 0 : $urandom_range(1000, 256));
        default: env.param_set(ParamDeadline, $urandom_range(1, 0) ? 0 : DeadlineLimit + 1);
      endcase
    end
    6: env.reg_write(RegCmdOp, $urandom_range(1, 0) ? 0 : $urandom_range(15, 9), pslverr);
    7: begin
      if (env.cfg.num_onu < 256) env.command(OpReadOnu, $urandom_range(255, env.cfg.num_onu),
                                             0, 0, 0, pslverr);
    end
    default: begin
      if ($urandom_range(1, 0)) env.reg_read('h200 + 4 * $urandom_range(100, 0), value, pslverr);
      else env.reg_write('h090 + 4 * $urandom_range(27, 0), $urandom, pslverr);
    end
  endcase
endtask

// ---------------------------------------------------------------- register checks

// The map of this frame ended normally with room left before the strobe, so the model's
// counters and state are those the block shows
function automatic bit stress_check_point(int room);
  if (env.open_map == null || env.open_map.done_cycle < 0) return 0;
  if (env.open_map.status != 1 || env.open_map.abort_cycles.size() > 0) return 0;
  if (!env.open_map.predictable || env.commit_armed) return 0;
  return env.downstream.next_strobe - env.now > room;
endfunction

task automatic stress_checks(olv_stress_plan plan);
  int mask;
  if (!stress_check_point(800)) return;
  case ($urandom_range(11, 0))
    0: env.check_counters();
    1: env.check_cmd_result();
    2: env.check_frame_reg();
    3: env.check_quantum();
    4: env.check_live_regs();
    5: env.check_map_cycles();
    6, 7: env.check_tcont(stress_table_id(plan));
    8: env.check_onu($urandom_range(env.cfg.num_onu - 1, 0));
    9: begin
      plan.irq_enable = $urandom_range((1 << NumCounters) - 1, 0);
      env.write(RegIrqEnable, plan.irq_enable);
      env.check_irq(plan.irq_enable);
    end
    10: begin
      mask = $urandom_range((1 << NumCounters) - 1, 0);
      env.wait_quiet_point();
      env.write(RegIrqStatus, mask);
      env.release_inputs();
    end
    default: begin
      if ($urandom_range(1, 0)) env.clear_counter($urandom_range(NumCounters - 1, 0));
      else begin
        env.wait_quiet_point();
        env.write(RegMapCycles, 0);
        env.release_inputs();
      end
    end
  endcase
endtask

// Every register check, at the end of a run
task automatic stress_check_all(olv_stress_plan plan);
  env.check_counters();
  env.check_cmd_result();
  env.check_frame_reg();
  env.check_quantum();
  env.check_live_regs();
  env.check_map_cycles();
  env.check_irq(plan.irq_enable);
  foreach (plan.ids[index]) begin
    if (index < 4) env.check_tcont(plan.ids[index]);
  end
  env.check_onu($urandom_range(plan.onus - 1, 0));
endtask

// ---------------------------------------------------------------- events and frames

// One event under traffic. Without commits, the tables change in their shadow copies only.
task automatic stress_event(olv_stress_plan plan, bit commits);
  int status;
  bit pslverr;
  int kind;
  kind = $urandom_range(21, 0);
  if (env.verbose) $display("[%0d] stress event %0d", env.now, kind);
  case (kind)
    0, 1: stress_tcont_change(plan, stress_table_id(plan));
    2: stress_tcont_new(plan, stress_table_id(plan));
    3: env.tcont_del(stress_table_id(plan));
    4: env.onu_set($urandom_range(plan.onus - 1, 0), $urandom_range(env.cfg.num_profile - 1, 0),
                   $urandom_range(3, 0) != 0);
    5: env.profile_set($urandom_range(env.cfg.num_profile - 1, 0), $urandom_range(40, 0));
    6: begin
      int parameter_index;
      int value;
      parameter_index = $urandom_range(2, 0);
      case (parameter_index)
        0: value = $urandom_range(64, 1);
        1: value = $urandom_range(16, 1);
        default: value = plan.deadline - $urandom_range(plan.deadline / 8, 0);
      endcase
      if (env.verbose) $display("[%0d] parameter %0d set to %0d", env.now, parameter_index, value);
      env.param_set(parameter_index, value);
    end
    7, 8, 9: if (commits) env.commit();
    10: env.quiet_port($urandom_range(15, 0), stress_quiet_words(plan));
    11: env.quiet_apb($urandom_range(15, 0), stress_quiet_words(plan), status);
    12: begin
      env.quiet_both($urandom_range(15, 0), stress_quiet_words(plan), $urandom_range(15, 0),
                     stress_quiet_words(plan), status);
    end
    13: env.ploam($urandom_range(env.cfg.num_onu, 0));
    14, 15: stress_records(plan, $urandom_range(100, 1));
    16: begin
      if (env.cfg.co) stress_hints(plan, $urandom_range(60, 1));
      else stress_records(plan, $urandom_range(20, 1));
    end
    17: env.cfg.ready_percent = $urandom_range(100, plan.ready_low);
    18: env.command(OpReadTcont, stress_any_id(plan), env.args[1], env.args[2], env.args[3], pslverr);
    19: stress_bad_command(plan);
    default: stress_checks(plan);
  endcase
endtask

// Events at random cycles of the current frame, a third of them in the sweeps
task automatic stress_frame_events(olv_stress_plan plan, bit commits, int earliest = 0);
  int offsets[$];
  int count;
  bit reached;
  count = $urandom_range(plan.events_max, 0);
  for (int index = 0; index < count; index++) begin
    if ($urandom_range(2, 0) == 0) offsets.push_back($urandom_range(8 * env.cfg.num_tcont, 0));
    else offsets.push_back($urandom_range(env.cfg.frame_words - 1, 0));
  end
  offsets.sort();
  foreach (offsets[index]) begin
    if (offsets[index] < earliest) continue;
    stress_wait_until(offsets[index], reached);
    if (!reached) break;
    if (env.verbose) begin
      $display("[%0d] stress event in cycle %0d of frame %0d", env.now,
               env.now - env.last_strobe_cycle, env.current_frame());
    end
    stress_event(plan, commits);
  end
endtask

// Cycles a deficit read-back needs, with margin
function automatic int stress_resync_cycles();
  return 12 * env.population.tconts.size() + 400;
endfunction

// rec_ready held low across the deadline: the map is aborted and the fallback map follows once
// the stall ends. A shorter stall may end before the deadline and let the map finish.
task automatic stress_stall(olv_stress_plan plan);
  int deadline;
  int stall_from;
  int stall_to;
  int ready;
  bit reached;
  if (env.open_map == null) return;
  deadline = env.open_map.deadline;
  if (deadline + 600 + stress_resync_cycles() > env.cfg.frame_words) begin
    stress_frame_events(plan, 1);
    return;
  end
  ready = env.cfg.ready_percent;
  stall_from = deadline - 1;
  if (env.maps.size() > 0 && env.maps[$].done_cycle > 0 && env.maps[$].done_cycle < stall_from) begin
    stall_from = env.maps[$].done_cycle;
  end
  stall_from = $urandom_range(stall_from, 0);
  if ($urandom_range(3, 0) == 0) stall_to = $urandom_range(deadline - 1, stall_from);
  else stall_to = deadline + $urandom_range(150, 0);
  stress_wait_until(stall_from, reached);
  env.cfg.ready_percent = 0;
  stress_wait_until(stall_to, reached);
  env.cfg.ready_percent = ready;
  if (env.verbose) $display("[%0d] stall from cycle %0d to %0d", env.now, stall_from, stall_to);
  env.resync_deficits();
  stress_frame_events(plan, 1, int'(env.now - env.last_strobe_cycle));
endtask

// A deadline in the fixed sweep for a few frames, with the deficits read back after each. With
// +sweep_deadline it may also fall in the assured sweep, the surplus rounds or the pack. A cut
// there can leave assured fractions, poll ages and demands that depend on cycle timing, and the
// model then holds the maps to the invariants only, so we end such a spell with a reset.
task automatic stress_short_deadline(olv_stress_plan plan);
  int frames;
  int deadline;
  frames = $urandom_range(5, 2);
  if ($test$plusargs("sweep_deadline")) begin
    deadline = $urandom_range(7 * env.cfg.num_tcont, env.cfg.num_tcont / 2);
  end else begin
    deadline = $urandom_range(env.cfg.num_tcont / 2, 10);
  end
  if (env.verbose) $display("[%0d] deadline %0d for %0d frames", env.now, deadline, frames + 1);
  env.cfg.strict_map_done = 0;
  env.param_set(ParamDeadline, deadline);
  env.commit();
  repeat (frames) begin
    env.run_frames(1);
    env.resync_deficits();
    stress_frame_events(plan, 0, int'(env.now - env.last_strobe_cycle));
  end
  env.run_frames(1);
  env.resync_deficits();
  env.param_set(ParamDeadline, plan.deadline);
  env.commit();

  // The pass that commits a deadline still runs under the previous one
  repeat (3) begin
    env.run_frames(1);
    if (env.open_map.deadline == plan.deadline) break;
    env.resync_deficits();
  end
  if (env.model.abandoned) stress_renew(plan);
  env.check(env.open_map.deadline == plan.deadline, $sformatf(
            "pass after the restored deadline runs under %0d", env.open_map.deadline));
  env.cfg.strict_map_done = 1;
endtask

// ---------------------------------------------------------------- resets

// A reset of the block and provisioning from scratch, so the model knows all state again
task automatic stress_renew(olv_stress_plan plan);
  $display("[%0d] reset after a deadline cut left state to cycle timing", env.now);
  env.reset_dut($urandom_range(20, 1));
  env.wait_quiet_port();
  env.wait_hints();
  plan.irq_enable = 0;
  stress_provision(plan);
  env.run_frames(2);
endtask

// A register that reads a value the reset defines, and that value
function automatic void stress_reset_value(output int unsigned addr, output int unsigned value);
  value = 0;
  case ($urandom_range(10, 0))
    0: begin
      addr  = RegId;
      value = IdValue | (env.cfg.co << IdCoBit);
    end
    1: addr = RegStatus;
    2: addr = RegIrqStatus;
    3: addr = RegCmdResult;
    4: addr = RegResume;
    5: addr = RegQuantum;
    6: begin
      addr  = RegLiveParam;
      value = MinGrantReset | (PollIntervalReset << 16);
    end
    7: begin
      addr  = RegLiveDeadline;
      value = DeadlineReset;
    end
    8: addr = RegLiveOverhead0 + 4 * $urandom_range(env.cfg.num_profile - 1, 0);
    9: addr = RegCounter0 + 4 * $urandom_range(NumCounters - 1, 0);
    default: addr = RegIrqEnable;
  endcase
endfunction

// A strobe in the sweeps or the pack abandons the pass, and the maps after it are held to the
// invariants only until the reset that follows
task automatic stress_early_strobe(olv_stress_plan plan);
  int offset;
  bit reached;
  offset = $urandom_range(6 * env.cfg.num_tcont, 1);
  if (env.maps.size() > 0 && env.maps[$].done_cycle > 0) begin
    offset = $urandom_range(env.maps[$].done_cycle, 1);
  end
  env.cfg.strict_map_done = 0;
  stress_wait_until(offset, reached);
  env.force_strobe($urandom_range(20, 2));
  $display("[%0d] early strobe after cycle %0d of frame %0d", env.now, offset,
           env.current_frame());
  repeat ($urandom_range(3, 1)) begin
    env.run_frames(1);
    stress_frame_events(plan, 1);
  end
  env.run_frames(1);
endtask

// Reset in a chosen phase of the pass: after a commit, in the fixed, assured or surplus sweep,
// while records stream out, or under a stream of hints or records
task automatic stress_reset(olv_stress_plan plan);
  string phases[8] = '{"commit", "fixed sweep", "assured sweep", "surplus", "records", "hints",
                       "anywhere", "frames after an early strobe"};
  int phase;
  int offset;
  int sweep;
  int hold;
  int ready;
  int unsigned addr;
  int unsigned value;
  longint released;
  olv_apb_item item;
  bit reached;

  sweep = env.cfg.num_tcont;
  ready = env.cfg.ready_percent;
  phase = $urandom_range(7, 0);
  offset = 0;
  case (phase)
    0: begin
      stress_tcont_change(plan, stress_table_id(plan));
      env.commit();
      env.run_frames(1);
      offset = $urandom_range(sweep + 16, 0);
    end
    1: offset = $urandom_range(sweep + 8, 0);
    2: offset = sweep + $urandom_range(sweep, 0);
    3: offset = 2 * sweep + $urandom_range(4 * sweep, 0);
    4: begin
      env.cfg.ready_percent = 10;
      env.run_frames(1);
      while (env.open_map == null || (env.open_map.first_record_cycle < 0 &&
                                      env.open_map.done_cycle < 0)) begin
        @(negedge env.vif.clk);
      end
      offset = int'(env.now - env.last_strobe_cycle) + $urandom_range(40, 0);
    end
    5: begin
      if (env.cfg.co) stress_hints(plan, $urandom_range(2000, 200));
      else stress_records(plan, 100);
      offset = int'(env.now - env.last_strobe_cycle) + $urandom_range(150, 1);
    end
    6: offset = $urandom_range(env.cfg.frame_words - 1, 0);
    default: begin
      stress_early_strobe(plan);
      offset = $urandom_range(env.cfg.frame_words - 1, 0);
    end
  endcase
  stress_wait_until(offset, reached);
  hold = $urandom_range(20, 1);
  $display("[%0d] reset in the %s, cycle %0d of frame %0d, held %0d cycles", env.now,
           phases[phase], env.now - env.last_strobe_cycle, env.current_frame(), hold);

  @(negedge env.vif.clk);
  env.vif.rst_n = 1'b0;
  env.wait_cycles(hold);
  env.vif.rst_n = 1'b1;
  env.cfg.ready_percent = ready;

  // Every port in the first cycle out of reset. A write there is a command, which queues
  // until initialization ends, a PLOAMu request, or a command argument.
  @(negedge env.vif.clk);
  env.cfg.strict_map_done = 1;
  released = env.release_cycle;
  stress_reset_value(addr, value);
  item = new();
  item.write = ($urandom_range(2, 0) == 0);
  if (item.write) begin
    case ($urandom_range(2, 0))
      0: begin
        item.addr  = RegCmdOp;
        item.wdata = $urandom_range(OpReadOnu, OpTcontSet);
      end
      1: begin
        item.addr  = RegPloamReq;
        item.wdata = $urandom_range(env.cfg.num_onu - 1, 0);
      end
      default: begin
        item.addr  = RegCmdArg0 + 4 * $urandom_range(NumCmdArgs - 1, 0);
        item.wdata = $urandom;
      end
    endcase
  end else begin
    item.addr = addr;
  end
  env.apb.pending.push_back(item);
  if ($urandom_range(2, 0) != 0) env.force_strobe(2);
  else env.force_strobe(2 * env.cfg.num_tcont + 100 + $urandom_range(env.cfg.frame_words / 2, 0));
  stress_records(plan, $urandom_range(3, 1), 2);
  env.quiet_port($urandom_range(15, 2), $urandom_range(env.cfg.frame_words, 1));
  if (env.cfg.co) env.hint(stress_any_id(plan), $urandom_range(4, 2), $urandom_range(500, 1));
  while (!item.done) @(negedge env.vif.clk);
  env.check(item.setup_cycle == released + 2, "APB access not in the first cycle out of reset");
  if (!item.write) begin
    env.check(item.rdata == value, $sformatf(
              "register 0x%03x reads 0x%08x in the first cycle out of reset, expected 0x%08x",
              addr,
              item.rdata,
              value
              ));
  end else begin
    env.check(!item.pslverr, $sformatf(
              "PSLVERR writing 0x%03x in the first cycle out of reset", item.addr));
  end

  env.wait_init();
  env.wait_quiet_port();
  env.wait_hints();
  plan.irq_enable = 0;
  stress_provision(plan);
endtask

// ---------------------------------------------------------------- runs

// With +watch=<Alloc-ID>, prints the model's state of that T-CONT after each pass and the records
// of each map as seen and as the model expected them. The process is forked in every run, so a
// seed draws the same stimulus with and without the plusarg.
task automatic stress_watch();
  int alloc_id = -1;
  void'($value$plusargs("watch=%d", alloc_id));
  fork
    model_rec_t expected[$];
    forever begin
      olv_model_pkg::model_slot_t state;
      olv_model_pkg::model_tcont_conf_t conf;
      @(negedge env.vif.clk);
      if (alloc_id < 0 || !env.running || env.now != env.last_strobe_cycle + 1) continue;
      if (env.maps.size() > 0) begin
        foreach (env.maps[$].records[index]) begin
          $display("  seen     %s", olv_scoreboard_pkg::record_text(env.maps[$].records[index]));
        end
        foreach (expected[index]) begin
          $display("  expected %s", olv_scoreboard_pkg::record_text(expected[index]));
        end
      end
      expected = env.expected_normal;
      state = env.model.slot_state[alloc_id%env.cfg.num_tcont];
      conf = env.model.live_tcont[alloc_id%env.cfg.num_tcont];
      $display(
          "watch, frame %0d: live valid %0d Alloc-ID %0d ONU %0d source %0d fixed 0x%0x assured 0x%0x maximum %0d weight %0d",
          env.current_frame(), conf.valid, conf.alloc_id, conf.onu, conf.source, conf.fixed_rate,
          conf.assured_rate, conf.max_words, conf.weight);
      $display(
          "watch, frame %0d: demand %0d report age %0d poll age %0d fractions %0d %0d deficit %0d history %0d %0d %0d grant %0d fixed part %0d surplus %0d",
          env.current_frame(), state.demand, state.report_age, state.poll_age,
          state.fixed_fraction, state.assured_fraction, state.deficit, state.history[0],
          state.history[1], state.history[2], state.grant, state.grant_fixed, state.surplus);
      $display(
          "watch, frame %0d: quantum %0d minimum grant %0d poll interval %0d shortfall %0d room %0d resume %0d open %0d",
          env.current_frame(), env.model.latest_quantum, env.model.live_param.min_grant,
          env.model.live_param.poll_interval, env.model.pass_shortfall, env.model.room,
          env.model.resume, env.model.turn_open);
    end
  join_none
endtask


function automatic olv_stress_plan stress_plan();
  olv_stress_plan plan;
  plan = new();
  plan.num_tcont = env.cfg.num_tcont;
  plan.num_onu = env.cfg.num_onu;
  plan.frame_words = env.cfg.frame_words;
  if (!plan.randomize()) $fatal(1, "stress plan could not be drawn");
  $display(
      "stress plan: %0d T-CONTs on %0d ONUs, %0d frames, load %0d%%, deadline %0d, ready from %0d%%, CRC %0d per mille, lateness %0d",
      plan.tconts, plan.onus, plan.frames, plan.load_percent, plan.deadline, plan.ready_low,
      plan.crc_permille, plan.lateness_max);
  env.cfg.crc_permille = plan.crc_permille;
  env.cfg.lateness_max = plan.lateness_max;
  env.cfg.watchdog_cycles = 4 * (longint'(plan.frames) + 40) * env.cfg.frame_words;
  return plan;
endfunction

// The frames of a run: events at random cycles, stalls, short deadlines and, when asked, resets
task automatic stress_run(olv_stress_plan plan, int frames, bit resets);
  int stalls = 0;
  int shorts = 0;
  int reset_count = 0;
  for (int frame = 0; frame < frames; frame++) begin
    int roll;
    roll = $urandom_range(99, 0);
    env.run_frames(1);
    if (resets && roll < plan.reset_percent) begin
      stress_reset(plan);
      reset_count++;
    end else if (env.commit_armed) begin
      stress_frame_events(plan, 1);
    end else if (roll < plan.reset_percent + plan.stall_percent) begin
      stress_stall(plan);
      stalls++;
    end else if (roll < plan.reset_percent + plan.stall_percent + 2) begin
      stress_short_deadline(plan);
      shorts++;
    end else begin
      stress_frame_events(plan, 1);
    end
  end
  $display("stress run: %0d frames, %0d stalls, %0d short-deadline spells, %0d resets", frames,
           stalls, shorts, reset_count);
endtask

// The settled end of a run: no stall, every input answered, then every register check
task automatic stress_finish(olv_stress_plan plan);
  env.cfg.ready_percent = 100;
  env.wait_quiet_port();
  env.wait_hints();
  env.commit();
  env.run_frames(4);
  stress_check_all(plan);
endtask

task automatic test_stress_random();
  olv_stress_plan plan;
  plan = stress_plan();
  stress_watch();
  env.start();
  stress_provision(plan);
  env.run_frames(2);
  stress_run(plan, plan.frames, 0);
  stress_finish(plan);
endtask

task automatic test_stress_reset();
  olv_stress_plan plan;
  plan = stress_plan();
  stress_watch();
  env.start();
  stress_provision(plan);
  env.run_frames(2);
  stress_reset(plan);
  stress_run(plan, plan.frames, 1);
  stress_finish(plan);
endtask

// Full size over a few frames, one reset in half the seeds
task automatic test_stress_full();
  olv_stress_plan plan;
  plan = stress_plan();
  plan.frames = 8;
  env.cfg.watchdog_cycles = 40 * longint'(env.cfg.frame_words);
  stress_watch();
  env.start();
  stress_provision(plan);
  env.run_frames(2);
  stress_run(plan, plan.frames, 0);
  if ($urandom_range(1, 0)) begin
    env.run_frames(1);
    stress_reset(plan);
    env.run_frames(2);
  end
  stress_finish(plan);
endtask

// ---------------------------------------------------------------- PLOAMu requests under churn

// Kinds of T-CONT in the churn runs. A hinted one can open a burst in the co build only, and the
// last three never can.
typedef enum int {
  ChurnFixed,
  ChurnReport,
  ChurnMonitor,
  ChurnHinted,
  ChurnZeroRate,
  ChurnZeroMaximum,
  ChurnBareHint
} churn_kind_e;

// Every PLOAM_REQ write of a churn run, in order, and the accepted ones not yet known to be
// retired, by ONU, as the cycles of their access phases
olv_apb_item churn_items[$];
longint churn_written[int][$];
longint churn_reset_cycle;
int churn_seen_items;
int churn_live_onu[];

// Figures for the log
int churn_taken;
int churn_refused;
int churn_strobe_writes;
int churn_init_writes;
int churn_withdrawn;
int churn_carried;
int churn_resets;
int churn_double_resets;
int churn_abandons;
int churn_deadlines;

function automatic churn_kind_e churn_kind();
  int roll;
  roll = $urandom_range(99, 0);
  if (roll < 25) return ChurnFixed;
  if (roll < 43) return ChurnReport;
  if (roll < 56) return ChurnMonitor;
  if (roll < 70) return ChurnHinted;
  if (roll < 80) return ChurnZeroRate;
  if (roll < 90) return ChurnZeroMaximum;
  return ChurnBareHint;
endfunction

task automatic churn_tcont(olv_stress_plan plan, int alloc_id, int onu);
  int fixed_rate;
  int assured_rate;
  int max_words;
  int weight;
  max_words = $urandom_range(3 * plan.mean_words + 20, 1);
  if (max_words > WordMax - 40) max_words = WordMax - 40;
  weight = $urandom_range(8, 0);
  assured_rate = $urandom_range(1, 0) ? 0 : $urandom_range((2 * plan.mean_words) << 8, 1);
  case (churn_kind())
    ChurnFixed: begin
      // A rate below one word opens a burst only every few frames, one of 1 every 256
      case ($urandom_range(3, 0))
        0: fixed_rate = 1;
        1: fixed_rate = $urandom_range(255, 2);
        default: fixed_rate = $urandom_range(12 << 8, 256);
      endcase
      env.tcont_set(alloc_id, onu, SourceFixed, fixed_rate, assured_rate,
                    max_words + ((fixed_rate + 255) >> 8), weight, $urandom_range(1, 0));
    end
    ChurnReport: begin
      env.tcont_set(alloc_id, onu, SourceReport, 0, assured_rate,
                    $urandom_range(3, 0) == 0 ? 0 : max_words, weight, $urandom_range(1, 0));
    end
    ChurnMonitor: begin
      env.tcont_set(alloc_id, onu, SourceMonitor, 0, assured_rate, max_words, weight,
                    $urandom_range(1, 0));
    end
    ChurnHinted: begin
      if (assured_rate == 0 && weight == 0) weight = $urandom_range(8, 1);
      env.tcont_set(alloc_id, onu, SourceFixed, 0, assured_rate, max_words, weight, 1);
    end
    ChurnZeroRate: begin
      env.tcont_set(alloc_id, onu, SourceFixed, 0, assured_rate, max_words, weight, 0);
    end
    ChurnZeroMaximum: begin
      env.tcont_set(alloc_id, onu, SourceMonitor, 0, assured_rate, 0, weight, $urandom_range(1, 0));
    end
    default: begin
      if ($urandom_range(1, 0)) env.tcont_set(alloc_id, onu, SourceFixed, 0, 0, max_words, 0, 1);
      else env.tcont_set(alloc_id, onu, SourceFixed, 0, assured_rate, 0, weight, 1);
    end
  endcase
  env.traffic(alloc_id, olv_traffic_e'($urandom_range(4, 0)), plan.mean_words);
endtask

function automatic int churn_id(olv_stress_plan plan);
  return plan.ids[$urandom_range(plan.ids.size() - 1, 0)];
endfunction

// ONU of a request: mostly one of the churned ONUs, sometimes one that already has a request,
// any ONU, or one beyond num_onu
function automatic int churn_request_onu(olv_stress_plan plan);
  int roll;
  roll = $urandom_range(99, 0);
  if (roll < 4 && env.cfg.num_onu < 256) return $urandom_range(255, env.cfg.num_onu);
  if (roll < 12) return $urandom_range(env.cfg.num_onu - 1, 0);
  if (roll < 30 && env.model.ploam_table.size() > 0) begin
    return env.model.ploam_table[$urandom_range(env.model.ploam_table.size() - 1, 0)].onu;
  end
  return $urandom_range(plan.onus - 1, 0);
endfunction

// PLOAM_REQ writes queued at once; they run back to back, one every two cycles
function automatic void churn_ploam_queue(int onus[$]);
  foreach (onus[index]) begin
    olv_apb_item item;
    item = new();
    item.write = 1;
    item.addr = RegPloamReq;
    item.wdata = onus[index];
    env.apb.pending.push_back(item);
    churn_items.push_back(item);
  end
endfunction

task automatic churn_ploam_wait();
  while (env.apb.current != null || env.apb.pending.size() > 0) @(negedge env.vif.clk);
endtask

task automatic churn_ploam(int onu, output bit pslverr);
  int onus[$];
  onus.push_back(onu);
  churn_ploam_queue(onus);
  churn_ploam_wait();
  pslverr = churn_items[$].pslverr;
endtask

task automatic churn_ploam_burst(olv_stress_plan plan);
  int onus  [$];
  int count;
  count = ($urandom_range(4, 0) == 0) ? $urandom_range(env.cfg.ploam_depth + 2, 4) :
      $urandom_range(3, 1);
  repeat (count) onus.push_back(churn_request_onu(plan));
  churn_ploam_queue(onus);
  churn_ploam_wait();
endtask

// Writes for the ONUs of requests that the pass in progress withdraws, back to back, so that
// some fall just before the end of its fixed sweep and some after. A request written after the
// strobe stays, merged or taken anew.
task automatic churn_ploam_doomed(olv_stress_plan plan);
  int doomed[$];
  int onus[$];
  foreach (env.model.ploam_table[index]) begin
    if (env.model.ploam_table[index].doomed) doomed.push_back(env.model.ploam_table[index].onu);
  end
  if (doomed.size() == 0) begin
    churn_ploam_burst(plan);
    return;
  end
  repeat ($urandom_range(16, 6)) onus.push_back(doomed[$urandom_range(doomed.size() - 1, 0)]);
  churn_ploam_queue(onus);
  churn_ploam_wait();
endtask

// Two writes whose access phases fall two cycles apart from `first` on. A first cycle at the
// strobe or two cycles before it puts one of them in the strobe's cycle. One of them often names
// the ONU of a request charged in the map that this strobe ends.
task automatic churn_ploam_at(olv_stress_plan plan, longint first);
  int onus[$];
  churn_ploam_wait();
  if (env.now > first - 3) return;
  onus.push_back(churn_request_onu(plan));
  onus.push_back(churn_request_onu(plan));
  foreach (env.model.ploam_table[index]) begin
    if (env.model.ploam_table[index].charged && $urandom_range(1, 0)) begin
      onus[$urandom_range(1, 0)] = env.model.ploam_table[index].onu;
      break;
    end
  end
  while (env.now < first - 3) @(negedge env.vif.clk);
  churn_ploam_queue(onus);
  churn_ploam_wait();
  while (env.now <= first + 2) @(negedge env.vif.clk);
  for (int index = churn_items.size() - 2; index < churn_items.size(); index++) begin
    if (churn_items[index].done_cycle == env.last_strobe_cycle) churn_strobe_writes++;
  end
endtask

// ONUs 0 to plan.onus-1 get the T-CONTs of the run, the others none
task automatic churn_provision(olv_stress_plan plan);
  for (int profile = 0; profile < env.cfg.num_profile; profile++) begin
    env.profile_set(profile, 4 * profile + $urandom_range(24, 0));
  end
  stress_params(plan);
  for (int onu = 0; onu < plan.onus; onu++) begin
    env.onu_set(onu, $urandom_range(env.cfg.num_profile - 1, 0), $urandom_range(9, 0) != 0);
  end
  foreach (plan.ids[index]) churn_tcont(plan, plan.ids[index], $urandom_range(plan.onus - 1, 0));
  env.commit();
endtask

// Hints for random T-CONTs, legal offsets mostly
function automatic void churn_hints(olv_stress_plan plan, int count);
  repeat (count) begin
    int offset;
    offset = ($urandom_range(5, 0) == 0) ? $urandom_range(7, 0) : $urandom_range(4, 2);
    env.hint(churn_id(plan), offset, $urandom_range(4 * plan.mean_words, 0));
  end
endfunction

task automatic churn_event(olv_stress_plan plan, bit commits);
  int roll;
  roll = $urandom_range(99, 0);
  if (env.verbose) $display("[%0d] churn event %0d", env.now, roll);
  if (roll < 30) churn_ploam_burst(plan);
  else if (roll < 40) begin
    env.onu_set($urandom_range(plan.onus - 1, 0), $urandom_range(env.cfg.num_profile - 1, 0),
                $urandom_range(2, 0) != 0);
  end else if (roll < 52) churn_tcont(plan, churn_id(plan), $urandom_range(plan.onus - 1, 0));
  else if (roll < 58) env.tcont_del(churn_id(plan));
  else if (roll < 70) begin
    if (commits) env.commit();
  end else if (roll < 74) env.quiet_port($urandom_range(15, 0), stress_quiet_words(plan));
  else if (roll < 80) stress_records(plan, $urandom_range(40, 1));
  else if (roll < 84) begin
    if (env.cfg.co) churn_hints(plan, $urandom_range(30, 1));
    else stress_records(plan, $urandom_range(10, 1));
  end else if (roll < 88) env.cfg.ready_percent = $urandom_range(100, plan.ready_low);
  else if (roll < 91) begin
    if ($urandom_range(1, 0)) env.param_set(ParamMinGrant, $urandom_range(64, 1));
    else env.param_set(ParamPollInterval, $urandom_range(16, 1));
  end else stress_checks(plan);
endtask

// Events at random cycles of the current frame, a third of them in the sweeps, and often one
// run of requests about the end of the fixed sweep
task automatic churn_frame_events(olv_stress_plan plan, bit commits, int earliest = 0);
  int offsets[$];
  int sweep_end;
  int count;
  bit reached;
  count = $urandom_range(plan.events_max, 0);
  for (int index = 0; index < count; index++) begin
    if ($urandom_range(2, 0) == 0) offsets.push_back(2 * $urandom_range(8 * env.cfg.num_tcont, 0));
    else offsets.push_back(2 * $urandom_range(env.cfg.frame_words - 1, 0));
  end
  if ($urandom_range(1, 0)) begin
    sweep_end = defects_abandon_sweep_end(env.last_strobe_cycle);
    offsets.push_back(2 * (sweep_end + $urandom_range(60, 0) - 50) + 1);
  end
  offsets.sort();
  foreach (offsets[index]) begin
    if (offsets[index] / 2 < earliest) continue;
    stress_wait_until(offsets[index] / 2, reached);
    if (!reached) break;
    if (offsets[index] % 2) churn_ploam_doomed(plan);
    else churn_event(plan, commits);
  end
endtask

// A frame of events that ends with requests about the strobe, often behind a commit that the
// next pass makes live
task automatic churn_frame(olv_stress_plan plan);
  longint strobe;
  bit reached;
  churn_frame_events(plan, 1);
  if ($urandom_range(1, 0) || env.commit_armed) return;
  strobe = env.downstream.next_strobe;
  if (strobe - env.now < 120) return;
  stress_wait_until(env.cfg.frame_words - 100, reached);
  if (!reached) return;
  if ($urandom_range(1, 0)) begin
    if ($urandom_range(1, 0))
      env.onu_set($urandom_range(plan.onus - 1, 0), 0, $urandom_range(1, 0));
    else churn_tcont(plan, churn_id(plan), $urandom_range(plan.onus - 1, 0));
    env.commit();
  end
  churn_ploam_at(plan, strobe + $urandom_range(3, 0) - 3);
endtask

// A strobe abandons the pass that has just started: in its fixed sweep, about the end of it, or
// later. Whether that pass withdrew a request is left to timing, and so are the slots it did not
// reach, so its maps and those after it are held to the invariants until the reset that ends
// the spell. Every PLOAM_REQ answer is still checked.
task automatic churn_abandon(olv_stress_plan plan);
  int sweep_end;
  int cut;
  int elapsed;
  env.cfg.strict_map_done = 0;
  sweep_end = defects_abandon_sweep_end(env.last_strobe_cycle);
  case ($urandom_range(2, 0))
    0: cut = sweep_end + $urandom_range(80, 0) - 40;
    1: cut = $urandom_range(sweep_end, 3);
    default: cut = sweep_end + $urandom_range(4 * env.cfg.num_tcont, 0);
  endcase
  elapsed = int'(env.now - env.last_strobe_cycle);
  if (cut < elapsed + 3) cut = elapsed + 3;
  env.force_strobe(cut - elapsed);
  churn_abandons++;
  $display("[%0d] churn: early strobe in cycle %0d of frame %0d, the fixed sweep ends about %0d",
           env.now, cut, env.current_frame(), sweep_end);
  if ($urandom_range(1, 0)) churn_ploam_burst(plan);
  env.run_frames(1);
  repeat ($urandom_range(2, 1)) begin
    churn_frame_events(plan, 1);
    env.run_frames(1);
  end
  churn_reset(plan);
endtask

// A map deadline in the fixed sweep for a few frames, or anywhere in the pass. No commit is
// pushed meanwhile, so the deficits can be read back after each map. A cut after the fixed sweep
// can leave state to timing, and the spell then ends with a reset.
task automatic churn_short_deadline(olv_stress_plan plan);
  int frames;
  int deadline;
  frames = $urandom_range(4, 1);
  if ($urandom_range(1, 0)) deadline = $urandom_range(7 * env.cfg.num_tcont, env.cfg.num_tcont / 2);
  else deadline = $urandom_range(env.cfg.num_tcont / 2, 10);
  $display("[%0d] churn: deadline %0d for %0d frames", env.now, deadline, frames + 1);
  churn_deadlines++;
  env.cfg.strict_map_done = 0;
  env.param_set(ParamDeadline, deadline);
  env.commit();
  repeat (frames) begin
    env.run_frames(1);
    env.resync_deficits();
    churn_frame_events(plan, 0, int'(env.now - env.last_strobe_cycle));
  end
  env.run_frames(1);
  env.resync_deficits();
  env.param_set(ParamDeadline, plan.deadline);
  env.commit();
  repeat (3) begin
    env.run_frames(1);
    if (env.open_map.deadline == plan.deadline) break;
    env.resync_deficits();
  end
  env.check(env.open_map.deadline == plan.deadline, $sformatf(
            "pass after the restored deadline runs under %0d", env.open_map.deadline));
  if (env.model.abandoned) churn_reset(plan);
  env.cfg.strict_map_done = 1;
endtask

// rec_ready held low across the deadline, so the pass ends with its fallback map, which carries
// only the PLOAMu charged in the fixed sweep. Requests charged later stay pending.
task automatic churn_stall(olv_stress_plan plan);
  int deadline;
  int stall_from;
  int stall_to;
  int ready;
  bit reached;
  deadline = env.open_map.deadline;
  if (deadline + 600 + stress_resync_cycles() > env.cfg.frame_words) begin
    churn_frame(plan);
    return;
  end
  ready = env.cfg.ready_percent;
  stall_from = deadline - 1;
  if (env.maps.size() > 0 && env.maps[$].done_cycle > 0 && env.maps[$].done_cycle < stall_from) begin
    stall_from = env.maps[$].done_cycle;
  end
  stall_from = $urandom_range(stall_from, 0);
  stall_to   = deadline + $urandom_range(150, 0);
  if ($urandom_range(1, 0)) churn_ploam_burst(plan);
  stress_wait_until(stall_from, reached);
  env.cfg.ready_percent = 0;
  stress_wait_until(stall_to, reached);
  env.cfg.ready_percent = ready;
  env.resync_deficits();
  churn_frame_events(plan, 1, int'(env.now - env.last_strobe_cycle));
endtask

// Requests for distinct ONUs until the model's table is full, and one more
function automatic void churn_fill();
  int onus[$];
  int order[$];
  for (int onu = 0; onu < env.cfg.num_onu; onu++) order.push_back(onu);
  order.shuffle();
  foreach (order[index]) begin
    if (onus.size() > env.cfg.ploam_depth) break;
    if (!env.model.ploam_pending(order[index])) onus.push_back(order[index]);
  end
  churn_ploam_queue(onus);
endfunction

// Reset in a phase of the pass with requests in flight, rst_n low for 1 to 20 cycles and, in a
// third of the cases, once more after 1 to 8 cycles high. A PLOAM_REQ write, or another access,
// in the first cycle out of reset and more requests during the initialization sweep, which find
// the table empty.
task automatic churn_reset(olv_stress_plan plan);
  string phases[6] = '{
      "pack",
      "fixed sweep",
      "sweeps",
      "strobe",
      "anywhere",
      "frame after an early strobe"
  };
  int phase;
  int offset;
  int hold;
  int gap;
  int ready;
  int onus[$];
  longint released;
  olv_apb_item item;
  bit first_access;
  bit reached;

  ready  = env.cfg.ready_percent;
  phase  = $urandom_range(5, 0);
  offset = $urandom_range(env.cfg.frame_words - 1, 0);
  case (phase)
    0: begin
      env.cfg.ready_percent = 10;
      env.run_frames(1);
      while (env.open_map == null || (env.downstream.held.size() == 0 &&
                                      env.open_map.done_cycle < 0)) begin
        @(negedge env.vif.clk);
      end
      offset = int'(env.now - env.last_strobe_cycle) + $urandom_range(60, 0);
    end
    1: offset = $urandom_range(2 * env.cfg.num_tcont + 12, 0);
    2: offset = 2 * env.cfg.num_tcont + $urandom_range(5 * env.cfg.num_tcont, 0);
    3: offset = env.cfg.frame_words - $urandom_range(4, 0);
    4: ;
    default: begin
      env.cfg.strict_map_done = 0;
      env.force_strobe($urandom_range(6 * env.cfg.num_tcont, 3));
      env.run_frames(1);
    end
  endcase
  if ($urandom_range(2, 0) == 0) churn_fill();
  else if ($urandom_range(1, 0)) begin
    repeat ($urandom_range(4, 1)) onus.push_back(churn_request_onu(plan));
    churn_ploam_queue(onus);
  end
  stress_wait_until(offset, reached);
  hold = $urandom_range(20, 1);
  gap  = ($urandom_range(2, 0) == 0) ? $urandom_range(8, 1) : 0;
  $display("[%0d] churn: reset in the %s, cycle %0d of frame %0d, held %0d cycles%s", env.now,
           phases[phase], env.now - env.last_strobe_cycle, env.current_frame(), hold,
           gap > 0 ? $sformatf(", again after %0d cycles", gap) : "");
  churn_resets++;

  @(negedge env.vif.clk);
  env.vif.rst_n = 1'b0;
  env.wait_cycles(hold);
  env.vif.rst_n = 1'b1;
  if (gap > 0) begin
    churn_double_resets++;
    env.wait_cycles(gap);
    env.vif.rst_n = 1'b0;
    env.wait_cycles($urandom_range(6, 1));
    env.vif.rst_n = 1'b1;
  end
  env.cfg.ready_percent = ready;

  // First cycle out of reset, unless an access from before the reset takes it
  @(negedge env.vif.clk);
  env.cfg.strict_map_done = 1;
  released = env.release_cycle;
  first_access = env.apb.current == null && env.apb.pending.size() == 0;
  item = new();
  item.write = 1;
  if ($urandom_range(3, 0) != 0) begin
    item.addr  = RegPloamReq;
    item.wdata = churn_request_onu(plan);
  end else begin
    item.addr  = RegCmdArg0 + 4 * $urandom_range(NumCmdArgs - 1, 0);
    item.wdata = $urandom;
  end
  if (first_access) begin
    env.apb.pending.push_back(item);
    if (item.addr == RegPloamReq) churn_items.push_back(item);
  end
  if ($urandom_range(2, 0) != 0) env.force_strobe(2);
  else env.force_strobe(2 * env.cfg.num_tcont + 100 + $urandom_range(env.cfg.frame_words / 2, 0));

  // Requests for distinct ONUs during the initialization sweep, up to one more than the table
  // holds
  onus.delete();
  for (int onu = 0; onu < env.cfg.num_onu; onu++) onus.push_back(onu);
  onus.shuffle();
  onus = onus[0:$urandom_range(env.cfg.ploam_depth, 0)];
  churn_init_writes += onus.size();
  churn_ploam_queue(onus);
  stress_records(plan, $urandom_range(3, 1), 2);
  env.quiet_port($urandom_range(15, 2), $urandom_range(env.cfg.frame_words, 1));
  if (env.cfg.co) env.hint(churn_id(plan), $urandom_range(4, 2), $urandom_range(500, 1));
  if (first_access) begin
    while (!item.done) @(negedge env.vif.clk);
    env.check(item.setup_cycle == released + 2, $sformatf(
              "write of 0x%03x in cycle %0d, the first cycle out of reset is %0d",
              item.addr,
              item.setup_cycle,
              released + 2
              ));
  end
  churn_ploam_wait();

  env.wait_init();
  env.wait_quiet_port();
  env.wait_hints();
  plan.irq_enable = 0;
  churn_provision(plan);
endtask

// Bookkeeping of the accepted requests, apart from the model. A burst can carry PLOAMu only for
// an ONU with a request accepted after the latest reset and before the strobe of the map's pass,
// and not yet retired by the strobe after a map that carried it. A write in that strobe's own
// cycle stays.
task automatic churn_watch();
  int closed;
  closed = env.maps.size();
  forever begin
    @(negedge env.vif.clk);
    while (churn_seen_items < churn_items.size() && churn_items[churn_seen_items].done) begin
      olv_apb_item item;
      item = churn_items[churn_seen_items];
      churn_seen_items++;
      if (env.verbose) begin
        $display("[%0d] churn: PLOAM_REQ for ONU %0d in cycle %0d, PSLVERR %b", env.now,
                 item.wdata, item.done_cycle, item.pslverr);
      end
      if (item.pslverr) churn_refused++;
      else begin
        churn_taken++;
        churn_written[item.wdata[7:0]].push_back(item.done_cycle);
      end
    end
    if (env.in_reset) begin
      churn_written.delete();
      churn_reset_cycle = env.now;
    end

    // A map closes at a strobe; the pass that has just started withdraws the requests the model
    // marked
    while (closed < env.maps.size()) begin
      olv_map_result map;
      bit carried[int];
      map = env.maps[closed];
      closed++;
      if (map.status == 0 || map.strobe_cycle <= churn_reset_cycle) continue;
      foreach (map.records[index]) begin
        int onu;
        bit pending;
        if (!map.records[index].ploam) continue;
        onu = churn_live_onu[map.records[index].alloc_id % env.cfg.num_tcont];
        pending = 0;
        if (churn_written.exists(onu)) begin
          longint cycles[$];
          cycles = churn_written[onu];
          foreach (cycles[write]) if (cycles[write] < map.strobe_cycle) pending = 1;
        end
        env.check(pending, $sformatf(
                  "map %0d: Alloc-ID %0d of ONU %0d carries PLOAMu with no request accepted before cycle %0d",
                  (map.frame + 1) % 65536,
                  map.records[index].alloc_id,
                  onu,
                  map.strobe_cycle
                  ));
        carried[onu] = 1;
        churn_carried++;
      end
      foreach (carried[onu]) begin
        if (!churn_written.exists(onu)) continue;
        for (int write = churn_written[onu].size() - 1; write >= 0; write--) begin
          if (churn_written[onu][write] < env.last_strobe_cycle) churn_written[onu].delete(write);
        end
      end
    end
    // The ONUs of the slots as the pass that has just started holds them live
    if (env.running && env.now == env.last_strobe_cycle) begin
      churn_live_onu = new[env.cfg.num_tcont];
      foreach (churn_live_onu[slot]) churn_live_onu[slot] = env.model.live_tcont[slot].onu;
      foreach (env.model.ploam_table[index]) begin
        if (env.model.ploam_table[index].doomed) churn_withdrawn++;
      end
    end
  end
endtask

// No map_abort while rst_n is low or in the three cycles after its release. The environment
// checks the one at the fourth edge.
task automatic churn_watch_abort();
  int since;
  since = 1000;
  forever begin
    @(posedge env.vif.clk);
    if (env.vif.rst_n !== 1'b1) since = 0;
    else if (since < 1000) since++;
    if (env.vif.map_abort === 1'b1 && since < 4) begin
      env.error($sformatf("map_abort %0d cycles after the release of rst_n (0 while it is low)",
                          since));
    end
  end
endtask

// Every churned ONU active with one fixed T-CONT of 2 words, the others with none. Four maps
// later every request has been served or withdrawn, so a full table's worth of requests after a
// map_done is taken, one more refused, and the next map carries PLOAMu on exactly those bursts.
task automatic churn_settle(olv_stress_plan plan);
  int onu_of[int];
  int asked[int];
  int order[$];
  int frame;
  bit pslverr;
  olv_map_result map;
  env.cfg.ready_percent = 100;
  env.wait_quiet_port();
  env.wait_hints();
  if (env.model.abandoned) churn_reset(plan);
  foreach (plan.ids[index]) begin
    if (index < plan.onus) begin
      env.tcont_set(plan.ids[index], index, SourceFixed, 2 << 8, 0, 2, 0);
      env.traffic(plan.ids[index], TrafficIdle, 0);
      onu_of[plan.ids[index]] = index;
    end else begin
      env.tcont_del(plan.ids[index]);
    end
  end
  for (int onu = 0; onu < plan.onus; onu++) env.onu_set(onu, 0, 1);
  env.param_set(ParamDeadline, plan.deadline);
  env.commit();
  repeat (24) begin
    if (env.model.quiet_windows.size() == 0) break;
    env.run_frames(1);
  end
  env.run_frames(4);
  env.wait_map_done();
  frame = env.current_frame();

  for (int onu = 0; onu < plan.onus; onu++) order.push_back(onu);
  order.shuffle();
  foreach (order[index]) begin
    if (index > env.cfg.ploam_depth) break;
    churn_ploam(order[index], pslverr);
    env.check(pslverr == (index == env.cfg.ploam_depth), $sformatf(
              "settled PLOAM_REQ %0d for ONU %0d: PSLVERR %b", index, order[index], pslverr));
    if (index < env.cfg.ploam_depth) asked[order[index]] = 1;
  end
  churn_ploam(order[0], pslverr);
  env.check(!pslverr, $sformatf("settled PLOAM_REQ merged for ONU %0d: PSLVERR", order[0]));
  env.check(env.current_frame() == frame, "the settled requests spilled into the next frame");
  env.run_frames(2);
  env.wait_map_done();
  for (int step = 1; step <= 2; step++) begin
    map = review_map(frame + step);
    if (!review_normal(map, "ploam settle")) continue;
    for (int onu = 0; onu < plan.onus; onu++) begin
      int seen;
      seen = review_ploam(map, onu_of, onu);
      env.check(seen == (step == 1 && asked.exists(onu) ? 1 : 0), $sformatf(
                "settled map %0d: ONU %0d has PLOAMu %0d (-1 is no burst)",
                (map.frame + 1) % 65536,
                onu,
                seen
                ));
    end
  end
  stress_check_all(plan);
endtask

// Random PLOAM_REQ writes against ONU activation, T-CONT provisioning and deletion, commits,
// quiet windows, early strobes, deadline cuts and resets. With `resets` the block is also reset
// in random phases, often twice in a row.
task automatic churn_run(bit resets);
  olv_stress_plan plan;
  int reset_percent;
  plan = stress_plan();
  plan.onus = $urandom_range(env.cfg.ploam_depth + 8, env.cfg.ploam_depth + 2);
  if (plan.onus > env.cfg.num_onu) plan.onus = env.cfg.num_onu;
  plan.tconts = $urandom_range(3 * plan.onus, plan.onus);
  if (plan.tconts > env.cfg.num_tcont) plan.tconts = env.cfg.num_tcont;
  if (env.cfg.num_tcont > 64) plan.frames = $urandom_range(50, 30);
  else plan.frames = $urandom_range(160, 80);
  plan.post_randomize();
  plan.aliases.delete();
  reset_percent = resets ? 8 : 0;
  env.cfg.watchdog_cycles = 8 * (longint'(plan.frames) + 60) * env.cfg.frame_words;
  $display("churn: %0d T-CONTs on ONUs 0 to %0d, %0d frames", plan.tconts, plan.onus - 1,
           plan.frames);
  churn_reset_cycle = 0;
  fork
    churn_watch();
    churn_watch_abort();
  join_none
  env.start();
  churn_provision(plan);
  env.run_frames(2);
  for (int frame = 0; frame < plan.frames; frame++) begin
    int roll;
    roll = $urandom_range(99, 0);
    env.run_frames(1);
    if (roll < reset_percent) churn_reset(plan);
    else if (roll < reset_percent + 5) churn_abandon(plan);
    else if (env.commit_armed) churn_frame(plan);
    else if (roll < reset_percent + 10) churn_short_deadline(plan);
    else if (roll < reset_percent + 18) churn_stall(plan);
    else churn_frame(plan);
  end
  churn_settle(plan);
  $display(
      "churn: PLOAM_REQ taken %0d, refused %0d, at a strobe %0d, during initialization %0d, marked for withdrawal %0d, PLOAMu carried %0d",
      churn_taken, churn_refused, churn_strobe_writes, churn_init_writes, churn_withdrawn,
      churn_carried);
  $display("churn: %0d resets (%0d twice), %0d early strobes, %0d deadline spells", churn_resets,
           churn_double_resets, churn_abandons, churn_deadlines);
endtask

task automatic test_ploam_churn();
  churn_run(0);
endtask

task automatic test_ploam_churn_reset();
  churn_run(1);
endtask

task automatic run_stress_test(string name, output bit matched);
  matched = 1;
  case (name)
    "stress_random": test_stress_random();
    "stress_reset": test_stress_reset();
    "stress_full": test_stress_full();
    "ploam_churn": test_ploam_churn();
    "ploam_churn_reset": test_ploam_churn_reset();
    default: matched = 0;
  endcase
endtask
