// Directed tests of requests that meet on one address or resource, included in module tb

// Timing helpers

// Return at the negedge that follows the posedge of `cycle`
task automatic meet_until(longint cycle);
  if (env.now > cycle) begin
    env.error($sformatf("timed step for cycle %0d came late, in cycle %0d", cycle, env.now));
  end
  while (env.now < cycle) @(negedge env.vif.clk);
endtask

// The same with no complaint when that cycle has passed
task automatic meet_after(longint cycle);
  while (env.now < cycle) @(negedge env.vif.clk);
endtask

// Cycle of the next strobe, as the framer will drive it
function automatic longint meet_strobe();
  return env.downstream.next_strobe;
endfunction

// Queue an APB write now; its access phase falls three cycles later when the bus is idle
function automatic olv_apb_item meet_apb_post(int unsigned addr, int unsigned data);
  olv_apb_item item;
  if (env.apb.current != null || env.apb.pending.size() > 0) begin
    env.error($sformatf("APB busy when a timed write to 0x%03x was queued", addr));
  end
  item = new();
  item.write = 1;
  item.addr = addr;
  item.wdata = data;
  env.apb.pending.push_back(item);
  return item;
endfunction

task automatic meet_apb_wait(olv_apb_item item, longint cycle);
  while (!item.done) @(negedge env.vif.clk);
  env.check(item.done_cycle == cycle, $sformatf(
            "APB write to 0x%03x completed in cycle %0d, planned for %0d",
            item.addr,
            item.done_cycle,
            cycle
            ));
endtask

// APB write whose access phase is in `cycle`
task automatic meet_apb_at(longint cycle, int unsigned addr, int unsigned data,
                           output bit pslverr);
  olv_apb_item item;
  meet_until(cycle - 3);
  item = meet_apb_post(addr, data);
  meet_apb_wait(item, cycle);
  pslverr = item.pslverr;
endtask

// Status record driven in `cycle`; call at least two cycles ahead
function automatic void meet_status_at(longint cycle, int alloc_id, int st_frame, int bufocc,
                                       bit crc_fail = 0);
  if (cycle - env.now < 2) begin
    env.error($sformatf("status record for cycle %0d scheduled in cycle %0d", cycle, env.now));
  end
  env.inject_status(alloc_id, st_frame % 65536, 1, bufocc, crc_fail, 0, int'(cycle - env.now));
endfunction

// Every T-CONT the test provisions is muted, so the only records are the ones it injects
function automatic void meet_mute(int alloc_id);
  olv_tcont tcont;
  tcont = env.population.get(alloc_id);
  tcont.mute = 1;
endfunction

// Data words of an Alloc-ID in the map built in `frame`; -1 with no record, -2 with no normal map
function automatic int meet_data(int frame, int alloc_id);
  olv_map_result map;
  map = review_map(frame);
  if (map == null || map.status != 1) return -2;
  return review_data(map, alloc_id);
endfunction

// Whether the burst of the map built in `frame` that holds `alloc_id` carries PLOAMu;
// -1 with no record
function automatic int meet_ploam_of(int frame, int alloc_id);
  olv_map_result map;
  map = review_map(frame);
  if (map == null) return -1;
  foreach (map.records[index]) begin
    if (map.records[index].alloc_id == alloc_id) return map.records[index].ploam;
  end
  return -1;
endfunction

// StartTime of the first record of the map built in `frame`, -1 with none
function automatic int meet_first_start(int frame);
  olv_map_result map;
  map = review_map(frame);
  if (map == null || map.records.size() == 0) return -1;
  return map.records[0].start;
endfunction

// Status records against the sweeps

// Report-sourced T-CONT in every slot, all muted, each slot's reports injected by the test
task automatic meet_intake_provision(output int alloc_of[]);
  alloc_of = new[env.cfg.num_tcont];
  setup_profiles();
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % 4, 1);
  for (int slot = 0; slot < env.cfg.num_tcont; slot++) begin
    alloc_of[slot] = slot + env.cfg.num_tcont * (slot % 3);
    env.tcont_set(alloc_of[slot], slot % env.cfg.num_onu, SourceReport, 0, 400 << 8, 2000,
                  slot % 3);
    meet_mute(alloc_of[slot]);
  end
  env.commit();
endtask

// One report per cycle for every slot over the start of the frame that begins at `strobe`,
// starting two cycles before it. In cycle strobe+t the slot is (t - phase) * stride modulo N,
// so over the frames the slot being stored passes the slot that the fixed sweep reads.
function automatic void meet_intake_burst(longint strobe, int phase, int stride, int alloc_of[],
                                          int bufocc_max, int round);
  int count;
  int frame;
  count = env.cfg.num_tcont;
  frame = env.current_frame();
  for (int step = -2; step < count; step++) begin
    int slot;
    int st_frame;
    int bufocc;
    longint cycle;
    cycle = strobe + step;
    slot  = ((step - phase) * stride + 4 * count) % count;

    // In odd rounds the second record of each side of the strobe replaces the first
    if (round % 2 == 1 && (step == -1 || step == 1)) begin
      slot = ((step - 1 - phase) * stride + 4 * count) % count;
    end

    // Records in the old frame report its own burst; the rest report the new frame or the one
    // before it, which the next fixed sweep takes with age 1 or 2
    if (step < 0) st_frame = frame;
    else st_frame = frame + 1 - ((slot + round) % 5 == 0);
    bufocc = (slot * 13 + round * 29 + step) % (bufocc_max + 1);
    meet_status_at(cycle, alloc_of[slot], st_frame + 65536, bufocc, (slot + round) % 11 == 0);
  end
endfunction

task automatic test_meet_intake();
  int alloc_of[];
  int count;
  int bufocc_max;
  int rounds;
  count = env.cfg.num_tcont;
  rounds = (count > 64) ? 10 : 26;

  // Room for every grant: no shortfall and no surplus cut in the way of the reports
  bufocc_max = (env.cfg.frame_words - env.cfg.num_onu * 50) / count - 4;
  if (bufocc_max > 40) bufocc_max = 40;
  env.start();
  meet_intake_provision(alloc_of);
  env.run_frames(3);

  for (int round = 0; round < rounds; round++) begin
    longint strobe;
    int phase;
    int stride;
    int renewed_of[int];
    phase  = (count > 64) ? round * 3 : round;
    stride = (round % 4 == 3) ? 3 : 1;
    env.wait_map_done();

    // Renew a few slots by a commit whose phase runs while the records stream in
    if (round % 6 == 5) begin
      for (int index = 0; index < 4; index++) begin
        int slot;
        int renewed;
        slot = (round * 5 + index * 7) % count;
        renewed = (alloc_of[slot] + count) % 16384;
        env.tcont_del(alloc_of[slot]);
        env.tcont_set(renewed, slot % env.cfg.num_onu, SourceReport, 0, 400 << 8, 2000, 1);
        meet_mute(renewed);
        renewed_of[slot] = renewed;

        // Half of them keep reporting under the former Alloc-ID for one frame
        if (index % 2 == 0) alloc_of[slot] = renewed;
      end
      env.commit();
    end
    strobe = meet_strobe();
    meet_until(strobe - 8);
    meet_intake_burst(strobe, phase, stride, alloc_of, bufocc_max, round);
    meet_until(strobe - 1);
    env.check(env.vif.st_valid === 1'b1, "no status record driven in the cycle of the strobe");
    env.run_frames(1);
    foreach (renewed_of[slot]) alloc_of[slot] = renewed_of[slot];
  end
  env.run_frames(3);
  env.check_counters();
  env.check_tcont(alloc_of[0]);
  env.check_tcont(alloc_of[1]);
  env.check_tcont(alloc_of[count-1]);
endtask

// Reports around a commit that deprovisions or renews their slot, in the cycles before and
// after its strobe: the Alloc-ID check is made against the live copy when the fixed sweep
// consumes the report, after the commit phase
task automatic meet_read_counter(int index, output int value);
  int unsigned word;
  env.read(RegCounter0 + 4 * index, word);
  value = word[15:0];
endtask

task automatic test_meet_deprov_edge();
  int count;
  count = env.cfg.num_tcont;
  env.start();
  setup_profiles();
  for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);
  for (int round = 0; round < 3; round++) begin
    int base;
    int frame;
    int dropped_before;
    int dropped_after;
    int data;
    longint strobe;
    base = 10 + 8 * round;
    for (int index = 0; index < 4; index++) begin
      env.tcont_set(base + index, index, SourceReport, 0, 300 << 8, 2000, 1);
      meet_mute(base + index);
    end
    env.commit();
    env.run_frames(3);

    // Slot base+0 renewed, base+1 deleted, base+2 and base+3 renewed
    env.wait_map_done();
    env.tcont_del(base);
    env.tcont_set(base + count, 0, SourceReport, 0, 300 << 8, 2000, 1);
    env.tcont_del(base + 1);
    env.tcont_del(base + 2);
    env.tcont_set(base + 2 + count, 2, SourceReport, 0, 300 << 8, 2000, 1);
    env.tcont_del(base + 3);
    env.tcont_set(base + 3 + count, 3, SourceReport, 0, 300 << 8, 2000, 1);
    env.commit();
    for (int index = 0; index < 4; index++) meet_mute(base + index + count);
    meet_read_counter(CntDropUnprov, dropped_before);

    // The deleted Alloc-ID and the new owner just before the strobe, the former owner and the new
    // owner in the strobe's cycle and the one after
    strobe = meet_strobe();
    meet_until(strobe - 6);
    frame = env.current_frame();
    meet_status_at(strobe - 2, base + 1, frame + 65536, 30);
    meet_status_at(strobe - 1, base + count, frame + 65536, 40 + round);
    meet_status_at(strobe, base + 2, frame + 1, 50);
    meet_status_at(strobe + 1 + round, base + 3 + count, frame + 1, 60 + round);
    meet_after(strobe + 2);
    env.wait_map_done();
    meet_read_counter(CntDropUnprov, dropped_after);
    env.check(dropped_after == dropped_before + 1, $sformatf(
              "reports before the strobe: DROP_UNPROV went from %0d to %0d, expected one more",
              dropped_before,
              dropped_after
              ));
    data = meet_data(frame + 1, base + count);
    env.check(data == 40 + round, $sformatf(
              "report for the new owner %0d before the strobe: %0d data words, expected %0d",
              base + count,
              data,
              40 + round
              ));
    env.run_frames(1);
    env.wait_map_done();
    meet_read_counter(CntDropUnprov, dropped_after);
    env.check(dropped_after == dropped_before + 2, $sformatf(
              "reports after the strobe: DROP_UNPROV went from %0d to %0d, expected two more",
              dropped_before,
              dropped_after
              ));
    data = meet_data(frame + 2, base + 3 + count);
    env.check(data == 60 + round, $sformatf(
              "report for the new owner %0d after the strobe: %0d data words, expected %0d",
              base + 3 + count,
              data,
              60 + round
              ));
    env.run_frames(1);
    env.check_tcont(base + count);
    env.check_tcont(base + 2);
  end
  env.check_counters();
