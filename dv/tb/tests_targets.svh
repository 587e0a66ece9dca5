// Target measurements at full size, included in module tb

localparam int TargetMapCycles = 30000;
localparam real TargetFillPercent = 99.0;
localparam int TargetGuaranteeDelay = 2;
localparam real TargetFairnessQuanta = 1.0;
localparam int TargetBacklogBufocc = 1_000_000;

// Records of the map built in frame `frame`, from env.maps; 0 when that map is not there
function automatic bit target_map_of(int frame, output olv_map_result found);
  found = null;
  for (int index = env.maps.size() - 1; index >= 0; index--) begin
    if (env.maps[index].frame == frame) begin
      found = env.maps[index];
      return 1;
    end
  end
  return 0;
endfunction

// Data words of each Alloc-ID in one map
function automatic void target_data_of(olv_map_result map, output int data[int]);
  data.delete();
  foreach (map.records[index]) begin
    model_rec_t record = map.records[index];
    if (!data.exists(record.alloc_id)) data[record.alloc_id] = 0;
    data[record.alloc_id] += record.grant - (record.dbru ? olv_pkg::DbruWords : 0);
  end
endfunction

// Every ONU active on profile onu % 4, Alloc-IDs 0 to count-1 spread over
// the ONUs, report-sourced, then a commit
task automatic target_provision(int count, int fixed_words, int assured_words, int weights,
                                int overhead_step);
  for (int profile = 0; profile < env.cfg.num_profile; profile++)
    env.profile_set(profile, overhead_step * (profile + 1));
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, fixed_words << 8,
                  assured_words << 8, WordMax, 1 + alloc_id % weights);
  end
  env.commit();
endtask

// The densest intake the framer can send: one record per allocation of the
// map in force, every T-CONT allocated, back to back from the strobe on,
// over the commit phase and the fixed sweep. Each carries a backlog report.
function automatic void target_dense_intake(int count);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.inject_status(alloc_id, env.current_frame(), 1, TargetBacklogBufocc, 0, 0, 1 + alloc_id);
  end
endfunction

// Every T-CONT backlogged, a commit pending at each measured strobe and the
// densest intake: the map must end within 30,000 cycles
task automatic worst_case_run(string figure, int capped);
  int count = env.cfg.num_tcont;
  int highest = 0;
  int measured = 0;
  env.cfg.watchdog_cycles = 30 * longint'(env.cfg.frame_words);
  env.start();
  target_provision(count, 4, 8, 4, 8);

  // Capped T-CONTs drop out after one surplus visit, so the rounds sweep on without filling
  for (int alloc_id = 0; alloc_id < capped; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 4 << 8, 8 << 8, 14,
                  1 + alloc_id % 4);
  end
  if (capped > 0) env.commit();
  for (int alloc_id = 0; alloc_id < count; alloc_id++) env.traffic(alloc_id, TrafficBacklog, 0);
  env.run_frames(6);

  // From here the injected records stand in for those of the bursts
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    olv_tcont tcont = env.population.get(alloc_id);
    tcont.mute = 1;
  end

  for (int frame = 0; frame < 6; frame++) begin
    int last;
    int register_highest;

    // A commit waiting for the next strobe, with one real change
    env.wait_map_done();
    env.tcont_set(frame, frame % env.cfg.num_onu, SourceReport, 4 << 8, 8 << 8,
                  frame < capped ? 14 : WordMax, 1 + (frame + 1) % 4);
    env.commit();
    env.run_frames(1);
    target_dense_intake(count);

    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf(
                "map of frame %0d did not end normally (status %0d)",
                env.open_map.frame,
                env.open_map.status
                ));
      continue;
    end
    env.read_map_cycles(last, register_highest);
    env.check(last == env.open_map.done_cycle, $sformatf(
              "MAP_CYCLES shows %0d, map_done was seen in cycle %0d", last, env.open_map.done_cycle
              ));
    if (last > highest) highest = last;
    measured++;
  end

  $display("FIGURE %s: %0d cycles from the strobe to map_done, highest of %0d maps, rounds %0d",
           figure, highest, measured, env.model.rounds_run());
  env.check(measured > 0, "no map of the worst case was measured");
  env.check(highest <= TargetMapCycles, $sformatf(
            "worst-case map took %0d cycles, target %0d", highest, TargetMapCycles));
endtask

// Every T-CONT backlogged, a commit pending at each measured strobe and the
// densest intake: the map must end within 30,000 cycles
task automatic test_worst_case();
  worst_case_run("worst_case", 0);
endtask

// The same with all but 24 T-CONTs capped a few words above their guarantee, so that all four
// surplus rounds sweep every slot
task automatic test_worst_rounds();
  worst_case_run("worst_rounds", env.cfg.num_tcont - 24);
endtask

