// PLOAMu table under ONUs that open no burst, and a reset of the block alone in the pack phase

// ONUs 0 to 7 serve the requests. The other eight ONUs (100 to 107, or 8 to 15 at small size)
// hold requests that can never open a burst.
function automatic int defects_served_onu(int index);
  return index;
endfunction

function automatic int defects_idle_onu(int index);
  return (env.cfg.num_onu > 107 ? 100 : 8) + index;
endfunction

// A PLOAM_REQ that must be taken
task automatic defects_ploam(int onu, string label);
  bit pslverr;
  env.reg_write(RegPloamReq, onu, pslverr);
  env.check(!pslverr, $sformatf(
            "%s: PLOAM_REQ for active ONU %0d in frame %0d completed with PSLVERR",
            label,
            onu,
            env.current_frame()
            ));
endtask

// How the eight idle ONUs come to open no burst
typedef enum int {
  IdleNoTcont,
  IdleInactive,
  IdleNeverGranted
} defects_idle_e;

// Eight requests for ONUs that open no burst, then one request for ONU (frame mod 8) after the
// map_done of each of 12 frames, each taken and carried by the next map
task automatic defects_ploam_jam(string label, defects_idle_e idle_kind);
  int onu_of[int];
  int profile_of[int];
  int asked[int];
  int frame;
  env.start();
  env.profile_set(0, 10);
  for (int index = 0; index < 8; index++) begin
    int served;
    int idle;
    served = defects_served_onu(index);
    idle   = defects_idle_onu(index);
    env.onu_set(served, 0, 1);
    env.onu_set(idle, 0, 1);
    env.tcont_set(served, served, SourceFixed, 2 << 8, 0, 2, 0);
    onu_of[served] = served;
    profile_of[served] = 0;
    if (idle_kind != IdleNoTcont) begin
      if (idle_kind == IdleNeverGranted) env.tcont_set(idle, idle, SourceFixed, 0, 0, 0, 0);
      else env.tcont_set(idle, idle, SourceFixed, 2 << 8, 0, 2, 0);
      onu_of[idle] = idle;
      profile_of[idle] = 0;
    end
  end
  env.commit();
  env.run_frames(2);

  // Frame n: the table fills with requests that open no burst
  env.wait_map_done();
  frame = env.current_frame();
  for (int index = 0; index < 8; index++) defects_ploam(defects_idle_onu(index), label);
  if (idle_kind == IdleInactive) begin
    for (int index = 0; index < 8; index++) env.onu_set(defects_idle_onu(index), 0, 0);
    env.commit();
  end
  env.check(env.current_frame() == frame, $sformatf(
            "%s: the requests and the commit spilled into frame %0d", label, env.current_frame()));

  // Frames n+1 to n+12
  for (int step = 1; step <= 12; step++) begin
    int onu;
    env.run_frames(1);
    env.wait_map_done();
    frame = env.current_frame();
    onu   = defects_served_onu(frame % 8);
    defects_ploam(onu, label);
    asked[frame] = onu;
  end
  env.run_frames(2);

  // A request written after map_done is carried by the map that the next pass builds
  foreach (asked[written]) begin
    olv_map_result map;
    map = review_map(written + 1);
    if (review_normal(map, label)) begin
      review_check_layout(map, onu_of, profile_of);
      env.check(review_ploam(map, onu_of, asked[written]) == 1, $sformatf(
                "%s: map %0d lacks the PLOAMu of ONU %0d requested in frame %0d",
                label,
                (written + 2) % 65536,
                asked[written],
                written
                ));
    end
  end
  env.check_counters();
endtask

task automatic test_ploam_inactive();
  defects_ploam_jam("ploam_inactive", IdleInactive);
endtask

task automatic test_ploam_no_tcont();
  defects_ploam_jam("ploam_no_tcont", IdleNoTcont);
endtask

// Active ONUs whose only T-CONT is fixed-sourced with a fixed rate and a maximum of 0
task automatic test_ploam_never_granted();
  defects_ploam_jam("ploam_never_granted", IdleNeverGranted);