endtask

// Shadow writes against the sweeps on one slot: TCONT_SETs pushed while the sweeps run, each
// for about the slot the sweep is visiting, must change the shadow copy alone and leave the live
// copy and the dynamic state of the pass untouched
task automatic test_meet_write_sweep();
  int count;
  int rounds;
  count = env.cfg.num_tcont;
  rounds = (count > 64) ? 6 : 12;
  env.start();
  setup_profiles();
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % 4, 1);
  for (int slot = 0; slot < count; slot++) begin
    env.tcont_set(slot, slot % env.cfg.num_onu, slot % 5 == 4 ? SourceMonitor : SourceReport,
                  (slot % 3) << 7, (8 + slot % 16) << 8, 400, 1 + slot % 4);
    env.traffic(slot, TrafficRandom, 12 + slot % 9);
  end
  env.commit();
  env.run_frames(3);

  for (int round = 0; round < rounds; round++) begin
    int lag;
    int pushed = 0;
    longint strobe;
    lag = (count > 64) ? 40 * round : 4 * round;
    env.run_frames(1);
    strobe = env.last_strobe_cycle;
    while (env.open_map.first_record_cycle < 0 && env.open_map.done_cycle < 0 &&
           env.now - strobe < env.cfg.frame_words / 2) begin
      int slot;
      slot = int'((env.now - strobe + count * 8 - lag) % count);
      env.tcont_set(slot, slot % env.cfg.num_onu, slot % 5 == 4 ? SourceMonitor : SourceReport,
                    ((slot + round) % 3) << 7, (8 + (slot + round) % 16) << 8, 400 + round,
                    1 + (slot + round) % 4);
      pushed++;
    end
    $display("round %0d: %0d shadow writes during the sweeps, slot lag %0d", round, pushed, lag);

    // Every third round the writes go live
    if (round % 3 == 2) env.commit();
  end
  env.commit();
  env.run_frames(2);
  for (int slot = 0; slot < count; slot += count / 8) env.check_tcont(slot);
  env.check_tcont(count - 1);
  env.check_counters();
  env.check_quantum();
endtask

// Commits against table writes and queued reads

// Eight report-sourced T-CONTs with traffic on ONUs 0 to 3
task automatic meet_base_provision();
  setup_profiles();
  for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);
  for (int index = 0; index < 8; index++) begin
    env.tcont_set(index * 3, index % 4, SourceReport, (index % 3) << 8, (30 + 5 * index) << 8, 1500,
                  1 + index % 3);
    env.traffic(index * 3, TrafficRandom, 60);
  end
  env.commit();
endtask

// A COMMIT written in the cycle before the strobe goes live at it; one written in the strobe's
// own cycle or later waits for the next strobe
task automatic test_meet_commit_edge();
  int offsets[6] = '{-1, 0, 1, -2, 2, -3};
  int live_min_grant = MinGrantReset;
  bit pslverr;
  env.start();
  meet_base_provision();
  env.run_frames(3);

  foreach (offsets[attempt]) begin
    int alloc_id;
    int min_grant;
    int frame;
    int data;
    int unsigned value;
    longint strobe;
    alloc_id = 40 + attempt;
    min_grant = 20 + attempt;
    env.wait_map_done();
    env.tcont_set(alloc_id, attempt % 4, SourceFixed, (5 + attempt) << 8, 0, 100, 0);
    env.traffic(alloc_id, TrafficBacklog, 0);
    env.param_set(ParamMinGrant, min_grant);
    strobe = meet_strobe();
    meet_apb_at(strobe + offsets[attempt], RegCmdOp, OpCommit, pslverr);
    env.check(!pslverr, "PSLVERR on a COMMIT");
    meet_after(strobe + 3);
    frame = env.current_frame();
    env.wait_map_done();

    // Live or not for the map built from this strobe
    env.read(RegLiveParam, value);
    env.check(value[15:0] == (offsets[attempt] < 0 ? min_grant : live_min_grant), $sformatf(
              "COMMIT in cycle %0d of the strobe: LIVE_PARAM minimum grant %0d after it",
              offsets[attempt],
              value[15:0]
              ));
    live_min_grant = min_grant;
    data = meet_data(frame, alloc_id);
    env.check(data == (offsets[attempt] < 0 ? 5 + attempt : -1), $sformatf(
              "COMMIT in cycle %0d of the strobe: new T-CONT %0d has %0d data words in map %0d",
              offsets[attempt],
              alloc_id,
              data,
              frame + 1
              ));
    env.run_frames(1);
    env.wait_map_done();
    env.read(RegLiveParam, value);
    env.check(value[15:0] == min_grant, $sformatf(
              "LIVE_PARAM minimum grant %0d a frame after the COMMIT, expected %0d",
              value[15:0],
              min_grant
              ));
    env.check(meet_data(env.current_frame(), alloc_id) == 5 + attempt, $sformatf(
              "new fixed T-CONT %0d missing a frame after its COMMIT", alloc_id));
  end
  env.check_live_regs();
  env.check_cmd_result();
  env.check_counters();
endtask

// STATUS fields of the command queue
// A read_done of -1 is not checked
task automatic meet_check_queue(int entries, bit commit_queued, int read_done, string label);
  int unsigned status;
  env.read(RegStatus, status);
  env.check(status[StatusQueueLsb+:StatusQueueW] == entries, $sformatf(
            "%s: STATUS shows %0d queue entries, expected %0d",
            label,
            status[StatusQueueLsb+:StatusQueueW],
            entries
            ));
  env.check(status[StatusCommitQueued] == commit_queued, $sformatf(
            "%s: STATUS commit queued %b, expected %b", label, status[StatusCommitQueued],
            commit_queued));
  env.check(read_done < 0 || status[StatusReadDone] == read_done, $sformatf(
            "%s: STATUS read done %b, expected %b", label, status[StatusReadDone], read_done));
endtask

// A push into the full queue answers PSLVERR and pushes nothing
task automatic meet_push_refused(int op, int unsigned arg0, string label);
  bit pslverr;
  env.write(RegCmdArg0, arg0);
  env.reg_write(RegCmdOp, op, pslverr);
  env.check(pslverr, $sformatf("%s: op %0d pushed into a full command queue", label, op));
endtask

// RD_DATA0 to RD_DATA7 against the model's latest read, and named fields by hand
task automatic meet_check_read(string label, int unsigned shadow_fixed, int unsigned live_fixed);
  int unsigned expected[NumRdData];
  int unsigned value;
  bit found;
  bit done;
  int unsigned status;
  env.read(RegStatus, status);
  env.model.read_result(expected, found, done);
  env.check(status[StatusReadDone] && done, $sformatf("%s: read not done", label));
  env.check(status[StatusReadFound] == found, $sformatf(
            "%s: read found %b, expected %b", label, status[StatusReadFound], found));

  // RD_DATA8 and RD_DATA9 depend on where the sweeps were when the read ran
  for (int index = 0; index < 8; index++) begin
    env.read(RegRdData0 + 4 * index, value);
    env.check(value == expected[index], $sformatf(
              "%s: RD_DATA%0d 0x%08x, expected 0x%08x", label, index, value, expected[index]));
    if (index == 1) begin
      env.check(value == shadow_fixed, $sformatf(
                "%s: shadow fixed rate 0x%0x, written 0x%0x", label, value, shadow_fixed));
    end
    if (index == 5) begin
      env.check(value == live_fixed, $sformatf(
                "%s: live fixed rate 0x%0x, committed 0x%0x", label, value, live_fixed));
    end
  end
endtask

