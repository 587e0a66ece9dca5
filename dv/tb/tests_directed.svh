// Directed tests of the top level, included in module tb

// Profiles with distinct overheads
task automatic setup_profiles();
  for (int profile = 0; profile < env.cfg.num_profile; profile++) begin
    env.profile_set(profile, 8 + 12 * profile);
  end
endtask

// Data words given to one Alloc-ID over env.maps[first] to env.maps[last]
function automatic longint data_words(int alloc_id, int first, int last);
  longint total = 0;
  for (int index = first; index <= last; index++) begin
    foreach (env.maps[index].records[position]) begin
      model_rec_t record;
      record = env.maps[index].records[position];
      if (record.alloc_id == alloc_id) total += record.grant - (record.dbru ? 1 : 0);
    end
  end
  return total;
endfunction

// Allocations of one Alloc-ID with no data words over the same range
function automatic int polls(int alloc_id, int first, int last);
  int count = 0;
  for (int index = first; index <= last; index++) begin
    foreach (env.maps[index].records[position]) begin
      model_rec_t record;
      record = env.maps[index].records[position];
      if (record.alloc_id == alloc_id && record.grant == (record.dbru ? 1 : 0)) count++;
    end
  end
  return count;
endfunction

// Index in env.maps of the first map built with a commit pushed now
function automatic int first_map_after_commit();
  return env.maps.size() + (env.open_map != null);
endfunction

// Whole words of a rate with 8 fraction bits accrued over passes first to last-1
function automatic longint credit_words(int rate, int first, int last);
  return ((longint'(last) * rate) >> 8) - ((longint'(first) * rate) >> 8);
endfunction

task automatic wait_offset(int offset);
  while (env.now - env.last_strobe_cycle != offset) @(negedge env.vif.clk);
endtask

// Until a record of the Alloc-ID has been taken in the current frame, with room left in it
task automatic wait_status_this_frame(int alloc_id, int room);
  forever begin
    if (env.status_frame.exists(
            alloc_id
        ) && env.status_frame[alloc_id] == env.current_frame() &&
            env.downstream.next_strobe - env.now > room) begin
      break;
    end
    @(negedge env.vif.clk);
  end
endtask

// One report-sourced T-CONT, end to end
task automatic test_single_tcont();
  olv_tcont tcont;
  env.cfg.ready_percent = 70;
  env.start();
  env.profile_set(2, 30);
  env.onu_set(17 % env.cfg.num_onu, 2, 1);
  env.tcont_set(1030, 17 % env.cfg.num_onu, SourceReport, 40 << 8, 120 << 8, 4000, 4);
  env.traffic(1030, TrafficConstant, 300);
  env.commit();
  env.run_frames(12);

  env.check_tcont(1030);
  env.check_onu(17 % env.cfg.num_onu);
  env.check_counters();
  env.check_cmd_result();
  env.check_frame_reg();
  env.check_quantum();
  env.check_map_cycles();
  env.check_live_regs();

  // The room is ample, so the queue never holds more than a few frames of traffic
  tcont = env.population.get(1030);
  env.check(tcont.served > 0, "no word of the T-CONT was carried");
  env.check(tcont.queue <= 4 * 300, $sformatf("queue of %0d words after 12 frames", tcont.queue));
  foreach (env.maps[$].records[index]) begin
    env.check(env.maps[$].records[index].profile == 2 && env.maps[$].records[index].dbru,
              "record without the ONU's profile or without DBRu");
  end
endtask

// Fixed-sourced T-CONTs: every pass grants the whole words of the fixed credit
task automatic test_fixed_only();
  int rates [6] = '{40 << 8, 'h180, 'h40, 'h7C0, 1, 'h1234};
  int first;
  int last;
  env.start();
  setup_profiles();
  for (int onu = 0; onu < 3; onu++) env.onu_set(onu, onu + 1, 1);
  foreach (rates[index]) begin
    env.tcont_set(200 + index, index % 3, SourceFixed, rates[index], 0, 100, 1);
    env.traffic(200 + index, TrafficBacklog, 0);
  end
  env.commit();
  first = first_map_after_commit();
  env.run_frames(20);
  env.wait_map_done();

  last = env.maps.size() - 1;
  foreach (rates[index]) begin
    longint expected;
    expected = credit_words(rates[index], 0, last - first + 1);
    env.check(data_words(200 + index, first, last) == expected, $sformatf(
              "T-CONT %0d with rate 0x%0x got %0d words in %0d maps, expected %0d",
              200 + index,
              rates[index],
              data_words(
                  200 + index, first, last
              ),
              last - first + 1,
              expected
              ));
  end
  env.check_counters();
  env.check_tcont(203);
endtask

// Assured rates with fraction bits, no surplus weight
function automatic int fraction_alloc_id(int index);
  return 7 * index + 9 + env.cfg.num_tcont * (index % 2);
endfunction

task automatic test_assured_fraction();
  int rates [5] = '{'h40, 'h180, 'h1C0, 'h333, 'h1001};
  int first;
  int last;
  env.start();
  setup_profiles();
  env.onu_set(4, 1, 1);
  env.onu_set(5, 3, 1);
  foreach (rates[index]) begin
    env.tcont_set(fraction_alloc_id(index), 4 + index % 2, SourceReport, 0, rates[index], 3000, 0);
    env.traffic(fraction_alloc_id(index), TrafficBacklog, 0);
  end
  env.commit();
  first = first_map_after_commit();
  env.run_frames(28);
  env.wait_map_done();

  // Once the first report is in, the grants follow the credit exactly
  last = env.maps.size() - 1;
  foreach (rates[index]) begin
    longint expected;
    int passes;
    passes   = last - first + 1;
    expected = credit_words(rates[index], passes - 16, passes);
    env.check(data_words(fraction_alloc_id(index), last - 15, last) == expected, $sformatf(
              "T-CONT %0d with assured 0x%0x got %0d words in 16 maps, expected %0d",
              fraction_alloc_id(
                  index
              ),
              rates[index],
              data_words(
                  fraction_alloc_id(index), last - 15, last
              ),
              expected
              ));
  end
  env.check_counters();
  env.check_tcont(fraction_alloc_id(1));
  env.check_quantum();
