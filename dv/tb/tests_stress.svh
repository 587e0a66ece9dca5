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

task automatic run_stress_test(string name, output bit matched);
  matched = 1;
  case (name)
    "stress_random": test_stress_random();
    "stress_reset": test_stress_reset();
    "stress_full": test_stress_full();
    default: matched = 0;
  endcase
endtask