// Overload with quiet windows: the grants fill the words left by overheads
// and quiet windows
task automatic test_overload_fill();
  int  count = env.cfg.num_tcont;
  real lowest = 100.0;
  int  measured = 0;
  int  first_frame;
  env.cfg.watchdog_cycles = 40 * longint'(env.cfg.frame_words);
  env.start();
  env.param_set(ParamPollInterval, 1);
  target_provision(count, 2, 4, 4, 8);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) env.traffic(alloc_id, TrafficBacklog, 0);
  env.run_frames(6);

  // Quiet windows of several lengths over the measured frames
  first_frame = env.current_frame();
  env.quiet_port(2, 3000);
  env.quiet_port(5, 20000);
  env.quiet_port(9, 12);
  env.wait_quiet_port();
  env.run_frames(16);

  for (int frame = first_frame + 1; frame < first_frame + 16; frame++) begin
    olv_map_result map;
    int available;
    int granted = 0;
    real fill;
    if (!target_map_of(frame % 65536, map) || map.status != 1) begin
      env.error($sformatf("no normal map built in frame %0d", frame % 65536));
      continue;
    end
    available = env.cfg.frame_words - env.quiet_prefix((frame + 1) % 65536);
    foreach (map.records[index]) begin
      model_rec_t record = map.records[index];
      bit opens_burst = (index == 0) || (record.alloc_id % env.cfg.num_onu !=
                                         map.records[index-1].alloc_id % env.cfg.num_onu);
      if (opens_burst) begin
        available -= env.live_params.overhead[record.profile];
        if (record.ploam) available -= olv_pkg::PloamWords;
      end
      granted += record.grant;
    end
    fill = 100.0 * granted / available;
    if (fill < lowest) lowest = fill;
    measured++;
  end

  $display(
      "FIGURE overload_fill: %0.3f%% of the words left by overheads and quiet windows granted, lowest of %0d maps",
      lowest, measured);
  env.check(measured > 0, "no overloaded map was measured");
  env.check(lowest >= TargetFillPercent, $sformatf(
            "overload fill %0.3f%%, target %0.1f%%", lowest, TargetFillPercent));
endtask

// Frame that took the first backlog report of each odd Alloc-ID. Inputs
// change on the rising edge, so at the falling edge we see what the block
// takes next, in the new frame if a strobe comes with it.
int target_report_frame[int];
bit target_watching;