endtask

// A PLOAM_REQ with the answer that the specification gives
task automatic defects_ploam_expect(int onu, bit refused, string label);
  bit pslverr;
  env.reg_write(RegPloamReq, onu, pslverr);
  env.check(pslverr == refused, $sformatf(
            "%s: PLOAM_REQ for ONU %0d in frame %0d: PSLVERR %b, expected %b",
            label,
            onu,
            env.current_frame(),
            pslverr,
            refused
            ));
endtask

// Requests of ONUs with no T-CONT are withdrawn by the pass they are pending for, unless written
// again after its strobe, and a pass that a strobe abandons in its fixed sweep leaves them to the
// next pass
task automatic test_ploam_withdraw_timing();
  int onu_of[int];
  int profile_of[int];
  int frame;
  olv_map_result map;
  string label = "ploam_withdraw_timing";
  env.cfg.strict_map_done = 0;
  env.start();
  env.profile_set(0, 10);
  for (int index = 0; index < 8; index++) begin
    env.onu_set(defects_served_onu(index), 0, 1);
    env.onu_set(defects_idle_onu(index), 0, 1);
    env.tcont_set(index, index, SourceFixed, 2 << 8, 0, 2, 0);
    onu_of[index] = index;
    profile_of[index] = 0;
  end
  env.commit();
  env.run_frames(2);

  // Frame n: the table fills with eight requests of ONUs with no T-CONT
  env.wait_map_done();
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  defects_ploam_expect(defects_served_onu(0), 1, label);

  // Frame n+1: seven are written again just after the strobe, so only the eighth is withdrawn
  env.run_frames(1);
  frame = env.current_frame();
  for (int index = 0; index < 7; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.wait_map_done();
  defects_ploam_expect(defects_served_onu(1), 0, label);
  defects_ploam_expect(defects_served_onu(2), 1, label);

  // Frame n+2: the seven are withdrawn now
  env.run_frames(1);
  env.wait_map_done();
  defects_ploam_expect(defects_served_onu(2), 0, label);
  for (int index = 0; index < 6; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.run_frames(2);
  map = review_map(frame + 1);
  if (review_normal(map, label)) begin
    review_check_layout(map, onu_of, profile_of);
    env.check(review_ploam(map, onu_of, defects_served_onu(1)) == 1, $sformatf(
              "%s: map %0d lacks the PLOAMu of ONU %0d", label, frame + 2, defects_served_onu(1)));
  end
  map = review_map(frame + 2);
  if (review_normal(map, label)) begin
    env.check(review_ploam(map, onu_of, defects_served_onu(2)) == 1, $sformatf(
              "%s: map %0d lacks the PLOAMu of ONU %0d", label, frame + 3, defects_served_onu(2)));
  end

  // The table is empty again. Eight requests, then a strobe that abandons the next pass in its
  // fixed sweep; the pass after it withdraws them.
  env.wait_map_done();
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.run_frames(1);
  env.force_strobe(env.cfg.num_tcont / 4);
  env.run_frames(1);
  env.wait_map_done();
  env.check(env.open_map.done_cycle >= 0, $sformatf(
            "%s: no map_done in the pass after the abandoned one", label));
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_served_onu(index), 0, label);
  env.run_frames(2);
  env.check_counters();
endtask

// Each idle ONU has one T-CONT of another kind. After the map_done of the pass that judged their
// requests, only those of ONUs whose T-CONT can open a burst are left, so of eight requests for
// the served ONUs the first 8 - kept are taken and the rest refused.
task automatic test_ploam_can_open();
  int kept = 0;
  string label = "ploam_can_open";
  env.start();
  env.profile_set(0, 10);
  for (int index = 0; index < 8; index++) begin
    int served;
    int idle;
    served = defects_served_onu(index);
    idle   = defects_idle_onu(index);
    env.onu_set(served, 0, 1);
    env.onu_set(idle, 0, 1);
    env.tcont_set(served, served, SourceFixed, 2 << 8, 0, 2, 0);
  end

  // Never allocated
  env.tcont_set(defects_idle_onu(0), defects_idle_onu(0), SourceFixed, 0, 0, 0, 0);
  env.tcont_set(defects_idle_onu(1), defects_idle_onu(1), SourceFixed, 0, 5 << 8, 100, 4);
  env.tcont_set(defects_idle_onu(2), defects_idle_onu(2), SourceMonitor, 0, 5 << 8, 0, 4);
  env.tcont_set(defects_idle_onu(3), defects_idle_onu(3), SourceFixed, 0, 0, 100, 0, 1);

  // Can open a burst: a hint in co, a poll, a probe, a fixed word every 256 frames
  env.tcont_set(defects_idle_onu(4), defects_idle_onu(4), SourceFixed, 0, 0, 100, 3, 1);
  env.tcont_set(defects_idle_onu(5), defects_idle_onu(5), SourceReport, 0, 0, 0, 0);
  env.tcont_set(defects_idle_onu(6), defects_idle_onu(6), SourceMonitor, 0, 0, 50, 0);
  env.tcont_set(defects_idle_onu(7), defects_idle_onu(7), SourceFixed, 1, 0, 1, 0);
  kept = env.cfg.co ? 4 : 3;
  env.commit();
  env.run_frames(2);

  env.wait_map_done();
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.run_frames(1);
  env.wait_map_done();
  for (int index = 0; index < 8; index++) begin
    defects_ploam_expect(defects_served_onu(index), index >= 8 - kept, label);
  end
  env.run_frames(3);
  env.check_counters();
endtask

// The cases where the specification leaves the withdrawal open: a write after the fixed sweep and
// before map_done, and a pass that a strobe abandons in its pack, after which the ONU of a
// request it may have withdrawn gets a T-CONT. The model takes either answer there and follows
// the block, and every later answer and map is checked.
task automatic test_ploam_open_window();
  int frame;
  string label = "ploam_open_window";
  env.cfg.strict_map_done = 0;
  env.start();
  env.profile_set(0, 10);
  for (int index = 0; index < 8; index++) begin
    env.onu_set(defects_served_onu(index), 0, 1);
    env.onu_set(defects_idle_onu(index), 0, 1);
    env.tcont_set(index, index, SourceFixed, 2 << 8, 0, 2, 0);
  end
  env.commit();
  env.run_frames(2);

  // A write in the pack of the pass that withdraws the eight
  env.wait_map_done();
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.cfg.ready_percent = 5;
  env.run_frames(1);
  while (env.open_map.first_record_cycle < 0) @(negedge env.vif.clk);
  env.ploam(defects_served_onu(0));
  env.cfg.ready_percent = 100;
  env.wait_map_done();
  for (int index = 0; index < 7; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);

  // The next pass is abandoned in its pack, and a T-CONT for the first idle ONU goes live after
  env.cfg.ready_percent = 0;
  env.run_frames(1);
  frame = env.current_frame();
  env.tcont_set(defects_idle_onu(0), defects_idle_onu(0), SourceFixed, 2 << 8, 0, 2, 0);
  env.commit();
  while (env.open_map.first_offer_cycle < 0) @(negedge env.vif.clk);
  env.check(env.current_frame() == frame, $sformatf(
            "%s: the pack did not start in frame %0d", label, frame));
  env.force_strobe(4);
  env.run_frames(1);
  env.cfg.ready_percent = 100;
  env.wait_map_done();
  env.run_frames(1);
  env.wait_map_done();

  // Every request of the idle ONUs is gone or sent by now
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_served_onu(index), 0, label);
  env.run_frames(2);
  env.check_counters();