endtask

// Idle report-sourced T-CONTs are polled once per poll interval
task automatic test_polls();
  int first;
  int last;
  env.start();
  setup_profiles();
  env.param_set(ParamPollInterval, 4);
  for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);
  for (int index = 0; index < 12; index++) begin
    env.tcont_set(index * 5, index % 4, SourceReport, 0, 8 << 8, 500, 1);
  end
  env.traffic(55, TrafficOnOff, 60);
  env.commit();
  first = first_map_after_commit();
  env.run_frames(26);
  env.wait_map_done();

  last = env.maps.size() - 1;
  for (int index = 0; index < 11; index++) begin
    env.check(polls(index * 5, last - 15, last) == 4, $sformatf(
              "idle T-CONT %0d polled %0d times in 16 maps with poll interval 4",
              index * 5,
              polls(
                  index * 5, last - 15, last
              )
              ));
  end
  env.check(data_words(55, first, last) > 0, "T-CONT with on-off traffic never granted data");
  env.check_live_regs();
  env.check_counters();
  env.check_tcont(55);
endtask

// Monitor-sourced T-CONTs: probes, then demand estimated from word counts
task automatic test_monitor_estimate();
  olv_tcont tcont;
  env.cfg.ready_percent = 80;
  env.start();
  setup_profiles();
  env.param_set(ParamMinGrant, 24);
  env.param_set(ParamPollInterval, 3);
  env.onu_set(7, 2, 1);
  env.onu_set(8, 0, 1);
  env.tcont_set(300, 7, SourceMonitor, 0, 100 << 8, 2000, 2);
  env.tcont_set(301, 7, SourceMonitor, 0, 0, 2000, 3);
  env.tcont_set(302, 8, SourceMonitor, 0, 50 << 8, 2000, 1);
  env.tcont_set(303, 8, SourceMonitor, 'h280, 0, 2000, 1);
  env.traffic(300, TrafficConstant, 200);
  env.traffic(301, TrafficRandom, 150);
  env.traffic(303, TrafficConstant, 2);
  env.commit();
  env.run_frames(24);

  tcont = env.population.get(300);
  env.check(tcont.queue <= 4 * 200, $sformatf(
            "monitored T-CONT 300 left %0d words queued", tcont.queue));
  env.check_counters();
  env.check_tcont(300);
  env.check_tcont(302);
  env.check_quantum();
endtask

// CRC failures, unprovisioned and late records, DBRu from T-CONTs that do not report
task automatic test_drops();
  olv_tcont tcont;
  env.cfg.crc_permille = 300;
  env.start();
  setup_profiles();
  env.onu_set(1, 1, 1);
  env.onu_set(2, 2, 1);
  env.tcont_set(70, 1, SourceReport, 8 << 8, 40 << 8, 1000, 2);
  env.tcont_set(71, 1, SourceReport, 0, 30 << 8, 1000, 2);
  env.tcont_set(72, 2, SourceMonitor, 0, 30 << 8, 1000, 2);
  env.tcont_set(73, 2, SourceFixed, 12 << 8, 0, 1000, 0);
  env.traffic(70, TrafficConstant, 120);
  env.traffic(71, TrafficBacklog, 0);
  env.traffic(72, TrafficConstant, 40);
  env.traffic(73, TrafficBacklog, 0);
  env.commit();
  env.run_frames(4);

  tcont = env.population.get(72);
  tcont.force_dbru = 1;
  tcont = env.population.get(73);
  tcont.force_dbru = 1;
  for (int frame = 0; frame < 8; frame++) begin
    int current;
    current = env.current_frame();
    env.wait_cycles(100 + $urandom_range(1000, 0));

    // Slot of 70 holding another Alloc-ID, an invalid slot, and records too old or too new
    env.inject_status(70 + env.cfg.num_tcont, (current + 1) % 65536, 1, 500, 0, 10);
    env.inject_status(40, current, 1, 300, 0, 0, 3);
    env.inject_status(71, (current + 65536 - 3) % 65536, 1, 900, 0, 5, 5);
    env.inject_status(71, (current + 1) % 65536, 1, 900, frame % 2, 5, 7);

    // Two records for one slot in one frame: the later one replaces the earlier
    env.inject_status(70, current, 1, 2000, 0, 0, 9);
    env.inject_status(70, current, 1, 10, 0, 0, 11);
    env.run_frames(1);
  end
  tcont = env.population.get(72);
  tcont.force_dbru = 0;
  tcont = env.population.get(73);
  tcont.force_dbru = 0;
  env.run_frames(3);
  env.check_counters();
  env.check_tcont(70);
  env.check_tcont(71);
endtask

// Reports stop arriving: the demand ages out, then comes back with them
task automatic test_aging();
  olv_tcont tcont;
  env.start();
  setup_profiles();
  env.onu_set(3, 1, 1);
  env.tcont_set(131, 3, SourceReport, 0, 20 << 8, 3000, 2);
  env.tcont_set(132, 3, SourceReport, 4 << 8, 10 << 8, 3000, 1);
  env.traffic(131, TrafficBacklog, 0);
  env.traffic(132, TrafficConstant, 30);
  env.commit();
  env.run_frames(6);
  env.check_tcont(131);

  tcont = env.population.get(131);
  tcont.mute = 1;
  for (int frame = 0; frame < 7; frame++) begin
    env.run_frames(1);
    env.check_tcont(131);
  end
  tcont.mute = 0;
  env.run_frames(6);
  env.check_tcont(131);
  env.check_counters();
endtask

// Register decoding, command results, queue full and the interrupt
task automatic test_reg_errors();
  int unsigned value;
  bit pslverr;
  int accepted;
  int unsigned status;
  int num_tcont;
  int num_onu;
  num_tcont = env.cfg.num_tcont;
  num_onu   = env.cfg.num_onu;
  env.start();

  // Identity
  env.read(RegId, value);
  env.check(value == (IdValue | (env.cfg.co << IdCoBit)), $sformatf("ID 0x%08x", value));

  // Every address: the environment checks PSLVERR and the read value of unlisted ones
  for (int unsigned addr = 0; addr < 'h200; addr += 4) env.reg_read(addr, value, pslverr);
  for (int unsigned addr = 'h200; addr < 'h1000; addr += 'h7C) env.reg_read(addr, value, pslverr);
  env.reg_read('h001, value, pslverr);
  env.reg_read('h102, value, pslverr);
  env.reg_write('h038, 'hFFFF_FFFF, pslverr);
  env.reg_write('h06C, 'hFFFF_FFFF, pslverr);
  env.reg_write('h130, 'hFFFF_FFFF, pslverr);
  env.reg_write('hFFC, 'hFFFF_FFFF, pslverr);
  env.reg_write('h012, 'hFFFF_FFFF, pslverr);

  // Read-only registers ignore writes
  for (int unsigned addr = 0; addr < 'h100; addr += 4) begin
    if (is_listed(addr) && is_read_only(addr)) env.reg_write(addr, 'hFFFF_FFFF, pslverr);
  end
  env.read(RegId, value);
  env.check(value == (IdValue | (env.cfg.co << IdCoBit)), "ID changed by a write");
  env.check_live_regs();

  // Read-write registers
  for (int index = 0; index < NumCmdArgs; index++) begin
    env.write(RegCmdArg0 + 4 * index, 'hA5C3_0F00 + index);
    env.read(RegCmdArg0 + 4 * index, value);
    env.check(value == 'hA5C3_0F00 + index, $sformatf("CMD_ARG%0d reads 0x%08x", index, value));
  end
  env.write(RegIrqEnable, 'hFFF);
  env.read(RegIrqEnable, value);
  env.check(value[11:0] == 'hFFF, $sformatf("IRQ_ENABLE reads 0x%08x", value));
  env.write(RegIrqEnable, 0);

  // Ops outside 1 to 8
  for (int op = 9; op < 16; op++) env.reg_write(RegCmdOp, op, pslverr);
  env.reg_write(RegCmdOp, 0, pslverr);

  // Every result code
  env.tcont_set(5, num_onu, SourceReport, 0, 0, 10, 1);
  env.check_cmd_result();
  env.tcont_set(5, 1, 3, 0, 0, 10, 1);
  env.check_cmd_result();
  env.tcont_set(5, 1, SourceFixed, 'h1001, 0, 16, 1);
  env.check_cmd_result();
  env.tcont_set(5, 1, SourceFixed, 'h1001, 0, 17, 1);
  env.check_cmd_result();
  env.tcont_set(5 + num_tcont, 1, SourceReport, 0, 0, 10, 1);
  env.check_cmd_result();
  env.tcont_del(5 + num_tcont);
  env.check_cmd_result();
  env.tcont_del(6);
  env.check_cmd_result();
  env.onu_set(num_onu, 0, 1);
  env.check_cmd_result();
  env.onu_set(num_onu - 1, 3, 1);
  env.check_cmd_result();
  env.profile_set(3, 77);
  env.check_cmd_result();
  env.param_set(3, 1);
  env.check_cmd_result();
  env.param_set(ParamMinGrant, 0);
  env.check_cmd_result();
  env.param_set(ParamMinGrant, 65536);
  env.check_cmd_result();
  env.param_set(ParamPollInterval, 0);
  env.check_cmd_result();
  env.param_set(ParamPollInterval, 256);
  env.check_cmd_result();
  env.param_set(ParamDeadline, 0);
  env.check_cmd_result();
  env.param_set(ParamDeadline, DeadlineLimit + 1);
  env.check_cmd_result();
  env.param_set(ParamDeadline, DeadlineLimit);
  env.param_set(ParamMinGrant, 65535);
  env.param_set(ParamPollInterval, 255);
  env.command(OpReadOnu, num_onu, 0, 0, 0, pslverr);
  env.check_cmd_result();
  env.check_tcont(9);
  env.check_tcont(5);
  env.check_onu(num_onu - 1);
  env.onu_set(1, 1, 1);
  env.commit();
  env.run_frames(2);
  env.check_live_regs();
  env.check_tcont(5);
  env.check_cmd_result();

  // The queue fills behind a COMMIT and drains at the strobe
  env.param_set(ParamMinGrant, 16);
  env.param_set(ParamDeadline, DeadlineReset);
  env.wait_map_done();
  env.wait_cycles(50);
  env.commit();
  env.read(RegStatus, status);
  env.check(status[StatusCommitQueued], "STATUS shows no COMMIT queued");
  accepted = 1;
  for (int attempt = 0; attempt < env.cfg.cmd_depth + 2; attempt++) begin
    env.write(RegCmdArg0, 2);
    env.reg_write(RegCmdOp, OpReadOnu, pslverr);
    if (pslverr) break;
    accepted++;
  end
  env.read(RegStatus, status);
  env.check(
      accepted == env.cfg.cmd_depth, $sformatf(
      "queue took %0d commands with a COMMIT at its head, depth %0d", accepted, env.cfg.cmd_depth));
  env.check(status[StatusQueueLsb+:StatusQueueW] == env.cfg.cmd_depth, $sformatf(
            "STATUS shows %0d queue entries when full", status[StatusQueueLsb+:StatusQueueW]));
  env.run_frames(1);
  env.wait_map_done();
  env.read(RegStatus, status);
  env.check(!status[StatusCommitQueued], "STATUS shows a COMMIT queued after its strobe");
  env.check_cmd_result();
  env.check_live_regs();

  // PLOAMu table: a bad ONU, merging, and a full table
  env.ploam(num_onu);
  for (int onu = 0; onu < env.cfg.ploam_depth + 1; onu++) env.ploam(onu + 2);
  env.ploam(2);
  env.ploam(num_onu - 1);

  // Write-clear counters and the interrupt
  env.check_counters();
  env.clear_counter(CntCmdRefused);
  env.check_counters();
  env.check_irq(0);
  env.write(RegIrqEnable, 1 << CntCmdRefused);
  env.check_irq(1 << CntCmdRefused);
  env.write(RegIrqStatus, 1 << CntCmdRefused);
  env.check_irq(1 << CntCmdRefused);
  env.tcont_del(33);
  env.check_irq(1 << CntCmdRefused);
  env.write(RegIrqEnable, 0);
  env.check_irq(0);
  env.write(RegIrqStatus, 'hFFF);
  env.check_irq(0);
  env.check_counters();
  env.check_map_cycles();
  env.write(RegMapCycles, 0);
  env.check_map_cycles();
  env.run_frames(1);
  env.check_map_cycles();
  env.check_frame_reg();
endtask

// Quiet windows from both sources, across frames, and every rejection
task automatic test_quiet_windows();
  int status;
  int frame_words;
  frame_words = env.cfg.frame_words;
  env.start();
  setup_profiles();
  for (int onu = 0; onu < 6; onu++) env.onu_set(onu, onu % 4, 1);
  for (int index = 0; index < 12; index++) begin
    env.tcont_set(index, index % 6, index % 3 == 2 ? SourceFixed : SourceReport, (10 + index) << 8,
                  (40 + 10 * index) << 8, 2000, 1 + index % 4);
    env.traffic(index, TrafficBacklog, 0);
  end
  env.commit();
  env.run_frames(3);

  // Accepted: short, multi-frame, and from QUIET_REQ
  env.quiet_port(2, 500);
  env.wait_quiet_port();
  env.quiet_port(3, 2 * frame_words + frame_words / 2);
  env.wait_quiet_port();
  env.quiet_apb(4, 1200, status);
  env.run_frames(1);

  // Rejected: too late, malformed, then the table is full
  env.quiet_port(1, 100);
  env.quiet_port(0, 100);
  env.quiet_port(2, 0);
  env.quiet_port(5, 300);
  env.quiet_port(6, 300);
  env.quiet_port(7, 300);
  env.wait_quiet_port();
  env.quiet_apb(1, 100, status);
  env.quiet_apb(3, 0, status);
  env.run_frames(6);

  // Both sources in one cycle: the port's request is taken first
  env.quiet_port(2, 50);
  env.quiet_port(2, 60);
  env.quiet_port(2, 70);
  env.wait_quiet_port();
  env.quiet_both(3, 400, 3, 800, status);
  env.run_frames(1);
  env.quiet_both(2, 0, 2, 900, status);
  env.run_frames(6);
  env.check_counters();
  env.check_tcont(4);
endtask

// A small deadline with backpressure forces the fallback map
task automatic test_deadline_fallback();
  env.cfg.strict_map_done = 0;
  env.start();
  setup_profiles();
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % 4, 1);
  for (int index = 0; index < 40; index++) begin
    env.tcont_set(index, index % env.cfg.num_onu, index % 4 == 3 ? SourceMonitor : SourceReport,
                  (4 + index % 7) << 8, (20 + index) << 8, 1500, 1 + index % 5);
    env.traffic(index, index % 5 == 0 ? TrafficRandom : TrafficBacklog, 80);
  end
  env.ploam(3);
  env.ploam(9);
  env.param_set(ParamDeadline, 1500);
  env.commit();
  env.run_frames(4);
  env.check_live_regs();

  // Records trickle out, so the pack cannot finish by the deadline
  env.cfg.ready_percent = 3;
  for (int frame = 0; frame < 4; frame++) begin
    env.run_frames(1);
    env.resync_deficits();
    if (frame == 1) env.ploam(5);
  end
  env.cfg.ready_percent = 100;
  env.run_frames(2);
  env.check_counters();

  // A deadline that may cut the sweeps themselves
  env.param_set(ParamDeadline, 60 + $urandom_range(300, 0));
  env.commit();
  env.cfg.ready_percent = 20;
  for (int frame = 0; frame < 4; frame++) begin
    env.run_frames(1);
    env.resync_deficits();
  end
  env.param_set(ParamDeadline, DeadlineReset * env.cfg.frame_words / 38880);
  env.commit();
  env.cfg.ready_percent = 100;
  env.run_frames_resync(6);
  env.check_counters();
  env.check_frame_reg();
endtask

// Strobes before map_done abandon the map
task automatic test_strobe_early();
  env.cfg.strict_map_done = 0;
  env.start();
  setup_profiles();
  for (int onu = 0; onu < 8; onu++) env.onu_set(onu, onu % 4, 1);
  for (int index = 0; index < 30; index++) begin
    env.tcont_set(index * 2, index % 8, SourceReport, (index % 3) << 8, (30 + index) << 8, 1200,
                  1 + index % 3);
    env.traffic(index * 2, TrafficBacklog, 0);
  end
  env.commit();
  env.run_frames(4);

  // Very early, during the sweeps
  wait_offset(10);
  env.force_strobe(20 + $urandom_range(20, 0));
  env.run_frames(1);
  env.resync_deficits();
  env.run_frames_resync(3);

  // After the first records, during the pack
  env.cfg.ready_percent = 10;
  while (env.open_map.first_record_cycle < 0) @(negedge env.vif.clk);
  env.force_strobe(8);
  env.run_frames(1);
  env.cfg.ready_percent = 100;
  env.resync_deficits();
  env.run_frames_resync(4);

  // After map_done: a short frame with a complete map
  env.wait_map_done();
  env.force_strobe(40);
  env.run_frames(6);
  env.check_counters();
  env.check_frame_reg();
endtask

// A report for an Alloc-ID deprovisioned in the same frame
task automatic test_deprov_same_frame();
  int frame;
  env.start();
  setup_profiles();
  env.onu_set(1, 1, 1);
  env.onu_set(2, 2, 1);
  env.tcont_set(70, 1, SourceReport, 0, 60 << 8, 1000, 1);
  env.onu_set(9, 1, 1);
  env.tcont_set(71, 9, SourceReport, 0, 60 << 8, 1000, 1);
  env.tcont_set(72, 2, SourceMonitor, 0, 60 << 8, 1000, 1);
  env.traffic(70, TrafficBacklog, 0);
  env.traffic(71, TrafficBacklog, 0);
  env.traffic(72, TrafficConstant, 100);
  env.commit();
  env.run_frames(5);

  // 71 goes before its record arrives in this frame, 70 after it
  wait_offset(2);
  frame = env.current_frame();
  env.tcont_del(71);
  wait_status_this_frame(70, 100);
  env.check(env.current_frame() == frame, "T-CONT 70 sent no record in the frame");
  env.tcont_del(70);
  env.commit();
  wait_offset(env.cfg.frame_words - 20);
  env.check(env.current_frame() == frame && env.status_frame[71] == frame,
            "the deletions and both records did not fall in one frame");
  env.run_frames(3);

  // A new Alloc-ID in a slot whose former owner reports in the same frame
  wait_status_this_frame(72, 100);
  env.tcont_del(72);
  env.tcont_set(72 + env.cfg.num_tcont, 2, SourceReport, 0, 20 << 8, 500, 1);
  env.traffic(72 + env.cfg.num_tcont, TrafficConstant, 50);
  env.commit();
  env.run_frames(4);
  env.check_counters();
  env.check_tcont(70);
  env.check_tcont(72 + env.cfg.num_tcont);
endtask

// A weight change committed while the surplus rounds run
task automatic test_weight_change_surplus();
  int target;
  int earliest = -1;
  env.start();
  setup_profiles();
  for (int onu = 0; onu < 8; onu++) env.onu_set(onu, onu % 4, 1);
  for (int index = 0; index < 24; index++) begin
    env.tcont_set(index, index % 8, SourceReport, 0, 10 << 8, 3000, 1 + index % 4);
    env.traffic(index, TrafficBacklog, 0);
  end
  env.commit();
  env.run_frames(4);

  // The surplus rounds of a pass vary from one to four, so the push is aimed by the earliest
  // pack seen so far
  for (int change = 0; change < 6; change++) begin
    int alloc_id;
    alloc_id = $urandom_range(23, 0);
    env.wait_map_done();
    if (earliest < 0 || env.open_map.first_record_cycle < earliest)
      earliest = env.open_map.first_record_cycle;
    target = earliest / 2;
    target += $urandom_range(earliest / 6, 0);
    if (target < 8) target = 8;

    // Arguments first, so that only the op write falls inside the pass
    env.write(RegCmdArg0, alloc_id | ((alloc_id % 8) << 16) | (SourceReport << 24));
    env.write(RegCmdArg1, 0);
    env.write(RegCmdArg2, 10 << 8);
    env.write(RegCmdArg3, 3000 | ((1 + (change * 7 + alloc_id) % 9) << 16));
    env.run_frames(1);
    wait_offset(target);
    env.tcont_set(alloc_id, alloc_id % 8, SourceReport, 0, 10 << 8, 3000,
                  1 + (change * 7 + alloc_id) % 9);
    env.commit();
    $display("weight of T-CONT %0d set to %0d in cycle %0d of frame %0d", alloc_id,
             1 + (change * 7 + alloc_id) % 9, env.now - env.last_strobe_cycle, env.current_frame());
    env.check(env.open_map.first_record_cycle < 0, "weight change pushed after the pack began");
    env.run_frames(2);
  end
  env.check_counters();
  env.check_quantum();
  env.check_tcont(3);
endtask

// A quiet window across the frame edge that leaves less than one burst's overhead
task automatic test_quiet_edge();
  int frame_words;
  frame_words = env.cfg.frame_words;
  env.start();
  env.profile_set(1, 40);
  env.onu_set(2, 1, 1);
  env.onu_set(3, 1, 1);
  env.tcont_set(10, 2, SourceFixed, 20 << 8, 0, 100, 0);
  env.tcont_set(11, 3, SourceReport, 5 << 8, 30 << 8, 500, 2);
  env.traffic(10, TrafficBacklog, 0);
  env.traffic(11, TrafficBacklog, 0);
  env.commit();
  env.run_frames(3);

  // Leaves 30 words, less than the overhead
  env.quiet_port(2, 2 * frame_words - 30);
  env.wait_quiet_port();
  env.run_frames(4);

  // Leaves the overhead and one word
  env.quiet_port(2, 2 * frame_words - 41);
  env.wait_quiet_port();
  env.run_frames(4);

  // Leaves room for the fixed grant alone
  env.quiet_port(3, frame_words + frame_words - 61);
  env.wait_quiet_port();
  env.run_frames(5);
  env.check_counters();
endtask

// An ONU deactivated between passes, then activated again
task automatic test_onu_deactivate();
  env.start();
  setup_profiles();
  for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);
  for (int index = 0; index < 12; index++) begin
    env.tcont_set(index + 16, index % 4, index % 3 == 1 ? SourceMonitor : SourceReport, 3 << 8,
                  (20 + index) << 8, 800, 2);
    env.traffic(index + 16, TrafficRandom, 100);
  end
  env.commit();
  env.run_frames(4);

  env.wait_map_done();
  env.ploam(2);
  env.onu_set(2, 2, 0);
  env.commit();
  env.run_frames(3);
  env.check_onu(2);
  env.check_tcont(18);

  env.wait_map_done();
  env.onu_set(2, 3, 1);
  env.commit();
  env.run_frames(4);
  env.check_onu(2);
  env.check_tcont(18);
  env.check_counters();
endtask

// co: a hint that overshoots the later report leaves a demand of 0
task automatic test_hint_overshoot();
  env.start();
  setup_profiles();
  env.onu_set(5, 1, 1);
  env.tcont_set(85, 5, SourceReport, 0, 200 << 8, 4000, 2, 1);
  env.tcont_set(86, 5, SourceReport, 0, 50 << 8, 4000, 2, 1);
  env.traffic(85, TrafficConstant, 40);
  env.traffic(86, TrafficConstant, 40);
  env.commit();
  env.run_frames(4);

  env.hint(85, 2, 2000);
  env.hint(86, 3, 900);
  env.wait_hints();
  for (int frame = 0; frame < 6; frame++) begin
    env.run_frames(1);
    env.check_tcont(85);
    env.check_tcont(86);
  end
  env.check_counters();
endtask

// Reset alone in mid-traffic, then provision again and run
task automatic provision_mixed(int count);
  setup_profiles();
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % 4, 1);
  for (int index = 0; index < count; index++) begin
    env.tcont_set(index * 3 % env.cfg.num_tcont + 64 * (index % 3), index % env.cfg.num_onu,
                  index % 3, (index % 4) << 7, (10 + index) << 8, 600, index % 5);
    env.traffic(index * 3 % env.cfg.num_tcont + 64 * (index % 3), TrafficRandom, 60);
  end
  env.commit();
endtask

task automatic test_reset_mid_traffic();
  env.cfg.ready_percent = 80;
  env.cfg.lateness_max  = 400;
  env.start();
  provision_mixed(20);
  env.run_frames(4);

  env.wait_cycles($urandom_range(env.cfg.frame_words - 1, 0));
  env.reset_dut(3 + $urandom_range(20, 0));
  env.check_counters();
  provision_mixed(20);
  env.run_frames(6);
  env.check_counters();
  env.check_frame_reg();
  env.check_tcont(3);
endtask

// An access on every port in the first cycle after the reset ends
task automatic test_reset_first_cycle();
  olv_apb_item item;
  longint released;
  env.start();
  provision_mixed(10);
  env.run_frames(3);

  for (int round = 0; round < 2; round++) begin
    @(negedge env.vif.clk);
    env.vif.rst_n = 1'b0;
    env.wait_cycles(3 + round);
    env.vif.rst_n = 1'b1;

    // The block leaves reset two cycles after rst_n rises
    @(negedge env.vif.clk);
    released = env.release_cycle;
    item = new();
    item.write = round[0];
    item.addr = round == 0 ? RegStatus : RegCmdArg2;
    item.wdata = 'h1234;
    env.apb.pending.push_back(item);
    env.force_strobe(2);
    env.inject_status(5, env.downstream.next_frame, 1, 100, 0, 10, 2);
    env.quiet_port(3, 200);
    if (env.cfg.co) env.hint(5, 2, 100);

    // The environment checks that the quiet and hint ports stay closed until the first strobe
    while (!item.done) @(negedge env.vif.clk);
    env.check(item.setup_cycle == released + 2, "APB access not in the first cycle out of reset");
    if (!item.write)
      env.check(!item.rdata[StatusInitDone], "STATUS shows initialization done at once");
    env.wait_init();
    env.wait_quiet_port();
    env.wait_hints();
    env.check_counters();
    provision_mixed(10);
    env.run_frames(4);
    env.check_counters();
  end
endtask

// Constrained-random configurations and traffic
class olv_random_plan;
  rand int unsigned tconts;
  rand int unsigned onus;
  rand int unsigned frames;
  rand int unsigned ready_percent;
  rand int unsigned crc_permille;
  rand int unsigned lateness_max;
  rand int unsigned min_grant;
  rand int unsigned poll_interval;
  rand int unsigned load_percent;
  rand int unsigned event_percent;
  int num_tcont;
  int num_onu;

  constraint c_sizes {
    tconts inside {[1 : num_tcont]};
    onus inside {[1 : num_onu]};
    frames inside {[10 : 24]};
  }

  constraint c_knobs {
    ready_percent inside {[30 : 100]};
    crc_permille inside {[0 : 100]};
    lateness_max inside {[0 : 1500]};
    min_grant inside {[1 : 64]};
    poll_interval inside {[1 : 12]};
    load_percent inside {[20 : 200]};
    event_percent inside {[20 : 80]};
  }
endclass

task automatic random_tcont(int alloc_id, int onus, int mean_words);
  int src;
  int fixed_rate;
  int max_words;
  src = $urandom_range(2, 0);
  fixed_rate = ($urandom_range(3, 0) == 0) ? $urandom_range(20 << 8, 0) : 0;
  max_words = ((fixed_rate + 255) >> 8) + $urandom_range(2000, 0);
  env.tcont_set(alloc_id, $urandom_range(onus - 1, 0), src, fixed_rate, $urandom_range(
                mean_words << 8, 0), max_words, $urandom_range(8, 0), $urandom_range(1, 0));
  env.traffic(alloc_id, olv_traffic_e'($urandom_range(4, 0)), mean_words);
endtask

// One event under traffic: provisioning, errors, quiet windows, PLOAMu, records or hints
task automatic random_event(olv_random_plan plan, int alloc_ids[$], int mean_words);
  int status;
  int alloc_id;
  int kind;
  alloc_id = alloc_ids[$urandom_range(alloc_ids.size()-1, 0)];
  kind = $urandom_range(11, 0);
  if (env.verbose) begin
    $display("[%0d] random event %0d, T-CONT %0d, cycle %0d of frame %0d", env.now, kind, alloc_id,
             env.now - env.last_strobe_cycle, env.current_frame());
  end
  case (kind)
    0:  random_tcont(alloc_id, plan.onus, mean_words);
    1:  env.tcont_del(alloc_id);
    2:  env.onu_set($urandom_range(plan.onus - 1, 0), $urandom_range(3, 0), $urandom_range(1, 0));
    3:  env.tcont_set($urandom_range(16383, 0), env.cfg.num_onu + 1, SourceReport, 0, 0, 1, 1);
    4:  env.quiet_port($urandom_range(15, 0), $urandom_range(env.cfg.frame_words, 0));
    5:  env.quiet_apb($urandom_range(15, 0), $urandom_range(env.cfg.frame_words / 2, 0), status);
    6:  env.ploam($urandom_range(plan.onus, 0));
    7:  env.inject_status($urandom_range(16383, 0), env.current_frame(), 1, 100, 0, 10);
    8:  env.cfg.ready_percent = $urandom_range(100, 30);
    9:  env.param_set($urandom_range(1, 0), $urandom_range(40, 0));
    10: env.profile_set($urandom_range(3, 0), $urandom_range(64, 0));
    default: begin
      if (env.cfg.co) begin
        for (int count = 0; count < 8; count++) begin
          env.hint(alloc_ids[$urandom_range(alloc_ids.size()-1, 0)], $urandom_range(5, 1),
                   $urandom_range(3000, 0));
        end
      end
    end
  endcase
endtask

task automatic test_random();
  olv_random_plan plan;
  int alloc_ids[$];
  int mean_words;
  plan = new();
  plan.num_tcont = env.cfg.num_tcont;
  plan.num_onu = env.cfg.num_onu;
  if (!plan.randomize()) $fatal(1, "random plan could not be drawn");
  if (env.cfg.num_tcont > 64) plan.frames = 6;
  $display("random plan: %0d T-CONTs on %0d ONUs, %0d frames, ready %0d%%, load %0d%%",
           plan.tconts, plan.onus, plan.frames, plan.ready_percent, plan.load_percent);
  env.cfg.ready_percent = plan.ready_percent;
  env.cfg.crc_permille  = plan.crc_permille;
  env.cfg.lateness_max  = plan.lateness_max;
  env.start();

  setup_profiles();
  env.param_set(ParamMinGrant, plan.min_grant);
  env.param_set(ParamPollInterval, plan.poll_interval);
  for (int onu = 0; onu < plan.onus; onu++) env.onu_set(onu, $urandom_range(3, 0), 1);
  mean_words = env.cfg.frame_words * plan.load_percent / 100 / plan.tconts + 1;
  for (int index = 0; index < plan.tconts; index++) begin
    int alloc_id;
    alloc_id = index + env.cfg.num_tcont * $urandom_range(3, 0);
    alloc_ids.push_back(alloc_id);
    random_tcont(alloc_id, plan.onus, mean_words);
  end
  env.commit();
  env.run_frames(2);

  for (int frame = 0; frame < plan.frames; frame++) begin
    env.wait_cycles($urandom_range(env.cfg.frame_words / 4, 0));
    repeat ($urandom_range(
        3, 0
    )) begin
      if ($urandom_range(99, 0) < plan.event_percent) random_event(plan, alloc_ids, mean_words);
    end
    if ($urandom_range(2, 0) == 0) env.commit();
    env.run_frames(1);
  end
  env.cfg.ready_percent = 100;
  env.commit();
  env.run_frames(4);
  env.check_counters();
  env.check_cmd_result();
  env.check_frame_reg();
  env.check_quantum();
  env.check_tcont(alloc_ids[0]);
endtask

// co: each legal hint offset and rejected ones
task automatic test_hint_offsets();
  env.start();
  setup_profiles();
  env.onu_set(6, 2, 1);
  env.tcont_set(100, 6, SourceReport, 0, 400 << 8, 3000, 2, 1);
  env.tcont_set(101, 6, SourceMonitor, 0, 400 << 8, 3000, 2, 1);
  env.traffic(100, TrafficConstant, 20);
  env.traffic(101, TrafficConstant, 20);
  env.commit();
  env.run_frames(3);

  for (int offset = 0; offset < 8; offset++) begin
    env.hint(100, offset, 100 * (offset + 1));
    env.hint(101, offset, 150 * (offset + 1));
  end
  env.wait_hints();
  for (int frame = 0; frame < 6; frame++) begin
    env.run_frames(1);
    env.check_tcont(100);
  end
  env.check_counters();
endtask

// co: one hint per frame at the longest lead
task automatic test_hint_lead();
  env.start();
  setup_profiles();
  for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);
  for (int index = 0; index < 8; index++) begin
    env.tcont_set(index + 40, index % 4, SourceReport, 0, 60 << 8, 2500, 1 + index % 3, 1);
    env.traffic(index + 40, TrafficConstant, 50 + 20 * index);
  end
  env.commit();
  env.run_frames(3);
  for (int frame = 0; frame < 12; frame++) begin
    env.wait_cycles($urandom_range(env.cfg.frame_words / 2, 0));
    env.hint(40 + frame % 8, 4, 300 + 50 * frame);
    env.run_frames(1);
  end
  env.run_frames(5);
  env.check_counters();
  env.check_tcont(41);
endtask

// co: hints whose T-CONT is gone, not hint-enabled or another Alloc-ID by their target map
task automatic test_hint_deprov();
  env.start();
  setup_profiles();
  env.onu_set(2, 1, 1);
  env.tcont_set(20, 2, SourceReport, 0, 80 << 8, 2000, 1, 1);
  env.tcont_set(21, 2, SourceReport, 0, 80 << 8, 2000, 1, 1);
  env.tcont_set(22, 2, SourceReport, 0, 80 << 8, 2000, 1, 0);
  env.traffic(20, TrafficConstant, 30);
  env.traffic(21, TrafficConstant, 30);
  env.traffic(22, TrafficConstant, 30);
  env.commit();
  env.run_frames(3);

  env.hint(20, 3, 700);
  env.hint(21, 4, 700);
  env.hint(22, 2, 700);
  env.hint(21 + env.cfg.num_tcont, 2, 700);
  env.wait_hints();
  env.tcont_del(20);
  env.commit();
  env.run_frames(1);
  env.tcont_del(21);
  env.tcont_set(21 + 2 * env.cfg.num_tcont, 2, SourceReport, 0, 80 << 8, 2000, 1, 1);
  env.commit();
  env.run_frames(6);
  env.check_counters();
  env.check_tcont(21 + 2 * env.cfg.num_tcont);
endtask

// co: hints arriving while the assured sweep of their target map runs
task automatic test_hint_race();
  env.start();
  setup_profiles();
  for (int onu = 0; onu < 8; onu++) env.onu_set(onu, onu % 4, 1);
  for (int index = 0; index < env.cfg.num_tcont; index += 2) begin
    env.tcont_set(index, index % 8, SourceReport, 0, 30 << 8, 1500, 1 + index % 4, 1);
    env.traffic(index, TrafficRandom, 40);
  end
  env.commit();
  env.run_frames(3);

  for (int frame = 0; frame < 10; frame++) begin
    wait_offset(2 + $urandom_range(60, 0));
    for (int index = 0; index < env.cfg.num_tcont; index += 2) begin
      env.hint((index + frame) % env.cfg.num_tcont, 2 + (index + frame) % 3, $urandom_range(1500, 0
               ));
    end
    env.wait_hints();
    env.run_frames(1);
  end
  env.run_frames(4);
  env.check_counters();
  env.check_tcont(10);
endtask

// co: hints at one per cycle for a long stretch
task automatic test_hint_backpressure();
  env.start();
  setup_profiles();
  for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);
  for (int index = 0; index < 16; index++) begin
    env.tcont_set(index * 4, index % 4, SourceReport, 0, 20 << 8, 1000, 1, 1);
    env.traffic(index * 4, TrafficRandom, 50);
  end
  env.commit();
  env.run_frames(2);

  for (int frame = 0; frame < 4; frame++) begin
    for (int count = 0; count < env.cfg.frame_words / 2; count++) begin
      env.hint(4 * $urandom_range(15, 0), $urandom_range(7, 0), $urandom_range(2000, 0));
    end
    env.wait_hints();
    env.run_frames(1);
  end
  env.run_frames(4);
  $display("longest run of hint_ready low: %0d cycles", env.hint_ready_low_longest);
  env.check_counters();
endtask

// Reset of the block alone while hints stream in, then the same hints after provisioning again
task automatic test_hint_reset();
  env.start();
  for (int round = 0; round < 2; round++) begin
    setup_profiles();
    for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);
    for (int index = 0; index < 16; index++) begin
      env.tcont_set(index * 4, index % 4, SourceReport, 0, 20 << 8, 1000, 1, 1);
      env.traffic(index * 4, TrafficRandom, 50);
    end
    env.commit();
    env.run_frames(2);
    for (int count = 0; count < env.cfg.frame_words / 4; count++) begin
      env.hint(4 * $urandom_range(15, 0), $urandom_range(5, 1), $urandom_range(2000, 0));
    end
    env.wait_cycles($urandom_range(env.cfg.frame_words / 8, 10));
    if (round == 0) env.reset_dut(3 + $urandom_range(20, 0));
  end
  env.wait_hints();
  env.run_frames(4);
  env.check_counters();
endtask

// Fallback map from the latest legal deadline at full size: records are held back until the
// deadline, so only the fallback map can be sent, and it must end before the strobe
task automatic test_fallback_latest();
  int deadline;
  int fallbacks;
  int latest;
  longint deadline_cycle;
  env.cfg.strict_map_done = 0;
  env.start();
  setup_profiles();
  deadline = 35000 * env.cfg.frame_words / 38880;
  env.add_backlogged(env.cfg.num_tcont, env.cfg.num_onu, SourceReport, 6 << 8, 10 << 8, 4000, 1);
  env.param_set(ParamDeadline, deadline);
  env.commit();
  env.run_frames(3);

  for (int frame = 0; frame < 3; frame++) begin
    fallbacks = 0;
    foreach (env.maps[index]) if (env.maps[index].status == 2) fallbacks++;
    env.cfg.ready_percent = 0;
    deadline_cycle = env.downstream.next_strobe - env.cfg.frame_words + deadline;
    while (env.now <= deadline_cycle) env.wait_cycles(1);
    env.cfg.ready_percent = 100;
    env.run_frames(1);
    foreach (env.maps[index]) if (env.maps[index].status == 2) fallbacks--;
    if (fallbacks != -1) begin
      env.error(
          $sformatf(
          "frame %0d: %0d fallback maps ended before the strobe, expected 1", frame, -fallbacks));
    end
  end
  latest = 0;
  foreach (env.maps[index]) begin
    if (env.maps[index].status == 2 && env.maps[index].done_cycle > latest) begin
      latest = env.maps[index].done_cycle;
    end
  end
  $display("FIGURE fallback_latest: fallback map done at cycle %0d of %0d, deadline %0d", latest,
           env.cfg.frame_words, deadline);

  // The fixed-sweep parts alone decide a fallback map, so the deficits are read back once here
  env.resync_deficits();
  env.run_frames_resync(2);
  env.check_counters();
endtask

// A test that needs the co build fails in the sr build
function automatic bit needs_co(string name);
  if (!env.cfg.co) begin
    env.error($sformatf("test %s needs the co build", name));
    return 1;
  end
  return 0;
endfunction

task automatic run_directed_test(string name, output bit matched);
  matched = 1;
  case (name)
    "single_tcont": test_single_tcont();
    "fixed_only": test_fixed_only();
    "assured_fraction": test_assured_fraction();
    "polls": test_polls();
    "monitor_estimate": test_monitor_estimate();
    "drops": test_drops();
    "aging": test_aging();
    "reg_errors": test_reg_errors();
    "quiet_windows": test_quiet_windows();
    "deadline_fallback": test_deadline_fallback();
    "fallback_latest": test_fallback_latest();
    "strobe_early": test_strobe_early();
    "deprov_same_frame": test_deprov_same_frame();
    "weight_change_surplus": test_weight_change_surplus();
    "quiet_edge": test_quiet_edge();
    "onu_deactivate": test_onu_deactivate();
    "reset_mid_traffic": test_reset_mid_traffic();
    "reset_first_cycle": test_reset_first_cycle();
    "random": test_random();
    "hint_overshoot": if (!needs_co(name)) test_hint_overshoot();
    "hint_offsets": if (!needs_co(name)) test_hint_offsets();
    "hint_lead": if (!needs_co(name)) test_hint_lead();
    "hint_deprov": if (!needs_co(name)) test_hint_deprov();
    "hint_race": if (!needs_co(name)) test_hint_race();
    "hint_backpressure": if (!needs_co(name)) test_hint_backpressure();
    "hint_reset": if (!needs_co(name)) test_hint_reset();
    default: matched = 0;
  endcase
endtask