task automatic target_watch_reports(int backlog_words);
  while (target_watching) begin
    int alloc_id;
    @(negedge env.vif.clk);
    alloc_id = env.vif.st_alloc_id;
    if (env.vif.st_valid === 1'b1 && env.vif.st_dbru && !env.vif.st_crc_fail &&
        alloc_id % 2 == 1 && env.vif.st_bufocc >= backlog_words &&
        !target_report_frame.exists(
            alloc_id
        )) begin
      target_report_frame[alloc_id] = (env.vif.fs_strobe === 1'b1) ? env.vif.fs_frame :
          env.current_frame();
    end
  end
endtask

// Half the T-CONTs overload the port; the other half turn backlogged at
// once, and from the second frame after the one that took their first
// backlog report carry their fixed plus assured words in every map
task automatic test_guarantee_delay();
  int count = env.cfg.num_tcont;
  int fixed_words = 8;
  int assured_words = 16;
  int short_maps = 0;
  int checked_maps = 0;
  int longest = 0;
  env.cfg.watchdog_cycles = 40 * longint'(env.cfg.frame_words);
  env.start();
  target_provision(count, fixed_words, assured_words, 1, 8);
  for (int alloc_id = 0; alloc_id < count; alloc_id += 2) env.traffic(alloc_id, TrafficBacklog, 0);
  env.run_frames(6);

  // The frame that takes each late T-CONT's first backlog report
  target_watching = 1;
  target_report_frame.delete();
  fork
    target_watch_reports(fixed_words + assured_words);
  join_none

  env.wait_map_done();
  for (int alloc_id = 1; alloc_id < count; alloc_id += 2) env.traffic(alloc_id, TrafficBacklog, 0);
  env.run_frames(12);
  target_watching = 0;

  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    bit late = alloc_id % 2;
    int first_map;
    int first_full = -1;
    if (late && !target_report_frame.exists(alloc_id)) begin
      env.error($sformatf("no backlog report of Alloc-ID %0d was seen", alloc_id));
      continue;
    end
    first_map = late ? target_report_frame[alloc_id] + 1 : env.maps[$].frame - 8;
    for (int ahead = 0; ahead < 8; ahead++) begin
      olv_map_result map;
      int data[int];
      int map_frame = (first_map + ahead) % 65536;
      bit full;
      if (!target_map_of((map_frame + 65535) % 65536, map) || map.status != 1) begin
        env.error($sformatf("no normal map %0d", map_frame));
        break;
      end
      target_data_of(map, data);
      full = data.exists(alloc_id) && data[alloc_id] >= fixed_words + assured_words;
      if (full && first_full < 0) first_full = ahead + 1;
      if (late && ahead + 1 < TargetGuaranteeDelay) continue;
      checked_maps++;
      if (!full) begin
        short_maps++;
        if (short_maps <= 4)
          $display(
              "Alloc-ID %0d has %0d data words in map %0d",
              alloc_id,
              data.exists(
                  alloc_id
              ) ? data[alloc_id] : 0,
              map_frame
          );
      end
    end
    if (late && first_full < 0) longest = 99;
    else if (late && first_full > longest) longest = first_full;
  end

  $display(
      "FIGURE guarantee_delay: fixed plus assured words %0d frames after the frame of the report at the latest, %0d of %0d T-CONT maps short",
      longest, short_maps, checked_maps);
  env.check(checked_maps > 0, "no map of the guarantee test was checked");
  env.check(longest <= TargetGuaranteeDelay && short_maps == 0, $sformatf(
            "fixed plus assured words came %0d frames after the report, %0d T-CONT maps short",
            longest,
            short_maps
            ));
endtask

// 64 overloaded frames: each T-CONT's surplus within one quantum of its
// weighted share. Every T-CONT is backlogged and uncapped, so each one is in
// the weight sum W of every round 1. We add up the surplus words of all
// T-CONTs over the 64 maps, and the share of a T-CONT of weight w is that
// total times w / W. One quantum of the T-CONT is w times the round-1
// quantum, which the model gives for each pass and the block must show in
// QUANTUM.
task automatic test_fairness64();
  int count = env.cfg.num_tcont;
  int weights = 3;
  int frames = 64;
  longint surplus[int];
  longint total = 0;
  int quantum = -1;
  real worst = 0.0;
  real worst_words = 0.0;
  int worst_alloc_id = -1;
  int weight_sum = 0;
  int short_frames = 0;
  env.cfg.watchdog_cycles = (frames + 24) * longint'(env.cfg.frame_words);
  env.start();
  env.param_set(ParamPollInterval, 1);
  target_provision(count, 0, 0, weights, 4);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.traffic(alloc_id, TrafficBacklog, 0);
    surplus[alloc_id] = 0;
    weight_sum += 1 + alloc_id % weights;
  end
  env.run_frames(8);

  for (int frame = 0; frame < frames; frame++) begin
    int data[int];
    int unsigned shown;
    bit overloaded = 1;
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1 || !env.open_map.predictable)
      env.error($sformatf("map of frame %0d did not end normally", env.open_map.frame));

    // Round-1 quantum of this pass
    env.read(RegQuantum, shown);
    env.check(shown == env.model.quantum(), $sformatf(
              "QUANTUM %0d, the model's round-1 quantum %0d", shown, env.model.quantum()));
    if (quantum < 0) quantum = env.model.quantum();
    env.check(env.model.quantum() == quantum, $sformatf(
              "round-1 quantum %0d changed from %0d in overload", env.model.quantum(), quantum));

    // Surplus words; overloaded means every T-CONT is left with demand
    target_data_of(env.open_map, data);
    for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
      int words = data.exists(alloc_id) ? data[alloc_id] : 0;
      int extra = words - env.model.guaranteed_words(alloc_id);
      surplus[alloc_id] += extra;
      total += extra;
      if (words >= env.model.demand_for_invariant(alloc_id)) overloaded = 0;
    end
    if (!overloaded) short_frames++;
    env.run_frames(1);
  end

  foreach (surplus[alloc_id]) begin
    int weight = 1 + alloc_id % weights;
    real share = real'(total) * weight / weight_sum;
    real words = (surplus[alloc_id] > share) ? surplus[alloc_id] - share : share - surplus[alloc_id];
    real quanta = words / (weight * quantum);
    if (quanta > worst) begin
      worst = quanta;
      worst_words = words;
      worst_alloc_id = alloc_id;
    end
  end

  $display(
      "FIGURE fairness64: %0.2f quanta from the weighted share at worst (Alloc-ID %0d, weight %0d, %0.1f words, round-1 quantum %0d)",
      worst, worst_alloc_id, 1 + worst_alloc_id % weights, worst_words, quantum);
  env.check(quantum > 0, "no round-1 quantum in overload");
  env.check(total > 0, "no surplus words in 64 overloaded frames");
  env.check(short_frames == 0, $sformatf(
            "%0d of the %0d frames left a T-CONT with no demand, so they were not overloaded",
            short_frames,
            frames
            ));
  env.check(worst <= TargetFairnessQuanta, $sformatf(
            "Alloc-ID %0d is %0.2f quanta from its weighted share, target %0.1f",
            worst_alloc_id,
            worst,
            TargetFairnessQuanta
            ));
endtask

task automatic run_target_test(string name, output bit matched);
  matched = 1;
  case (name)
    "worst_case": test_worst_case();
    "worst_rounds": test_worst_rounds();
    "overload_fill": test_overload_fill();
    "guarantee_delay": test_guarantee_delay();
    "fairness64": test_fairness64();
    default: matched = 0;
  endcase
endtask
