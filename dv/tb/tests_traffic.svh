// Intake and hint traffic at the specification's limits, full size, included in module tb

localparam int TrafficRecordsPerSlot = 2;
localparam int TrafficHintsPerSlot = 3;
localparam int TrafficFramesPerPattern = 4;

typedef enum int {
  TrafficAtStrobe,
  TrafficMidPass,
  TrafficSpread,
  TrafficAlternate
} traffic_pattern_e;

localparam int TrafficPatterns = 4;

// Accepted records and hints by frame number, counted at the ports
int traffic_records_in[int];
int traffic_hints_in[int];
int traffic_hints_offered[int];
bit traffic_counting;

function automatic string traffic_pattern_name(int pattern);
  case (pattern)
    TrafficAtStrobe: return "at the strobe";
    TrafficMidPass: return "from cycle 8,000";
    TrafficSpread: return "one every 3 cycles";
    default: return "one every 2 cycles";
  endcase
endfunction

// A strobe's cycle belongs to the frame it starts
task automatic traffic_count();
  int frame = -1;
  while (traffic_counting) begin
    @(posedge env.vif.clk);
    if (env.vif.rst_n !== 1'b1) continue;
    if (env.vif.fs_strobe === 1'b1) begin
      frame = env.vif.fs_frame;
      traffic_records_in[frame] = 0;
      traffic_hints_in[frame] = 0;
    end
    if (frame < 0) continue;
    if (env.vif.st_valid === 1'b1) traffic_records_in[frame]++;
    if (env.vif.hint_valid === 1'b1 && env.vif.hint_ready === 1'b1) traffic_hints_in[frame]++;
  end
endtask

// Every ONU active on profile onu % 4 with overheads of 8 to 32 words, Alloc-IDs 0 to N-1
// spread over the ONUs, report-sourced, hint-enabled in the co build, then a commit
task automatic traffic_provision(int fixed_words, int assured_words, int max_words, int weights,
                                 int overhead_step);
  for (int profile = 0; profile < env.cfg.num_profile; profile++)
    env.profile_set(profile, overhead_step * (profile + 1));
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, fixed_words << 8,
                  assured_words << 8, max_words, 1 + alloc_id % weights, env.cfg.co);
    env.traffic(alloc_id, TrafficBacklog, 0);
  end
  env.commit();
endtask

// From here the injected records stand in for those of the bursts
function automatic void traffic_mute();
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    olv_tcont tcont = env.population.get(alloc_id);
    tcont.mute = 1;
  end
endfunction

// 2N backlog reports accepted in the frame `frame` from cycle `strobe`, the k-th in cycle
// strobe + cycles[k]. Each T-CONT gets a late report of the upstream frame before and one of
// this frame, which replaces it in the store.
function automatic void traffic_records(int frame, longint strobe, int cycles[$]);
  int count = env.cfg.num_tcont;
  for (int index = 0; index < TrafficRecordsPerSlot * count; index++) begin
    int alloc_id = index % count;
    int upstream = (index < count) ? (frame + 65535) % 65536 : frame;
    env.inject_status(alloc_id, upstream, 1, TargetBacklogBufocc, 0, 100 + alloc_id % 400,
                      int'(strobe + cycles[index] - env.now));
  end
endfunction

// 3N hints for the frame from cycle `strobe`, offered from cycle strobe + cycles[k] on and as
// fast as hint_ready takes them. Each T-CONT is announced for the three maps ahead. Hints not yet
// offered 16 cycles before the frame ends are withdrawn, so no frame takes more than 3N.
task automatic traffic_hints(int frame, longint strobe, int cycles[$]);
  int count = env.cfg.num_tcont;
  int index = 0;
  int total = TrafficHintsPerSlot * count;
  longint frame_end = strobe + env.cfg.frame_words;
  traffic_hints_offered[frame] = 0;
  @(negedge env.vif.clk);
  while (index < total && env.now < frame_end - 16) begin
    while (index < total && strobe + cycles[index] - 2 <= env.now) begin
      int alloc_id = index % count;
      int offset = 2 + index / count;
      env.hint(alloc_id, offset, 64 + (alloc_id * 7 + offset * 13) % 512);
      index++;
    end
    @(negedge env.vif.clk);
  end
  while (env.du.pending.size() > 0 && env.now < frame_end - 16) @(negedge env.vif.clk);
  traffic_hints_offered[frame] = index - env.du.pending.size();
  env.du.pending.delete();
endtask

// Cycles of the k-th record and hint of a frame for one pattern. In the two spread patterns
// records and hints take turns on the T-CONT table in a fixed order of five (R H R H H).
function automatic void traffic_cycles(int pattern, output int record_cycles[$],
                                       output int hint_cycles[$]);
  int records = TrafficRecordsPerSlot * env.cfg.num_tcont;
  int hints = TrafficHintsPerSlot * env.cfg.num_tcont;
  int gap = (pattern == TrafficSpread) ? 3 : 2;
  int slot = 0;
  record_cycles.delete();
  hint_cycles.delete();
  case (pattern)
    TrafficAtStrobe, TrafficMidPass: begin
      int first = (pattern == TrafficAtStrobe) ? 0 : 8000;
      for (int index = 0; index < records; index++) record_cycles.push_back(first + index);
      for (int index = 0; index < hints; index++) hint_cycles.push_back(first);
    end
    default: begin
      while (record_cycles.size() < records || hint_cycles.size() < hints) begin
        bit record_turn = (slot % 5 == 0 || slot % 5 == 2);
        if (record_turn && record_cycles.size() < records) record_cycles.push_back(slot * gap);
        else if (!record_turn && hint_cycles.size() < hints) hint_cycles.push_back(slot * gap);
        else if (record_cycles.size() < records) record_cycles.push_back(slot * gap);
        else hint_cycles.push_back(slot * gap);
        slot++;
      end
    end
  endcase
endfunction

// The population of worst_case, with 2N records and, in the co build, 3N hints in every frame,
// placed in each of the patterns in turn. Every map must end within 30,000 cycles.
task automatic test_traffic_worst();
  int count = env.cfg.num_tcont;
  int frames = TrafficPatterns * TrafficFramesPerPattern;
  int highest = 0;
  int pattern_highest[TrafficPatterns];
  int measured_frames[$];
  int lowest_records = -1;
  int lowest_hints = -1;
  int lowest_offered = -1;
  int weights[int];
  env.cfg.watchdog_cycles = (frames + 24) * longint'(env.cfg.frame_words);
  env.start();
  traffic_provision(4, 8, WordMax, 4, 8);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) weights[alloc_id] = 1 + alloc_id % 4;
  env.run_frames(6);

  // Records of the last bursts can reach the next frame's first cycle
  traffic_mute();
  env.run_frames(1);
  traffic_counting = 1;
  fork
    traffic_count();
  join_none
  foreach (pattern_highest[pattern]) pattern_highest[pattern] = 0;

  for (int frame = 0; frame < frames; frame++) begin
    int pattern = frame / TrafficFramesPerPattern;
    int alloc_id = frame % count;
    int record_cycles[$];
    int hint_cycles[$];
    int next_frame;
    longint strobe;
    int last;
    int register_highest;

    // A commit waiting for the next strobe, with one real change of weight
    env.wait_map_done();
    weights[alloc_id] = 1 + (weights[alloc_id] + 7) % 16;
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 4 << 8, 8 << 8, WordMax,
                  weights[alloc_id], env.cfg.co);
    env.commit();

    // Traffic of the next frame
    strobe = env.downstream.next_strobe;
    next_frame = (env.current_frame() + 1) % 65536;
    env.check(strobe > env.now + 2, "no room to place the next frame's traffic");
    traffic_cycles(pattern, record_cycles, hint_cycles);
    traffic_records(next_frame, strobe, record_cycles);
    if (env.cfg.co) begin
      fork
        traffic_hints(next_frame, strobe, hint_cycles);
      join_none
    end
    measured_frames.push_back(next_frame);
    env.run_frames(1);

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
    if (last > pattern_highest[pattern]) pattern_highest[pattern] = last;
    if (env.verbose) begin
      $display("traffic_worst: frame %0d, records %s, map_done in cycle %0d", env.open_map.frame,
               traffic_pattern_name(pattern), last);
    end
  end

  // Each measured frame's intake, once it is over
  env.run_frames(1);
  traffic_counting = 0;
  foreach (measured_frames[index]) begin
    int frame = measured_frames[index];
    int records = traffic_records_in.exists(frame) ? traffic_records_in[frame] : 0;
    int hints = traffic_hints_in.exists(frame) ? traffic_hints_in[frame] : 0;
    int offered = traffic_hints_offered.exists(frame) ? traffic_hints_offered[frame] : 0;
    env.check(records == TrafficRecordsPerSlot * count, $sformatf(
              "frame %0d accepted %0d status records, sent %0d",
              frame,
              records,
              TrafficRecordsPerSlot * count
              ));
    if (env.cfg.co) begin
      env.check(hints == TrafficHintsPerSlot * count, $sformatf(
                "frame %0d accepted %0d of %0d hints (%0d offered before the frame ended)",
                frame,
                hints,
                TrafficHintsPerSlot * count,
                offered
                ));
    end
    if (lowest_records < 0 || records < lowest_records) lowest_records = records;
    if (lowest_hints < 0 || hints < lowest_hints) lowest_hints = hints;
    if (lowest_offered < 0 || offered < lowest_offered) lowest_offered = offered;
  end

  $display(
      "FIGURE traffic_worst: %0d cycles from the strobe to map_done, highest of %0d maps, with %0d status records and %0d of %0d hints accepted in every frame (%0d offered)",
      highest, frames, lowest_records, lowest_hints, env.cfg.co ? TrafficHintsPerSlot * count : 0,
      lowest_offered);
  if (env.cfg.co) begin
    $display("FIGURE traffic_worst: hint_ready low for %0d cycles in a row at most",
             env.hint_ready_low_longest);
  end
  for (int pattern = 0; pattern < TrafficPatterns; pattern++) begin
    $display("FIGURE traffic_worst: traffic %s, %0d cycles to map_done at most",
             traffic_pattern_name(pattern), pattern_highest[pattern]);
  end
  env.check(highest <= TargetMapCycles, $sformatf(
            "map under the traffic limit took %0d cycles, target %0d", highest, TargetMapCycles));
  env.check_counters();
endtask

// The population of fallback_latest at the latest legal deadline. Records are held back until
// the deadline, so only the fallback map can be sent, while 2N records and as many of the 3N
// hints as the frame still has cycles for arrive after the deadline, the records first. The
// other hints arrive from the strobe on. The fallback map must end before the next strobe.
//
// The first measured frame is stretched by 8,000 cycles, and its fallback map is not held to the
// strobe. Its strobe comes late only so that we can see when the map ends if no strobe cuts it.
// The plusarg +deadline=N sets an earlier deadline.
task automatic test_traffic_fallback();
  int count = env.cfg.num_tcont;
  int frames = 4;
  int stretch = 8000;
  int deadline;
  int late_hints;
  int stretched_done = -1;
  int latest = -1;
  int missed = 0;
  int fewest_sent = -1;
  int expected_records = 0;
  int measured_frames[$];
  int lowest_hints = -1;
  string ended;
  int margin;
  env.cfg.strict_map_done = 0;
  env.cfg.watchdog_cycles = (frames + 24) * longint'(env.cfg.frame_words);
  env.start();
  setup_profiles();
  if (!$value$plusargs("deadline=%d", deadline))
    deadline = DeadlineLimit * env.cfg.frame_words / 38880;
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 6 << 8, 10 << 8, 4000, 1,
                  env.cfg.co);
    env.traffic(alloc_id, TrafficBacklog, 0);
  end
  env.param_set(ParamDeadline, deadline);
  env.commit();
  env.run_frames(3);
  traffic_mute();
  env.run_frames(1);
  traffic_counting = 1;
  fork
    traffic_count();
  join_none

  // Hints that still fit after the deadline and the records
  late_hints = env.cfg.frame_words - (deadline + 1) - TrafficRecordsPerSlot * count - 24;
  if (late_hints < 0) late_hints = 0;
  if (late_hints > TrafficHintsPerSlot * count) late_hints = TrafficHintsPerSlot * count;

  for (int frame = 0; frame < frames; frame++) begin
    int record_cycles[$];
    int hint_cycles[$];
    longint strobe = env.last_strobe_cycle;
    int this_frame = env.current_frame();
    int sent;
    olv_map_result map;

    env.cfg.ready_percent = 0;
    for (int index = 0; index < TrafficRecordsPerSlot * count; index++) begin
      record_cycles.push_back(deadline + 1 + index);
    end
    for (int index = 0; index < TrafficHintsPerSlot * count; index++) begin
      bit early = (index < TrafficHintsPerSlot * count - late_hints);
      hint_cycles.push_back(early ? 2 : deadline + 1);
    end
    traffic_records(this_frame, strobe, record_cycles);
    if (env.cfg.co) begin
      fork
        traffic_hints(this_frame, strobe, hint_cycles);
      join_none
    end
    if (frame == 0) env.downstream.next_strobe += stretch;
    else measured_frames.push_back(this_frame);
    expected_records = env.expected_fallback.size();

    while (env.now <= strobe + deadline) env.wait_cycles(1);
    env.cfg.ready_percent = 100;
    while (env.now < env.downstream.next_strobe - 1) env.wait_cycles(1);
    sent = (env.open_map.done_cycle >= 0) ? env.open_map.records.size() :
        env.downstream.collected.size();
    env.run_frames(1);

    map = env.maps[$];
    if (frame == 0) begin
      stretched_done = (map.status == 2) ? map.done_cycle : -1;
      env.check(map.status == 2, $sformatf(
                "stretched frame %0d: no fallback map, %0d of %0d records by cycle %0d",
                map.frame,
                sent,
                expected_records,
                env.cfg.frame_words + stretch - 1
                ));
      continue;
    end
    if (map.status == 2) begin
      if (map.done_cycle > latest) latest = map.done_cycle;
    end else begin
      missed++;
      if (fewest_sent < 0 || sent < fewest_sent) fewest_sent = sent;
      env.error($sformatf(
                "frame %0d: no fallback map before the strobe, %0d of %0d records sent, outcome %0d",
                map.frame,
                sent,
                expected_records,
                map.status
                ));
    end
  end

  // Each measured frame's intake, once it is over
  traffic_counting = 0;
  foreach (measured_frames[index]) begin
    int frame = measured_frames[index];
    int records = traffic_records_in.exists(frame) ? traffic_records_in[frame] : 0;
    int hints = traffic_hints_in.exists(frame) ? traffic_hints_in[frame] : 0;
    env.check(records == TrafficRecordsPerSlot * count, $sformatf(
              "frame %0d accepted %0d status records, sent %0d",
              frame,
              records,
              TrafficRecordsPerSlot * count
              ));
    env.check(
        hints <= TrafficHintsPerSlot * count, $sformatf(
        "frame %0d accepted %0d hints, more than %0d", frame, hints, TrafficHintsPerSlot * count));
    if (lowest_hints < 0 || hints < lowest_hints) lowest_hints = hints;
  end

  ended = (latest < 0) ? "" : $sformatf(", the latest in cycle %0d", latest);
  $display(
      "FIGURE traffic_fallback: %0d of %0d fallback maps ended before the strobe%s, deadline %0d, with %0d status records and %0d of %0d hints (%0d of them after the deadline) accepted in every frame",
      frames - 1 - missed, frames - 1, ended, deadline, TrafficRecordsPerSlot * count,
      lowest_hints, env.cfg.co ? TrafficHintsPerSlot * count : 0, env.cfg.co ? late_hints : 0);
  if (missed > 0) begin
    $display("FIGURE traffic_fallback: %0d of %0d fallback records sent by the strobe at fewest",
             fewest_sent, expected_records);
  end
  margin = env.cfg.frame_words - stretched_done;
  $display(
      "FIGURE traffic_fallback: with the strobe moved %0d cycles later, the fallback map ends in cycle %0d, %0d cycles %s the strobe of a %0d-cycle frame",
      stretch, stretched_done, (margin < 0) ? -margin : margin, (margin < 0) ? "after" : "before",
      env.cfg.frame_words);
  env.run_frames(2);
  env.check_counters();
endtask

task automatic run_traffic_test(string name, output bit matched);
  matched = 1;
  case (name)
    "traffic_worst": test_traffic_worst();
    "traffic_fallback": test_traffic_fallback();
    default: matched = 0;
  endcase
endtask