// Commands queued behind a COMMIT run after its commit phase: a table write behind it stays in
// the shadow copy, a read behind it sees the committed live copy, and the full queue refuses more
task automatic test_meet_commit_queue();
  int target = 9;
  int frame;
  bit pslverr;
  env.start();
  meet_base_provision();
  env.tcont_set(target, 1, SourceReport, 2 << 8, 50 << 8, 800, 2);
  env.traffic(target, TrafficConstant, 40);
  env.commit();
  env.run_frames(3);

  // One COMMIT with a write, a read and an ONU change behind it
  env.wait_map_done();
  env.tcont_set(target, 1, SourceReport, 3 << 8, 60 << 8, 900, 3);
  env.commit();
  env.tcont_set(target, 1, SourceReport, 4 << 8, 70 << 8, 1000, 4);
  env.command(OpReadTcont, target, env.args[1], env.args[2], env.args[3], pslverr);
  env.onu_set(2, 3, 0);
  meet_check_queue(4, 1, 0, "COMMIT and three commands");
  meet_push_refused(OpTcontDel, target, "COMMIT and three commands");
  meet_check_queue(4, 1, 0, "after the refused push");
  frame = env.current_frame();
  env.run_frames(1);
  env.wait_map_done();
  meet_check_queue(0, 0, 1, "after the commit phase");
  meet_check_read("read behind the COMMIT", 4 << 8, 3 << 8);
  env.check(meet_data(frame + 1, target) >= 3, $sformatf(
            "T-CONT %0d lacks its committed fixed words", target));
  env.check_onu(2);
  env.check_cmd_result();

  // Two COMMITs in one frame both go live at the next strobe
  env.wait_map_done();
  env.tcont_set(50, 0, SourceFixed, 6 << 8, 0, 100, 0);
  env.commit();
  env.tcont_set(51, 3, SourceFixed, 7 << 8, 0, 100, 0);
  env.commit();
  env.command(OpReadTcont, 51, env.args[1], env.args[2], env.args[3], pslverr);
  meet_check_queue(4, 1, 0, "two COMMITs");
  meet_push_refused(OpProfileSet, 0, "two COMMITs");
  frame = env.current_frame();
  env.run_frames(1);
  env.wait_map_done();
  meet_check_queue(0, 0, 1, "after two COMMITs");
  meet_check_read("read behind two COMMITs", 7 << 8, 7 << 8);
  env.check(meet_data(frame + 1, 50) == 6 && meet_data(frame + 1, 51) == 7, $sformatf(
            "after two COMMITs: T-CONT 50 has %0d and 51 has %0d data words, expected 6 and 7",
            meet_data(
                frame + 1, 50
            ),
            meet_data(
                frame + 1, 51
            )
            ));

  // The write that waited behind the first COMMIT goes live with the next one
  env.commit();
  env.run_frames(2);
  env.check_tcont(target);
  env.check_live_regs();
  env.check_cmd_result();
  env.check_counters();
endtask

// Commands that wait for the sweeps, and commands during initialization

