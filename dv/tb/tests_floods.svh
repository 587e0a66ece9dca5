// Intake against the fallback map, included in module tb

// Fallback map under the intake limit

localparam int IntakeReadyLag = 10;
localparam int IntakeOverhead = 20;
localparam int IntakeRate = 4;
localparam int IntakeMaxWords = 100;
localparam int IntakeHintGuard = 16;

int intake_hints_offered;

// Report-sourced T-CONTs take the lower half of the slots
function automatic bit intake_report(int alloc_id);
  return alloc_id < env.cfg.num_tcont / 2;
endfunction

// 2N records one a cycle from cycle `first` of the frame `frame` that starts at `strobe`. Every
// T-CONT has one for the upstream frame before and then one for this frame, with a DBRu when it
// is report-sourced.
function automatic void intake_records(int frame, longint strobe, int first);
  int count = env.cfg.num_tcont;
  for (int index = 0; index < TrafficRecordsPerSlot * count; index++) begin
    int alloc_id = index % count;
    int upstream = (index < count) ? (frame + 65535) % 65536 : frame;
    env.inject_status(alloc_id, upstream, intake_report(alloc_id), 100 + alloc_id % 400, 0,
                      IntakeRate, int'(strobe + first + index - env.now));
  end
endfunction

// Up to 3N hints offered from cycle `first` on, one a cycle as hint_ready takes them, for the
// three maps ahead. Hints not yet offered shortly before the frame ends are withdrawn, so the
// frame takes no more than 3N.
task automatic intake_hints(longint strobe, int first);
  int count = env.cfg.num_tcont;
  int total = TrafficHintsPerSlot * count;
  intake_hints_offered = 0;
  meet_until(strobe + first - 2);
  for (int index = 0; index < total; index++) begin
    int alloc_id = index % count;
    int offset = 2 + index / count;
    env.hint(alloc_id, offset, 64 + (alloc_id * 7 + offset * 13) % 512);
  end
  meet_after(strobe + env.cfg.frame_words - IntakeHintGuard);
  intake_hints_offered = total - env.du.pending.size();
  env.du.pending.delete();
endtask

// Every ONU active, N T-CONTs of fixed and assured rate 4 and maximum 100 on ONU (slot mod the
// ONU count), half report-sourced. The fallback map of the frame after the committing pass must
// end before the next strobe, with rec_ready low up to cycle D+10 and 2N status records (and in
// the co build with +hints up to 3N hints) from cycle D on. The plusarg +deadline=N sets D.
task automatic test_fallback_intake();
  int count = env.cfg.num_tcont;
  int deadline;
  bit with_hints;
  longint strobe;
  int frame;
  int expected_records;
  int compared_before;
  int sent;
  int records;
  int hints;
  olv_map_result map;

  if (!$value$plusargs("deadline=%d", deadline)) begin
    deadline = DeadlineLimit * env.cfg.frame_words / 38880;
  end
  with_hints = env.cfg.co && $test$plusargs("hints");
  env.cfg.watchdog_cycles = 24 * longint'(env.cfg.frame_words);
  env.start();

  // Population and the deadline
  for (int profile = 0; profile < env.cfg.num_profile; profile++) begin
    env.profile_set(profile, IntakeOverhead);
  end
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, intake_report(alloc_id
                  ) ? SourceReport : SourceFixed, IntakeRate << 8, IntakeRate << 8, IntakeMaxWords,
                  1, env.cfg.co);
    meet_mute(alloc_id);
  end
  env.param_set(ParamDeadline, deadline);
  env.commit();

  // The committing pass and its normal map
  env.run_frames(1);
  env.wait_map_done();
  env.check(env.open_map.status == 1 && env.open_map.done_cycle >= 0, $sformatf(
            "the committing pass of frame %0d has no normal map (outcome %0d)",
            env.open_map.frame,
            env.open_map.status
            ));

  // Intake of the measured frame
  strobe = env.downstream.next_strobe;
  frame  = (env.current_frame() + 1) % 65536;
  env.check(strobe - env.now > 16, "no room to place the measured frame's traffic");
  env.cfg.ready_percent = 0;
  intake_records(frame, strobe, deadline);
  traffic_counting = 1;
  fork
    traffic_count();
  join_none
  if (with_hints) begin
    fork
      intake_hints(strobe, deadline);
    join_none
  end
  meet_until(strobe + 1);
  expected_records = env.expected_fallback.size();
  compared_before  = env.maps_compared;
  env.check(
      expected_records == count, $sformatf(
      "the model's fallback map has %0d records, the population gives %0d", expected_records, count
      ));

  // rec_ready rises in cycle D+10
  meet_until(strobe + deadline + IntakeReadyLag - 2);
  env.cfg.ready_percent = 100;
  meet_until(strobe + env.cfg.frame_words - 1);
  sent = (env.open_map.done_cycle >= 0) ? env.open_map.records.size() :
      env.downstream.collected.size();
  env.run_frames(1);

  map = env.maps[$];
  env.check(map.frame == frame, $sformatf(
            "measured frame %0d, map of frame %0d closed", frame, map.frame));
  env.check(map.abort_cycles.size() == 1 && map.abort_cycles[0] == deadline + 1, $sformatf(
            "frame %0d: no deadline abort in cycle %0d", frame, deadline + 1));
  env.check(map.predictable, $sformatf("frame %0d: the model cannot predict the map", frame));
  if (map.status == 2) begin
    env.check(env.maps_compared == compared_before + 1, $sformatf(
              "frame %0d: the fallback map was not compared with the model", frame));
  end else begin
    env.error($sformatf(
              "frame %0d: no fallback map_done before the strobe, %0d of %0d records sent, outcome %0d",
              frame,
              sent,
              expected_records,
              map.status
              ));
  end

  // The frame's intake, once it is over
  traffic_counting = 0;
  records = traffic_records_in.exists(frame) ? traffic_records_in[frame] : 0;
  hints = traffic_hints_in.exists(frame) ? traffic_hints_in[frame] : 0;
  env.check(records == TrafficRecordsPerSlot * count, $sformatf(
            "frame %0d accepted %0d status records, sent %0d",
            frame,
            records,
            TrafficRecordsPerSlot * count
            ));
  env.check(hints <= TrafficHintsPerSlot * count, $sformatf(
            "frame %0d accepted %0d hints, more than %0d", frame, hints, TrafficHintsPerSlot * count
            ));

  if (map.status == 2) begin
    $display(
        "FIGURE fallback_intake: deadline %0d, %0d status records and %0d hints from cycle %0d, fallback map of %0d records ends in cycle %0d, %0d cycles before the strobe",
        deadline, records, hints, deadline, map.records.size(), map.done_cycle,
        env.cfg.frame_words - map.done_cycle);
  end else begin
    $display(
        "FIGURE fallback_intake: deadline %0d, %0d status records and %0d hints from cycle %0d, no fallback map_done before the strobe, %0d of %0d records sent",
        deadline, records, hints, deadline, sent, expected_records);
  end
  if (with_hints) begin
    $display("FIGURE fallback_intake: %0d hints offered after the deadline, %0d taken in the frame",
             intake_hints_offered, hints);
  end
  env.run_frames(2);
  env.check_counters();
endtask

task automatic run_flood_test(string name, output bit matched);
  matched = 1;
  case (name)
    "fallback_intake": test_fallback_intake();
    default: matched = 0;
  endcase
endtask