endtask

// 400 fixed T-CONTs of 8 words on 100 ONUs (64 on 16 at small size), overhead 10, then a commit
task automatic defects_pack_provision();
  int tconts;
  int onus;
  tconts = env.cfg.num_tcont < 400 ? env.cfg.num_tcont : 400;
  onus   = env.cfg.num_onu < 100 ? env.cfg.num_onu : 100;
  env.profile_set(0, 10);
  for (int onu = 0; onu < onus; onu++) env.onu_set(onu, 0, 1);
  for (int alloc_id = 0; alloc_id < tconts; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % onus, SourceFixed, 8 << 8, 0, 8, 0);
  end
  env.commit();
endtask

// The framer takes a record in about one cycle in 20. After it has taken 1 to 40 records of a
// map, rst_n is asserted for 1 to 6 cycles while the framer runs on. In the first cycle out of
// reset an APB access is made and rec_ready is high. Every map_done is checked by the framer
// model, which drops records only at map_abort.
task automatic test_reset_pack();
  int iterations;
  if (!$value$plusargs("iterations=%d", iterations)) iterations = 4;
  env.cfg.ready_percent = 5;
  env.start();
  defects_pack_provision();
  env.run_frames(3);

  for (int iteration = 0; iteration < iterations; iteration++) begin
    int target;
    int cycles;
    int taken;
    longint released;
    olv_apb_item item;
    int unsigned arg_value;
    target = $urandom_range(40, 1);
    cycles = $urandom_range(6, 1);
    arg_value = $urandom();

    // The map to cut, in its pack phase
    env.run_frames(1);
    while (env.downstream.held.size() < target && env.open_map.done_cycle < 0) begin
      @(negedge env.vif.clk);
    end
    taken = env.downstream.held.size();
    if (taken < target) begin
      env.error($sformatf("reset_pack: the map ended after %0d records, before the reset", taken));
      break;
    end
    env.check(env.downstream.next_strobe - env.now > 2 * env.cfg.num_tcont + 64, $sformatf(
              "reset_pack: the pack phase runs until %0d cycles before the strobe",
              env.downstream.next_strobe - env.now
              ));
    $display(
        "reset_pack: rst_n asserted for %0d cycles in cycle %0d of frame %0d, %0d records taken",
        cycles, env.now - env.last_strobe_cycle, env.current_frame(), taken);
    env.vif.rst_n = 1'b0;
    env.wait_cycles(cycles);
    env.vif.rst_n = 1'b1;

    // The block leaves reset two cycles after rst_n rises
    @(negedge env.vif.clk);
    released = env.release_cycle;
    item = new();
    item.write = iteration[0];
    item.addr = iteration[0] ? RegCmdArg1 : RegStatus;
    item.wdata = arg_value;
    env.apb.pending.push_back(item);
    env.downstream.ready_cycle = released + 2;
    while (!item.done) @(negedge env.vif.clk);
    env.check(item.setup_cycle == released + 2, $sformatf(
              "reset_pack: APB access in cycle %0d, the first cycle out of reset is %0d",
              item.setup_cycle,
              released + 2
              ));
    env.check(!item.pslverr, $sformatf(
              "reset_pack: PSLVERR on the first access out of reset to 0x%03x", item.addr));
    if (!item.write) begin
      env.check(!item.rdata[StatusInitDone],
                "reset_pack: STATUS shows initialization done at once");
    end else begin
      int unsigned value;
      env.read(RegCmdArg1, value);
      env.check(value == arg_value, $sformatf(
                "reset_pack: CMD_ARG1 reads 0x%08x after 0x%08x was written out of reset",
                value,
                arg_value
                ));
    end

    // Provision again and run two maps, the framer taking records at the same rate
    env.wait_init();
    env.check_counters();
    defects_pack_provision();
    env.run_frames(3);
  end
  env.check_counters();
endtask

task automatic run_defect_test(string name, output bit matched);
  matched = 1;
  case (name)
    "ploam_inactive": test_ploam_inactive();
    "ploam_no_tcont": test_ploam_no_tcont();
    "ploam_never_granted": test_ploam_never_granted();
    "ploam_withdraw_timing": test_ploam_withdraw_timing();
    "ploam_can_open": test_ploam_can_open();
    "ploam_open_window": test_ploam_open_window();
    "reset_pack": test_reset_pack();
    default: matched = 0;
  endcase
endtask