// An ONU_SET pushed during the sweeps waits until they end, so the commands behind it fill the
// queue; the READ_ONUs behind it see its shadow write, and a COMMIT behind it makes it live
task automatic test_meet_onu_sweeps();
  bit pslverr;
  env.start();
  meet_base_provision();
  env.run_frames(3);

  for (int trial = 0; trial < 4; trial++) begin
    int onu;
    int profile;
    bit active;
    int unsigned arg0;
    int unsigned value;
    int unsigned expected[NumRdData];
    bit found;
    bit done;
    int frame;
    longint strobe;
    onu = trial % 4;
    profile = (trial + 2) % 4;
    active = (trial != 1);
    arg0 = onu | (profile << 8) | (active << 16);
    env.wait_map_done();
    env.write(RegCmdArg0, arg0);
    strobe = meet_strobe();

    // ONU_SET, three READ_ONUs of the same ONU, then a TCONT_DEL that finds the queue full
    meet_apb_at(strobe + 12, RegCmdOp, OpOnuSet, pslverr);
    env.check(!pslverr, "PSLVERR on an ONU_SET into an empty queue");
    for (int index = 0; index < 3; index++) begin
      meet_apb_at(strobe + 15 + 3 * index, RegCmdOp, OpReadOnu, pslverr);
      env.check(!pslverr, "PSLVERR on a READ_ONU behind one ONU_SET");
    end
    meet_apb_at(strobe + 24, RegCmdOp, OpTcontDel, pslverr);
    env.check(pslverr, "TCONT_DEL pushed into a queue held full by an ONU_SET during the sweeps");
    env.check(env.open_map.first_record_cycle < 0 && env.open_map.done_cycle < 0,
              "the pack began before the queue was full");
    meet_check_queue(4, 0, 0, "ONU_SET during the sweeps");

    // In the last trial a COMMIT follows once the queue has room
    if (trial == 3) env.commit();
    frame = env.current_frame();
    env.wait_map_done();
    env.wait_cycles(20);
    meet_check_queue(trial == 3 ? 1 : 0, trial == 3, 1, "after the sweeps");
    env.read(RegRdData0, value);
    env.model.read_result(expected, found, done);
    env.check(value == expected[0], $sformatf(
              "READ_ONU %0d behind an ONU_SET: 0x%08x, expected 0x%08x", onu, value, expected[0]));
    env.check(value[0] == active && value[2:1] == profile, $sformatf(
              "READ_ONU %0d behind an ONU_SET shows shadow active %b profile %0d, written %b %0d",
              onu,
              value[0],
              value[2:1],
              active,
              profile
              ));
    env.check_cmd_result();
    if (trial == 3) begin
      env.run_frames(1);
      env.wait_map_done();
      foreach (env.open_map.records[index]) begin
        model_rec_t record;
        record = env.open_map.records[index];
        if (record.alloc_id < 24 && record.alloc_id % 3 == 0 && (record.alloc_id / 3) % 4 == onu)
        begin
          env.check(record.profile == profile, $sformatf(
                    "Alloc-ID %0d on ONU %0d sent with profile %0d after the commit of profile %0d",
                    record.alloc_id,
                    onu,
                    record.profile,
                    profile
                    ));
        end
      end
      env.check_onu(onu);
    end
  end

  // ONU_SET and PROFILE_SET for the ONUs being packed, executed while the packer holds records
  // back, must leave the records of this map on the live profiles and overheads
  for (int trial = 0; trial < 3; trial++) begin
    longint strobe;
    int frame;
    env.wait_map_done();
    env.run_frames(1);
    strobe = env.last_strobe_cycle;
    env.cfg.ready_percent = 0;
    while (env.vif.rec_valid !== 1'b1) @(negedge env.vif.clk);
    frame = env.current_frame();
    for (int onu = 0; onu < 4; onu++) env.onu_set(onu, (onu + trial + 1) % 4, 1);
    env.profile_set(trial % 4, 70 + trial);
    env.check_cmd_result();
    env.check(env.open_map.first_record_cycle < 0 && env.open_map.done_cycle < 0,
              "records went out before the commands had executed");
    env.cfg.ready_percent = 100;
    env.wait_map_done();
    env.check(env.current_frame() == frame, "the held map did not end in its own frame");
    $display("ONU_SET and PROFILE_SET executed while the map of frame %0d was held at cycle %0d",
             frame, env.now - strobe);
    env.commit();
    env.run_frames(1);
    env.check_onu(trial);
  end
  env.check_counters();
  env.check_live_regs();
endtask

// An ONU_SET and a COMMIT pushed during the sweeps, then a strobe that abandons the pass
// before the sweeps end: the ONU_SET executes in the drain of the new pass and goes live there
task automatic test_meet_onu_strobe();
  bit pslverr;
  env.cfg.strict_map_done = 0;
  env.start();
  meet_base_provision();
  env.run_frames(3);

  for (int trial = 0; trial < 4; trial++) begin
    int onu;
    int profile;
    longint strobe;
    onu = trial;
    profile = (trial + 3) % 4;
    env.wait_map_done();
    env.write(RegCmdArg0, onu | (profile << 8) | (1 << 16));
    strobe = meet_strobe();
    meet_apb_at(strobe + 10, RegCmdOp, OpOnuSet, pslverr);
    env.check(!pslverr, "PSLVERR on an ONU_SET during the sweeps");
    meet_apb_at(strobe + 13, RegCmdOp, OpCommit, pslverr);
    env.check(!pslverr, "PSLVERR on a COMMIT behind a waiting ONU_SET");
    env.force_strobe(6 + 20 * trial);
    meet_after(env.downstream.next_strobe + 3);
    env.check(env.maps[$].status == 0, $sformatf(
              "map cut by a strobe in cycle %0d ended with status %0d", 19 + 20 * trial,
              env.maps[$].status));
    env.wait_map_done();
    meet_check_queue(0, 0, -1, "after the abandoned pass");
    env.check_onu(onu);
    env.check_live_regs();
    env.check_cmd_result();
    env.run_frames(2);
  end
  env.check_counters();
endtask

// Reset the block alone and push commands at once, while the initialization sweep runs: the
// queue takes cmd_depth of them and refuses the next, and they execute after the sweep
task automatic test_meet_init_queue();
  longint guard;
  bit pslverr;
  int unsigned status;
  guard = 2 * env.cfg.num_tcont + 64;
  env.start();
  meet_base_provision();
  env.run_frames(3);

  for (int round = 0; round < 2; round++) begin
    @(negedge env.vif.clk);
    env.vif.rst_n = 1'b0;
    env.wait_cycles(4);
    forever begin
      longint ahead;
      ahead = env.downstream.next_strobe - (env.now + 1);
      if (ahead < 0 || ahead > guard || ahead < env.cfg.num_tcont / 4) break;
      @(negedge env.vif.clk);
    end
    env.vif.rst_n = 1'b1;
    env.wait_cycles(2);

    // ONU 1 on profile 2, profile 1 overhead, a read of ONU 1, then the COMMIT
    env.write(RegCmdArg0, 1 | (2 << 8) | (1 << 16));
    env.write(RegCmdArg1, 30 + round);
    env.reg_write(RegCmdOp, OpOnuSet, pslverr);
    env.check(!pslverr, "PSLVERR on ONU_SET during initialization");
    env.reg_write(RegCmdOp, OpProfileSet, pslverr);
    env.check(!pslverr, "PSLVERR on PROFILE_SET during initialization");
    env.reg_write(RegCmdOp, OpReadOnu, pslverr);
    env.check(!pslverr, "PSLVERR on READ_ONU during initialization");
    env.reg_write(RegCmdOp, OpCommit, pslverr);
    env.check(!pslverr, "PSLVERR on COMMIT during initialization");
    env.reg_write(RegCmdOp, OpTcontDel, pslverr);
    env.check(pslverr, "a fifth command pushed during initialization");
    env.read(RegStatus, status);
    if (status[StatusInitDone]) env.error("initialization ended before the queue was full");
    env.check(status[StatusQueueLsb+:StatusQueueW] == 4 && status[StatusCommitQueued] &&
              !status[StatusReadDone], $sformatf(
              "STATUS 0x%02x during initialization with four commands queued", status[7:0]));
    env.wait_init();
    env.check_cmd_result();
    env.run_frames(2);
    env.check_onu(1);
    env.check_live_regs();
    env.check_cmd_result();

    // Provision again and run
    meet_base_provision();
    env.run_frames(3);
    env.check_counters();
  end
endtask

// PLOAMu requests against the strobe that retires them

// ONUs 0 to 8 each carry one fixed-sourced T-CONT, Alloc-ID 100 + ONU, so every one opens its
// burst in the fixed sweep of every pass
task automatic meet_ploam_provision();
  setup_profiles();
  for (int onu = 0; onu <= 8; onu++) begin
    env.onu_set(onu, onu % 4, 1);
    env.tcont_set(100 + onu, onu, SourceFixed, 4 << 8, 0, 50, 0);
    env.traffic(100 + onu, TrafficBacklog, 0);
  end
  env.commit();
endtask

// PLOAM_REQ for `onu` in `cycle`, with the PSLVERR the table calls for
task automatic meet_ploam_at(longint cycle, int onu, bit refused, string label);
  bit pslverr;
  meet_apb_at(cycle, RegPloamReq, onu, pslverr);
  env.check(pslverr == refused, $sformatf(
            "%s: PLOAM_REQ for ONU %0d in cycle %0d of the strobe answered PSLVERR %b, expected %b",
            label,
            onu,
            cycle - env.last_strobe_cycle,
            pslverr,
            refused
            ));
endtask

// PLOAMu on the burst of `onu` in the map built in `frame`
task automatic meet_expect_ploam(int frame, int onu, bit expected, string label);
  int seen;
  seen = meet_ploam_of(frame, 100 + onu);
  env.check(seen == expected, $sformatf(
            "%s: burst of ONU %0d in map %0d carries PLOAMu %0d, expected %0d",
            label,
            onu,
            (frame + 1) % 65536,
            seen,
            expected
            ));
endtask

// A write whose access phase falls in the strobe's cycle is judged against the table before the
// strobe retires anything, and is pending only from the next pass on
task automatic test_meet_ploam_edge();
  int offsets[3] = '{-1, 0, 1};
  env.start();
  meet_ploam_provision();
  env.run_frames(3);

  // Table full of charged requests that the strobe retires; ONU 8 asks in the cycle before, the
  // strobe's cycle and the cycle after
  foreach (offsets[attempt]) begin
    longint strobe;
    int frame;
    bit refused;
    string label;
    label = $sformatf("full table, request in cycle %0d", offsets[attempt]);
    env.wait_map_done();
    for (int onu = 0; onu < env.cfg.ploam_depth; onu++) env.ploam(onu);
    env.run_frames(1);
    env.wait_map_done();
    for (int onu = 0; onu < env.cfg.ploam_depth; onu++) begin
      meet_expect_ploam(env.current_frame(), onu, 1, label);
    end
    strobe = meet_strobe();
    refused = (offsets[attempt] <= 0);
    meet_ploam_at(strobe + offsets[attempt], 8, refused, label);
    meet_after(strobe + 2);
    frame = env.current_frame();
    env.wait_map_done();
    meet_expect_ploam(frame, 0, 0, label);
    meet_expect_ploam(frame, 8, 0, label);
    env.run_frames(1);
    env.wait_map_done();
    meet_expect_ploam(frame + 1, 8, !refused, label);
    env.run_frames(2);
  end

  // Table not full: a request in the cycle before the strobe is pending for its pass, one in the
  // strobe's cycle for the pass after
  foreach (offsets[attempt]) begin
    longint strobe;
    int frame;
    string label;
    label = $sformatf("request in cycle %0d", offsets[attempt]);
    env.wait_map_done();
    strobe = meet_strobe();
    meet_ploam_at(strobe + offsets[attempt], 5, 0, label);
    meet_after(strobe + 2);
    frame = env.current_frame();
    env.wait_map_done();
    meet_expect_ploam(frame, 5, offsets[attempt] < 0, label);
    env.run_frames(1);
    env.wait_map_done();
    meet_expect_ploam(frame + 1, 5, offsets[attempt] >= 0, label);
    env.run_frames(2);
  end

  // A request for an ONU whose charged request the same strobe retires
  begin
    longint strobe;
    int frame;
    env.wait_map_done();
    env.ploam(3);
    env.run_frames(1);
    env.wait_map_done();
    meet_expect_ploam(env.current_frame(), 3, 1, "merge at the strobe");
    strobe = meet_strobe();
    meet_ploam_at(strobe, 3, 0, "merge at the strobe");
    meet_after(strobe + 2);
    frame = env.current_frame();
    env.run_frames(1);
    env.wait_map_done();
    $display("request merged at the strobe that retired its entry: PLOAMu in map %0d is %0d",
             (frame + 2) % 65536, meet_ploam_of(frame + 1, 103));
  end
  env.run_frames(2);
  env.check_counters();
endtask

// Quiet-window requests against the strobe and against each other

// QUIET_RESULT once an APB request is answered
task automatic meet_quiet_result(string label);
  int unsigned result;
  env.wait_cycles(6);
  env.read(RegQuietResult, result);
  env.check(result[2] == 0, $sformatf("%s: QUIET_RESULT still busy", label));
  env.check(result[1:0] == env.apb_quiet_expected, $sformatf(
            "%s: QUIET_RESULT %0d, expected %0d", label, result[1:0], env.apb_quiet_expected));
endtask

// Port request whose handshake falls in `cycle`; call at least two cycles ahead
function automatic void meet_quiet_port_post(int offset, int words);
  if (env.activation.busy || env.activation.pending.size() > 0) begin
    env.error("activation manager busy when a timed quiet request was queued");
  end
  env.quiet_port(offset, words);
endfunction

task automatic meet_quiet_port_wait(longint cycle, string label);
  meet_until(cycle);
  env.check(env.quiet_port_done == cycle, $sformatf(
            "%s: quiet request on the port taken in cycle %0d, planned for %0d",
            label,
            env.quiet_port_done,
            cycle
            ));
endtask

// The first record of a map starts past the quiet prefix
task automatic meet_expect_prefix(int frame, int words, string label);
  int start;
  start = meet_first_start(frame);
  if (words > 0) begin
    env.check(start >= words, $sformatf(
              "%s: map %0d begins at word %0d, inside a quiet prefix of %0d",
              label,
              (frame + 1) % 65536,
              start,
              words
              ));
  end else begin
    env.check(start >= 0 && start < 100, $sformatf(
              "%s: map %0d begins at word %0d with no quiet window", label, (frame + 1) % 65536,
              start));
  end
endtask

task automatic test_meet_quiet_edge();
  int offsets[5] = '{-1, 0, 1, -2, -3};
  olv_apb_item item;
  env.start();
  meet_base_provision();
  for (int index = 0; index < 8; index++) env.traffic(index * 3, TrafficBacklog, 0);
  env.run_frames(3);

  // Port or APB request with offset 2 around the strobe: its window covers the frame of the
  // map built from this strobe only when it was taken before the strobe
  for (int source = 0; source < 2; source++) begin
    foreach (offsets[attempt]) begin
      longint strobe;
      int frame;
      int words;
      string label;
      if (source == 0 && attempt >= 3) continue;
      label = $sformatf("%s request in cycle %0d", source == 0 ? "port" : "APB", offsets[attempt]);
      words = 300 + 100 * attempt + 50 * source;
      env.wait_map_done();
      strobe = meet_strobe();
      if (source == 0) begin
        meet_until(strobe + offsets[attempt] - 2);
        meet_quiet_port_post(2, words);
        meet_quiet_port_wait(strobe + offsets[attempt], label);
      end else begin
        meet_until(strobe + offsets[attempt] - 3);
        item = meet_apb_post(RegQuietReq, 2 | (words << 16));
        meet_apb_wait(item, strobe + offsets[attempt]);
        env.check(!item.pslverr, $sformatf("%s: PSLVERR", label));
        meet_quiet_result(label);
      end
      meet_after(strobe + 8);
      frame = env.current_frame();
      env.wait_map_done();
      meet_expect_prefix(frame, offsets[attempt] < 0 ? words : 0, label);
      env.run_frames(1);
      env.wait_map_done();
      meet_expect_prefix(frame + 1, offsets[attempt] < 0 ? 0 : words, label);
      env.run_frames(2);
    end
  end

  // Port in the cycle before the strobe and APB in the strobe's cycle, then both in the strobe's
  // cycle with one entry free: the port's request takes it
  for (int trial = 0; trial < 2; trial++) begin
    longint strobe;
    string label;
    label = trial == 0 ? "port before the strobe, APB in it" : "both in the strobe's cycle";
    env.wait_map_done();
    if (trial == 1) begin
      for (int index = 0; index < env.cfg.quiet_depth - 1; index++) env.quiet_port(3, 40 + index);
      env.wait_quiet_port();
    end
    strobe = meet_strobe();
    meet_until(strobe - 3);
    item = meet_apb_post(RegQuietReq, 3 | (700 << 16));
    meet_until(strobe - 2 - (trial == 0));
    meet_quiet_port_post(2, 500);
    meet_quiet_port_wait(strobe - (trial == 0), label);
    meet_apb_wait(item, strobe);
    env.check(!item.pslverr, $sformatf("%s: PSLVERR", label));
    meet_quiet_result(label);
    if (trial == 1) begin
      env.check(env.apb_quiet_expected == QuietTableFull, $sformatf(
                "%s: the model expects %0d for the APB request, not table full",
                label,
                env.apb_quiet_expected
                ));
    end
    env.run_frames(5);
  end

  // A full table whose shortest window the strobe retires, and a port request in that cycle
  begin
    longint strobe;
    env.wait_map_done();
    for (int index = 0; index < env.cfg.quiet_depth - 1; index++) begin
      env.quiet_port(2, 3 * env.cfg.frame_words + 20 * index);
    end
    env.quiet_port(2, 60);
    env.wait_quiet_port();
    env.run_frames(1);
    strobe = meet_strobe();
    meet_until(strobe - 2);
    meet_quiet_port_post(3, 80);
    meet_quiet_port_wait(strobe, "full table at the strobe");
    $display("quiet request in the cycle of the strobe that retires a window of a full table: %0d",
             env.port_quiet_expected.size() > 0 ? env.port_quiet_expected[0] : -1);
    env.run_frames(5);
  end
  env.check_counters();
endtask

// Quiet windows that take a table entry freed by an earlier window, requested around a strobe

typedef struct {
  int frame;
  int offset;
  int words;
} meet_window_t;

// Port request posted now; returns the answer on the port, -1 with none
task automatic meet_reuse_port(int offset, int words, output int status);
  longint previous;
  previous = env.quiet_port_done;
  meet_quiet_port_post(offset, words);
  while (env.quiet_port_done == previous) @(negedge env.vif.clk);
  status = (env.vif.qw_rsp_valid === 1'b1) ? int'(env.vif.qw_rsp_status) : -1;
endtask

// Frames counted from `origin`, so that a test across the wrap of the frame number can compare
// them
function automatic int meet_reuse_frame(int origin);
  return (env.current_frame() - origin + 65536) % 65536;
endfunction

// Frames covered by a window
function automatic int meet_reuse_frames(int words);
  return (words + env.cfg.frame_words - 1) / env.cfg.frame_words;
endfunction

// Last frame a window covers; it is held until that frame's strobe
function automatic int meet_reuse_last(meet_window_t window);
  return window.frame + window.offset + meet_reuse_frames(window.words) - 1;
endfunction

// Quiet prefix of the map of `frame` from the windows the test has had accepted
function automatic int meet_reuse_prefix(meet_window_t windows[$], int frame);
  int prefix = 0;
  foreach (windows[index]) begin
    int ahead;
    int part;
    ahead = frame - windows[index].frame - windows[index].offset;
    if (ahead < 0) continue;
    part = windows[index].words - ahead * env.cfg.frame_words;
    if (part > int'(env.cfg.frame_words)) part = env.cfg.frame_words;
    if (part > prefix) prefix = part;
  end
  return prefix;
endfunction

// The map of `frame` begins at its quiet prefix: its first burst's first record starts at the
// prefix plus the burst's overhead, and a prefix of a whole frame leaves no record
function automatic void meet_reuse_check_map(meet_window_t windows[$], int origin, int frame,
                                             string label);
  olv_map_result map;
  int number;
  int prefix;
  int first;
  int expected;
  prefix = meet_reuse_prefix(windows, frame);
  number = (origin + frame) % 65536;
  map = review_map(origin + frame - 1);
  if (map == null || map.status != 1) begin
    env.error($sformatf("%s: map %0d did not end normally", label, number));
    return;
  end
  env.check(map.predictable, $sformatf("%s: map %0d was not compared with the model", label, number
            ));
  if (prefix >= int'(env.cfg.frame_words)) begin
    env.check(map.records.size() == 0, $sformatf(
              "%s: map %0d has %0d records under a quiet prefix of the whole frame",
              label,
              number,
              map.records.size()
              ));
    return;
  end
  first = -1;
  foreach (map.records[index]) begin
    if (first < 0 || map.records[index].start < map.records[first].start) first = index;
  end
  if (first < 0) begin
    env.error($sformatf("%s: map %0d has no record, quiet prefix %0d", label, number, prefix));
    return;
  end
  expected = prefix + env.live_params.overhead[map.records[first].profile] +
      (map.records[first].ploam ? olv_pkg::PloamWords : 0);
  env.check(map.records[first].start == expected, $sformatf(
            "%s: map %0d begins at word %0d, expected %0d for a quiet prefix of %0d",
            label,
            number,
            map.records[first].start,
            expected,
            prefix
            ));
endfunction

// One round: three long-held windows and one that runs out two strobes later fill the table, and
// the request lands `placement` cycles from the strobe `gap` frames after that release. Returns
// whether the request was accepted into the freed entry.
task automatic meet_reuse_round(int source, int offset, int words, int gap, int placement,
                                int freed, int origin, ref meet_window_t windows[$],
                                output bit reused);
  string label;
  int start_frame;
  int request_frame;
  int planned;
  int status;
  int last;
  longint strobe;
  meet_window_t window;

  label = $sformatf(
      "%s request (offset %0d, %0d words) %0d strobes after the release, cycle %0d",
      source == 0 ? "port" : "APB",
      offset,
      words,
      gap,
      placement
  );
  reused = 0;

  // Every earlier window has run out
  last = 0;
  foreach (windows[index]) begin
    if (meet_reuse_last(windows[index]) > last) last = meet_reuse_last(windows[index]);
  end
  while (meet_reuse_frame(origin) < last) env.run_frames(1);
  forever begin
    env.wait_map_done();
    if (meet_strobe() - env.now > 300) break;
    env.run_frames(1);
  end

  // Fill the table
  start_frame = meet_reuse_frame(origin);
  for (int position = 0; position < env.cfg.quiet_depth; position++) begin
    window.frame  = start_frame;
    window.offset = (position == freed) ? 2 : 6;
    window.words  = (position == freed) ? 24 : 8 + 4 * position;
    meet_reuse_port(window.offset, window.words, status);
    env.check(status == QuietAccepted, $sformatf(
              "%s: window %0d of the fill answered %0d", label, position, status));
    windows.push_back(window);
  end
  meet_reuse_port(3, 50, status);
  env.check(status == QuietTableFull, $sformatf(
            "%s: a request after the fill answered %0d, not table full", label, status));
  env.check(meet_reuse_frame(origin) == start_frame, $sformatf(
            "%s: the fill ran into the next frame", label));

  // The request against the strobe
  while (meet_reuse_frame(origin) < start_frame + 1 + gap) env.run_frames(1);
  strobe = meet_strobe();
  request_frame = start_frame + 1 + gap + (placement >= 0);
  planned = (gap == 0 && placement < 0) ? QuietTableFull : QuietAccepted;
  if (source == 0) begin
    meet_until(strobe + placement - 2);
    meet_quiet_port_post(offset, words);
    meet_quiet_port_wait(strobe + placement, label);
    status = (env.vif.qw_rsp_valid === 1'b1) ? int'(env.vif.qw_rsp_status) : -1;
    env.check(env.port_quiet_expected.size() == 1 && env.port_quiet_expected[0] == planned,
              $sformatf("%s: the model does not expect answer %0d", label, planned));
    env.check(meet_reuse_frame(origin) == request_frame, $sformatf(
              "%s: taken in frame %0d, planned for %0d",
              label,
              env.current_frame(),
              (origin + request_frame) % 65536
              ));
  end else begin
    olv_apb_item item;
    int unsigned result;
    meet_until(strobe + placement - 3);
    item = meet_apb_post(RegQuietReq, offset | (words << 16));
    meet_apb_wait(item, strobe + placement);
    env.check(!item.pslverr, $sformatf("%s: PSLVERR", label));
    env.check(env.apb_quiet_expected == planned, $sformatf(
              "%s: the model expects %0d, not %0d", label, env.apb_quiet_expected, planned));
    env.check(meet_reuse_frame(origin) == request_frame, $sformatf(
              "%s: taken in frame %0d, planned for %0d",
              label,
              env.current_frame(),
              (origin + request_frame) % 65536
              ));
    env.wait_cycles(6);
    env.read(RegQuietResult, result);
    env.check(result[2] == 0, $sformatf("%s: QUIET_RESULT still busy", label));
    status = result[1:0];
  end
  env.check(status == planned, $sformatf("%s: answered %0d, expected %0d", label, status, planned));

  // With the request in the freed entry the table is full again after the strobe
  if (planned == QuietAccepted) begin
    window.frame  = request_frame;
    window.offset = offset;
    window.words  = words;
    windows.push_back(window);
    meet_after(strobe + 4);
    meet_reuse_port(3, 50, status);
    env.check(status == QuietTableFull, $sformatf(
              "%s: a request after the strobe answered %0d, not table full", label, status));
    reused = (status == QuietTableFull);
  end

  // Every map from the fill to one frame past the last window of the round
  last = 0;
  foreach (windows[index]) begin
    if (meet_reuse_last(windows[index]) > last) last = meet_reuse_last(windows[index]);
  end
  while (meet_reuse_frame(origin) < last) env.run_frames(1);
  env.wait_map_done();
  for (int frame = start_frame + 1; frame <= last + 1; frame++) begin
    meet_reuse_check_map(windows, origin, frame, label);
  end
  $display("%s: %s, maps %0d to %0d checked", label,
           planned == QuietAccepted ? "accepted" : "table full",
           (origin + start_frame + 1) % 65536, (origin + last + 1) % 65536);
endtask

task automatic test_meet_quiet_reuse();
  int placements[3] = '{-2, -1, 0};
  int shapes[4][2];
  int reached[3];
  int rounds;
  int origin;
  meet_window_t windows[$];

  shapes[0] = '{3, 600};
  shapes[1] = '{7, 1000};
  shapes[2] = '{2, env.cfg.frame_words + 450};
  shapes[3] = '{3, (2 * env.cfg.frame_words + 350 > 65000) ? 65000 : 2 * env.cfg.frame_words + 350};
  rounds = 0;
  env.cfg.watchdog_cycles = (2 * 4 * 8 * 16 + 24) * longint'(env.cfg.frame_words);
  env.start();
  meet_base_provision();
  for (int index = 0; index < 8; index++) env.traffic(index * 3, TrafficBacklog, 0);
  env.run_frames(3);
  origin = env.current_frame();

  // Port and APB, each window shape, released one or two strobes before or at the strobe
  for (int source = 0; source < 2; source++) begin
    foreach (shapes[shape]) begin
      for (int gap = 0; gap < 3; gap++) begin
        foreach (placements[place]) begin
          bit reused;
          if (gap == 0 && place == 0) continue;
          meet_reuse_round(source, shapes[shape][0], shapes[shape][1] + 50 * source, gap,
                           placements[place], rounds % env.cfg.quiet_depth, origin, windows,
                           reused);
          if (reused && gap > 0) reached[place]++;
          rounds++;
        end
      end
    end
  end
  $display("requests into a freed entry in cycles -2, -1 and 0 of the strobe: %0d, %0d, %0d",
           reached[0], reached[1], reached[2]);
  env.check(reached[0] > 0 && reached[1] > 0 && reached[2] > 0,
            "not every placement of a request in a freed entry was reached");
  env.check_counters();
endtask

// Hints against the assured sweep of their target map (co build)

// Hint whose handshake falls in `cycle`; call at least two cycles ahead
function automatic void meet_hint_post(int alloc_id, int offset, int words);
  if (env.du.busy || env.du.pending.size() > 0) env.error("DU busy when a timed hint was queued");
  env.hint(alloc_id, offset, words);
endfunction

task automatic meet_hint_wait(longint cycle, string label);
  meet_until(cycle);
  env.check(!env.du.busy, $sformatf("%s: hint not taken in cycle %0d", label, cycle));
endtask

// Hint-enabled report-sourced T-CONTs with light traffic in the first and the last slots
function automatic int meet_hint_alloc(int index);
  return (index < 8) ? index : env.cfg.num_tcont - 16 + index;
endfunction

task automatic meet_hint_provision();
  setup_profiles();
  for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);
  for (int index = 0; index < 16; index++) begin
    env.tcont_set(meet_hint_alloc(index), index % 4, SourceReport, 0, 300 << 8, 3000, 1 + index % 2,
                  index != 5);
    env.traffic(meet_hint_alloc(index), TrafficConstant, 6);
  end
  env.commit();
endtask

task automatic test_meet_hint_edge();
  int offsets[4] = '{-2, -1, 0, 1};
  int words = 250;
  env.start();
  meet_hint_provision();
  env.run_frames(4);

  // Offset 2 around the strobe: the hint reaches the map built from this strobe only when it was
  // taken before it
  foreach (offsets[attempt]) begin
    longint strobe;
    int frame;
    int alloc_id;
    int data;
    string label;
    alloc_id = meet_hint_alloc(attempt * 3);
    label = $sformatf("hint in cycle %0d", offsets[attempt]);
    env.wait_map_done();

    // A small hint for the same slot and target map, which the timed one replaces
    env.hint(alloc_id, offsets[attempt] < 0 ? 2 : 3, 30);
    env.wait_hints();
    strobe = meet_strobe();
    meet_until(strobe + offsets[attempt] - 2);
    meet_hint_post(alloc_id, 2, words);
    meet_hint_wait(strobe + offsets[attempt], label);
    meet_after(strobe + 2);
    frame = env.current_frame();
    env.wait_map_done();
    data = meet_data(frame, alloc_id);
    env.check((data >= words) == (offsets[attempt] < 0), $sformatf(
              "%s: Alloc-ID %0d has %0d data words in map %0d", label, alloc_id, data, frame + 1));
    env.run_frames(1);
    env.wait_map_done();
    data = meet_data(frame + 1, alloc_id);
    env.check((data >= words) == (offsets[attempt] >= 0), $sformatf(
              "%s: Alloc-ID %0d has %0d data words in map %0d", label, alloc_id, data, frame + 2));
    env.run_frames(2);
  end

  // One hint per cycle from before the strobe through the sweeps, every offset, with hints that
  // replace one another in a store and hints for an Alloc-ID that shares a slot
  for (int round = 0; round < 6; round++) begin
    longint strobe;
    int sent = 0;
    env.wait_map_done();
    strobe = meet_strobe();
    meet_until(strobe - 12);
    for (int step = 0; step < 3 * env.cfg.num_tcont + 40; step++) begin
      int index;
      int alloc_id;
      int offset;
      index = (step * 5 + round) % 16;
      alloc_id = meet_hint_alloc(index);
      offset = 2 + (step + round) % 3;
      if (step % 17 == 7) alloc_id = (alloc_id + env.cfg.num_tcont) % 16384;
      if (step % 13 == 4) offset = (round % 2 == 0) ? 1 : 5;
      env.hint(alloc_id, offset, 20 + (step * 37 + round * 11) % 400);

      // The same slot and target again, which replaces the hint just stored
      if (step % 9 == 2) env.hint(alloc_id, offset, 10 + step % 50);
      sent++;
    end
    env.wait_hints();
    $display("round %0d: %0d hints from cycle %0d, the last taken in cycle %0d", round, sent, -10,
             env.now - env.last_strobe_cycle);
    env.run_frames(1);
  end
  env.run_frames(5);
  $display("longest run of hint_ready low: %0d cycles", env.hint_ready_low_longest);
  env.check_counters();
  env.check_tcont(meet_hint_alloc(0));
  env.check_tcont(meet_hint_alloc(15));
endtask

// The deadline and the strobe against the record stream

// Forty report-sourced T-CONTs with fixed parts and backlogs over every ONU
task automatic meet_stream_provision();
  setup_profiles();
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % 4, 1);
  for (int index = 0; index < 40; index++) begin
    env.tcont_set(index, index % env.cfg.num_onu, SourceReport, (2 + index % 5) << 8,
                  (20 + index) << 8, 1500, 1 + index % 3);
    env.traffic(index, TrafficBacklog, 0);
  end
  env.commit();
endtask

// rec_ready low from the strobe on, high again from `cycle` of the frame
task automatic meet_hold_records(longint strobe, longint ready_cycle);
  meet_until(strobe - 3);
  env.cfg.ready_percent = 0;
  meet_until(strobe + ready_cycle - 2);
  env.cfg.ready_percent = 100;
endtask

// Cycles from the release of held records to map_done, measured on one map
task automatic meet_stream_length(int ready_cycle, output int length);
  longint strobe;
  env.wait_map_done();
  strobe = meet_strobe();
  meet_hold_records(strobe, ready_cycle);
  env.wait_map_done();
  length = env.open_map.done_cycle - ready_cycle;
  if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
    env.error("no normal map_done in the frame that measures the record stream");
    length = 0;
  end
  $display("%0d records held until cycle %0d, map_done %0d cycles later",
           env.open_map.records.size(), ready_cycle, length);
endtask

// Records held back and released so that the last record and map_done fall just before, on and
// just after the deadline, and once only after map_abort has come
task automatic test_meet_deadline_stream();
  int deadline;
  int length;
  int seen_done = 0;
  int seen_abort = 0;
  env.cfg.strict_map_done = 0;
  deadline = 1500 * env.cfg.frame_words / 4000;
  env.start();
  meet_stream_provision();
  env.param_set(ParamDeadline, deadline);
  env.commit();
  env.run_frames(4);

  meet_stream_length(deadline / 2, length);
  env.run_frames(1);
  for (int trial = 0; trial < 16; trial++) begin
    longint strobe;
    int ready_cycle;
    env.wait_map_done();
    strobe = meet_strobe();
    if (trial < 12) ready_cycle = deadline - length - 6 + trial;
    else ready_cycle = deadline + trial - 12;
    meet_hold_records(strobe, ready_cycle);
    env.wait_map_done();
    meet_after(strobe + deadline + 4);
    if (env.open_map.done_cycle >= 0 && env.open_map.status == 1) seen_done++;
    if (env.open_map.abort_cycles.size() > 0) seen_abort++;
    $display("trial %0d: records released in cycle %0d, map_abort in cycle %0d, map_done in %0d",
             trial, ready_cycle,
             env.open_map.abort_cycles.size() > 0 ? env.open_map.abort_cycles[0] : -1,
             env.open_map.done_cycle);
    env.run_frames(1);
    env.resync_deficits();
  end
  env.check(seen_done > 0 && seen_abort > 0, $sformatf(
            "%0d maps ended in time and %0d were aborted; the trials missed the deadline edge",
            seen_done,
            seen_abort
            ));
  env.param_set(ParamDeadline, DeadlineReset * env.cfg.frame_words / 38880);
  env.commit();
  env.run_frames_resync(3);
  env.check_counters();
  env.check_frame_reg();
endtask

// Count of map_done pulses in a strobe's own cycle
int meet_done_at_strobe;
bit meet_watching;

task automatic meet_watch_done();
  while (meet_watching) begin
    @(posedge env.vif.clk);
    if (env.verbose && (env.vif.map_done === 1'b1 || env.vif.map_abort === 1'b1 ||
                        env.vif.fs_strobe === 1'b1)) begin
      $display("[%0d] map_done %b status %0d count %0d, map_abort %b, fs_strobe %b", env.now + 1,
               env.vif.map_done, env.vif.map_status, env.vif.map_count, env.vif.map_abort,
               env.vif.fs_strobe);
    end
    if (env.vif.map_done === 1'b1 && env.vif.fs_strobe === 1'b1 && env.vif.rst_n === 1'b1) begin
      meet_done_at_strobe++;
    end
  end
endtask

// A strobe forced early so that it falls a few cycles before, on and after map_done. The block
// is reset after each trial so that every map is again compared with the model.
task automatic test_meet_strobe_done();
  env.cfg.strict_map_done = 0;
  meet_done_at_strobe = 0;
  meet_watching = 1;
  fork
    meet_watch_done();
  join_none
  env.start();
  for (int trial = 0; trial < 12; trial++) begin
    longint strobe;
    int ready_cycle = 700;
    int length;
    int outcome;
    if (trial > 0) env.reset_dut(4);
    meet_stream_provision();
    env.run_frames(3);
    meet_stream_length(ready_cycle, length);
    env.run_frames(1);
    env.wait_map_done();

    // Records held, then the strobe comes about when map_done would
    strobe = meet_strobe();
    meet_hold_records(strobe, ready_cycle);
    env.force_strobe(length + trial - 6 + 2);
    meet_after(env.downstream.next_strobe + 3);
    outcome = env.maps[$].status;
    $display("trial %0d: records released in cycle %0d, strobe %0d cycles later, outcome %0d",
             trial, ready_cycle, length + trial - 6, outcome);
    env.check_frame_reg();
    env.check_counters();
    env.run_frames(2);
    env.check_counters();
  end
  meet_watching = 0;
  $display("map_done in the strobe's own cycle: %0d times", meet_done_at_strobe);
endtask

// A commit phase cut by an early strobe or by the deadline

// Alloc-ID that a slot holds in round `round`: the owner changes every third round in some slots
function automatic int meet_commit_alloc(int slot, int round);
  if (slot % 4 == 1) return slot + env.cfg.num_tcont * ((round / 3) % 4);
  return slot;
endfunction

// Slots changed by each commit: spread over the table and dense at its end
function automatic bit meet_commit_slot(int slot);
  if (env.cfg.num_tcont <= 64) return 1;
  return slot % 16 == 0 || slot >= env.cfg.num_tcont - 24;
endfunction

// New fields for every chosen slot, parameters and overheads, then a COMMIT
task automatic meet_commit_stage(int round);
  for (int slot = 0; slot < env.cfg.num_tcont; slot++) begin
    int alloc_id;
    int previous;
    if (!meet_commit_slot(slot)) continue;
    alloc_id = meet_commit_alloc(slot, round);
    previous = meet_commit_alloc(slot, round - 1);
    if (round > 0 && previous != alloc_id) env.tcont_del(previous);
    if (slot % 8 == 6 && round % 2 == 1) begin
      env.tcont_del(alloc_id);
      continue;
    end
    env.tcont_set(alloc_id, slot % env.cfg.num_onu, slot % 3 == 0 ? SourceMonitor : SourceReport,
                  ((slot + round) % 4) << 8, (10 + (slot * 3 + round * 7) % 40) << 8,
                  200 + 10 * round, 1 + (slot + round) % 5);
    env.traffic(alloc_id, TrafficConstant, 10 + slot % 20);
  end
  env.param_set(ParamMinGrant, 8 + round);
  env.param_set(ParamPollInterval, 2 + round % 5);
  env.profile_set(round % 4, 10 + 3 * round);
  env.commit();
endtask

// Live copies of every changed slot, by READ_TCONT, and the live registers
task automatic meet_commit_check(int round);
  for (int slot = 0; slot < env.cfg.num_tcont; slot++) begin
    if (meet_commit_slot(slot)) env.check_tcont(meet_commit_alloc(slot, round));
  end
  env.check_live_regs();
endtask

// The strobe after the commit's own comes early, inside its commit phase: the commit completes
// in full, the map being built is lost, and the next pass starts after the commit
task automatic test_meet_commit_strobe();
  int cuts[$];
  env.cfg.strict_map_done = 0;
  if (env.cfg.num_tcont <= 64) cuts = '{2, 3, 8, 30, 60, 66, 90};
  else cuts = '{2, 100, 512, 1000, 1023, 1030};
  env.start();
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % 4, 1);
  meet_commit_stage(0);
  env.run_frames(3);

  foreach (cuts[round]) begin
    longint strobe;
    env.wait_map_done();
    meet_commit_stage(round + 1);
    strobe = meet_strobe();
    meet_until(strobe);
    env.force_strobe(cuts[round]);
    meet_after(strobe + cuts[round] + 4);
    env.check(env.maps[$].status == 0, $sformatf(
              "map built from a strobe %0d cycles before the next ended with status %0d",
              cuts[round],
              env.maps[$].status
              ));
    env.wait_map_done();
    env.check(env.open_map.done_cycle >= 0, "no map_done in the frame after the cut commit phase");
    meet_commit_check(round + 1);
    env.check_counters();
    env.run_frames(2);
  end
  env.check_frame_reg();
  env.check_cmd_result();
endtask

// A map that a deadline must cut: one map_abort, at the deadline, and no normal map_done
task automatic meet_deadline_cut(int deadline, string pass_name);
  meet_after(env.last_strobe_cycle + deadline + 300);
  env.check(env.open_map.abort_cycles.size() == 1 && env.open_map.status != 1, $sformatf(
            "deadline %0d, %s: %0d map_aborts, map_done in cycle %0d with status %0d",
            deadline,
            pass_name,
            env.open_map.abort_cycles.size(),
            env.open_map.done_cycle,
            env.open_map.status
            ));
endtask

// A map under the normal deadline: a normal map_done and no map_abort
task automatic meet_deadline_kept(int deadline, string pass_name);
  env.wait_map_done();
  env.check(env.open_map.abort_cycles.size() == 0 && env.open_map.status == 1, $sformatf(
            "deadline %0d, %s: %0d map_aborts, map_done in cycle %0d with status %0d",
            deadline,
            pass_name,
            env.open_map.abort_cycles.size(),
            env.open_map.done_cycle,
            env.open_map.status
            ));
endtask

// A deadline small enough to fall in the drain, the commit phase or the fixed sweep, committed
// with table changes. The pass that commits it still runs under the normal deadline, and the
// three passes after it are aborted, the last of them while it commits the normal deadline.
task automatic test_meet_deadline_commit();
  int deadlines[$];
  env.cfg.strict_map_done = 0;
  if ($value$plusargs("DEADLINE=%d", deadlines[0])) begin
  end else if (env.cfg.num_tcont <= 64) deadlines = '{1, 2, 3, 5, 40, 70};
  else deadlines = '{1, 3, 600, 1100};
  env.start();
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % 4, 1);
  meet_commit_stage(0);
  env.run_frames(3);

  foreach (deadlines[round]) begin
    int deadline;
    int stage;
    int misses;
    int strobes;
    int unsigned value;
    deadline = deadlines[round];
    stage = 2 * round + 1;
    env.wait_map_done();
    env.read(RegCounter0 + 4 * CntDeadlineMiss, value);
    misses = value[15:0];
    env.param_set(ParamDeadline, deadline);
    meet_commit_stage(stage);

    // The pass that commits the deadline
    env.run_frames(1);
    meet_deadline_kept(deadline, "pass that commits it");
    env.read(RegLiveDeadline, value);
    env.check(value[15:0] == env.model.live_deadline(), $sformatf(
              "LIVE_DEADLINE %0d after its commit phase, expected %0d",
              value[15:0],
              env.model.live_deadline()
              ));

    // More table changes, committed by the first pass under the small deadline
    strobes = env.frames_seen;
    meet_commit_stage(stage + 1);
    env.check(env.frames_seen == strobes, $sformatf(
              "deadline %0d: the second COMMIT was pushed after the strobe", deadline));
    env.run_frames(1);
    meet_deadline_cut(deadline, "first pass under it, with a commit phase");
    env.run_frames(1);
    meet_deadline_cut(deadline, "second pass under it, with no commit phase");

    // The normal deadline again, committed by a pass that still runs under the small one
    env.param_set(ParamDeadline, DeadlineReset * env.cfg.frame_words / 38880);
    env.commit();
    env.run_frames(1);
    meet_deadline_cut(deadline, "pass that commits the normal deadline");
    env.read(RegCounter0 + 4 * CntDeadlineMiss, value);
    env.check(value[15:0] == misses + 3, $sformatf(
              "deadline %0d: DEADLINE_MISS went from %0d to %0d over three passes under it",
              deadline,
              misses,
              value[15:0]
              ));
    env.run_frames(1);
    meet_deadline_kept(deadline, "pass after the normal deadline is live");
    env.run_frames(2);
    meet_commit_check(stage + 1);
    env.check_counters();
  end
  env.check_frame_reg();
endtask

// MAP_CYCLES writes against map_done

// The fields of MAP_CYCLES against what the port showed
task automatic race_map_cycles_check(int last, int highest, string label);
  int value_last;
  int value_highest;
  env.read_map_cycles(value_last, value_highest);
  env.check(value_last == last && value_highest == highest, $sformatf(
            "%s: MAP_CYCLES last %0d and highest %0d, expected %0d and %0d",
            label,
            value_last,
            value_highest,
            last,
            highest
            ));
endtask

// Records of the map taken one at a time, with rec_ready high for one cycle, until `count` of
// them have been transferred
task automatic race_map_cycles_trickle(int count);
  while (env.downstream.collected.size() < count) begin
    @(negedge env.vif.clk);
    if (env.vif.rec_valid === 1'b1 && env.downstream.ready_cycle <= env.now) begin
      env.downstream.ready_cycle = env.now + 2;
    end
  end
endtask

// Where a write fell against map_done, in words
function automatic string race_map_cycles_placement(int seen);
  if (seen == 0) return "in the same cycle";
  if (seen == -1) return "one cycle before";
  if (seen == 1) return "one cycle after";
  return $sformatf("%0d cycles off", seen);
endfunction

// One map whose last record is held until `release_cycle`, so that map_done comes `lag` cycles
// later. With `write` set, a MAP_CYCLES write has its access phase `offset` cycles after the
// planned map_done. Returns the cycle numbers of map_done in the frame and in the run, and the
// run cycle of the write.
task automatic race_map_cycles_map(int release_cycle, int lag, bit write, int offset,
                                   int unsigned data, output int done_offset,
                                   output longint done_cycle, output longint write_cycle);
  longint strobe;
  int count;
  bit pslverr;
  strobe = meet_strobe();
  meet_until(strobe - 3);
  env.cfg.ready_percent = 0;
  meet_until(strobe + 1);
  count = env.expected_normal.size();
  env.check(env.open_map.predictable && count > 0, $sformatf(
            "map of frame %0d: %0d records predicted, predictable %b",
            env.open_map.frame,
            count,
            env.open_map.predictable
            ));

  // Every record but the last, then the last one offered and held
  race_map_cycles_trickle(count - 1);
  while (env.vif.rec_valid !== 1'b1 && env.now < strobe + release_cycle - 2) begin
    @(negedge env.vif.clk);
  end
  env.check(env.vif.rec_valid === 1'b1 && env.now <= strobe + release_cycle - 2, $sformatf(
            "last record of %0d not offered by cycle %0d of the frame", count, release_cycle - 2));
  env.downstream.ready_cycle = strobe + release_cycle;

  write_cycle = -1;
  if (write) begin
    write_cycle = strobe + release_cycle + lag + offset;
    meet_apb_at(write_cycle, RegMapCycles, data, pslverr);
    env.check(!pslverr, "PSLVERR on a MAP_CYCLES write");
  end
  env.wait_map_done();
  env.cfg.ready_percent = 100;
  done_offset = env.open_map.done_cycle;
  done_cycle = env.open_map.strobe_cycle + done_offset;
  env.check(done_offset >= 0 && env.open_map.status == 1 && env.open_map.records.size() == count,
            $sformatf(
            "last record released in cycle %0d: map_done in cycle %0d with status %0d, %0d records",
            release_cycle,
            done_offset,
            env.open_map.status,
            env.open_map.records.size()
            ));
endtask

// Pairs of maps in consecutive frames: one that ends late, then one that ends early with a
// MAP_CYCLES write one cycle before, in or one cycle after its map_done, or with none. The highest
// cycle stays the late map's unless the write cleared it, and a write in the cycle of map_done
// leaves the early map's cycle.
task automatic test_race_map_cycles();
  int offsets[3] = '{0, -1, 1};
  int unsigned data[3] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h5A5A_A5A5};
  int hits[3] = '{0, 0, 0};
  int rounds = 3;
  int lag;
  int highest;
  int done_offset;
  longint done_cycle;
  longint write_cycle;
  env.start();
  meet_stream_provision();
  env.run_frames(3);

  // Cycles from the last record to map_done, then a cleared highest cycle
  env.wait_map_done();
  race_map_cycles_map(env.cfg.frame_words / 4, 0, 0, 0, 0, done_offset, done_cycle, write_cycle);
  lag = done_offset - env.cfg.frame_words / 4;
  $display("map_done %0d cycles after the last record", lag);
  env.write(RegMapCycles, 32'hFFFF_FFFF);
  highest = 0;
  race_map_cycles_check(done_offset, highest, "after a write past map_done");

  for (int round = 0; round < rounds; round++) begin
    for (int trial = 0; trial < 4; trial++) begin
      int placement;
      int late_ready;
      int early_ready;
      int late_done;
      int early_done;
      int cleared_nothing;
      string label;
      placement   = (trial + round) % 4;
      late_ready  = env.cfg.frame_words * 7 / 10 - 97 * round - 13 * trial;
      early_ready = env.cfg.frame_words / 4 + 31 * round + 7 * trial;

      // Late map, no write
      race_map_cycles_map(late_ready, lag, 0, 0, 0, late_done, done_cycle, write_cycle);
      if (late_done > highest) highest = late_done;
      race_map_cycles_check(late_done, highest, $sformatf("late map in cycle %0d", late_done));

      // Early map, with a write about its map_done in placements 0 to 2
      race_map_cycles_map(early_ready, lag, placement < 3, placement < 3 ? offsets[placement] : 0,
                          data[(trial+round)%3], early_done, done_cycle, write_cycle);
      cleared_nothing = (early_done > highest) ? early_done : highest;
      if (write_cycle < 0) begin
        label   = $sformatf("early map in cycle %0d, no write", early_done);
        highest = cleared_nothing;
        env.check(highest != early_done, $sformatf(
                  "%s: the highest and the latest cycle are the same", label));
      end else begin
        int seen;
        int planned;
        string where;
        seen = int'(write_cycle - done_cycle);
        planned = offsets[placement];
        where = race_map_cycles_placement(seen);
        label = $sformatf("early map in cycle %0d, MAP_CYCLES written %s", early_done, where);
        env.check(seen == planned, $sformatf(
                  "%s, planned %s", label, race_map_cycles_placement(planned)));
        if (seen >= -1 && seen <= 1) hits[seen+1]++;

        // A write up to and in the cycle of map_done clears before the map's cycle is taken
        highest = (seen <= 0) ? early_done : 0;
        env.check(highest != cleared_nothing, $sformatf(
                  "%s: a write that cleared nothing would leave the same MAP_CYCLES", label));
        if (seen == 0) begin
          env.check(highest != 0, $sformatf(
                    "%s: a write that took precedence would leave the same MAP_CYCLES", label));
        end
      end
      $display("round %0d: late map_done in cycle %0d, %s", round, late_done, label);
      race_map_cycles_check(early_done, highest, label);
    end
  end
  $display("MAP_CYCLES writes one cycle before, in and one cycle after map_done: %0d, %0d, %0d",
           hits[0], hits[1], hits[2]);
  env.check(hits[0] > 0 && hits[1] > 0 && hits[2] > 0,
            "not every placement of the MAP_CYCLES write against map_done was reached");

  env.run_frames(1);
  env.check_counters();
  env.check_frame_reg();
endtask

task automatic run_meet_test(string name, output bit matched);
  matched = 1;
  case (name)
    "meet_intake": test_meet_intake();
    "meet_deprov_edge": test_meet_deprov_edge();
    "meet_write_sweep": test_meet_write_sweep();
    "meet_commit_edge": test_meet_commit_edge();
    "meet_commit_queue": test_meet_commit_queue();
    "meet_onu_sweeps": test_meet_onu_sweeps();
    "meet_onu_strobe": test_meet_onu_strobe();
    "meet_init_queue": test_meet_init_queue();
    "meet_ploam_edge": test_meet_ploam_edge();
    "meet_quiet_edge": test_meet_quiet_edge();
    "meet_quiet_reuse": test_meet_quiet_reuse();
    "meet_hint_edge": if (!needs_co(name)) test_meet_hint_edge();
    "meet_deadline_stream": test_meet_deadline_stream();
    "meet_strobe_done": test_meet_strobe_done();
    "meet_commit_strobe": test_meet_commit_strobe();
    "meet_deadline_commit": test_meet_deadline_commit();
    "race_map_cycles": test_race_map_cycles();
    default: matched = 0;
  endcase
endtask
