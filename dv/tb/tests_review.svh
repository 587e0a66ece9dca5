// Directed tests of the design-review cases, included in module tb

// Burst overhead of each profile in these tests
function automatic int review_overhead(int profile);
  return 8 + 12 * profile;
endfunction

task automatic review_profiles();
  for (int profile = 0; profile < env.cfg.num_profile; profile++) begin
    env.profile_set(profile, review_overhead(profile));
  end
endtask

// Map built in a frame, or null when it has not ended yet
function automatic olv_map_result review_map(int frame);
  int wanted;
  wanted = frame % 65536;
  for (int index = env.maps.size() - 1; index >= 0; index--) begin
    if (env.maps[index].frame == wanted) return env.maps[index];
  end
  if (env.open_map != null && env.open_map.frame == wanted && env.open_map.done_cycle >= 0) begin
    return env.open_map;
  end
  return null;
endfunction

// Data words of an Alloc-ID in one map, -1 when it has no record there
function automatic int review_data(olv_map_result map, int alloc_id);
  foreach (map.records[index]) begin
    if (map.records[index].alloc_id == alloc_id) begin
      return map.records[index].grant - (map.records[index].dbru ? olv_pkg::DbruWords : 0);
    end
  end
  return -1;
endfunction

// A map that ended normally, or an error
function automatic bit review_normal(olv_map_result map, string label);
  if (map == null) begin
    env.error($sformatf("%s: the map has not ended", label));
    return 0;
  end
  env.check(map.status == 1, $sformatf(
            "%s: map %0d ended with status %0d", label, (map.frame + 1) % 65536, map.status));
  return map.status == 1;
endfunction

// Bursts follow each other in ONU order from the quiet prefix, each after its own overhead and,
// when its first record carries PLOAMu, 12 more words. Records of a burst are back to back and
// no Alloc-ID has two records.
function automatic void review_check_layout(olv_map_result map, int onu_of[int],
                                            int profile_of[int]);
  int cursor;
  int previous = -1;
  bit listed[int];
  cursor = env.quiet_prefix((map.frame + 1) % 65536);
  foreach (map.records[index]) begin
    model_rec_t record;
    int onu;
    int start;
    record = map.records[index];
    if (!onu_of.exists(record.alloc_id)) begin
      env.error($sformatf(
                "map %0d has a record for Alloc-ID %0d, which the test never provisioned",
                (map.frame + 1) % 65536,
                record.alloc_id
                ));
      return;
    end
    env.check(!listed.exists(record.alloc_id), $sformatf(
              "map %0d carries Alloc-ID %0d twice", (map.frame + 1) % 65536, record.alloc_id));
    listed[record.alloc_id] = 1;
    onu = onu_of[record.alloc_id];
    start = cursor;
    if (onu != previous) begin
      env.check(onu > previous, $sformatf(
                "map %0d: burst of ONU %0d follows ONU %0d", (map.frame + 1) % 65536, onu, previous
                ));
      start += env.live_params.overhead[profile_of[onu]] + (record.ploam ? olv_pkg::PloamWords : 0);
    end else begin
      env.check(!record.ploam, $sformatf(
                "map %0d: PLOAMu on Alloc-ID %0d inside the burst of ONU %0d",
                (map.frame + 1) % 65536,
                record.alloc_id,
                onu
                ));
    end
    env.check(record.start == start, $sformatf(
              "map %0d: Alloc-ID %0d of ONU %0d starts at %0d, expected %0d",
              (map.frame + 1) % 65536,
              record.alloc_id,
              onu,
              record.start,
              start
              ));
    cursor   = record.start + record.grant;
    previous = onu;
  end
endfunction

// PLOAMu flag of an ONU's burst in one map: 1 set, 0 clear, -1 no burst
function automatic int review_ploam(olv_map_result map, int onu_of[int], int onu);
  foreach (map.records[index]) begin
    int alloc_id;
    alloc_id = map.records[index].alloc_id;
    if (onu_of.exists(alloc_id) && onu_of[alloc_id] == onu) return map.records[index].ploam;
  end
  return -1;
endfunction

// One T-CONT of a pass computed by hand. Every one has more demand than credit and was
// allocated in the previous map, so only the polls named here are due.
typedef struct {
  int alloc_id;
  int onu;
  int overhead;
  bit report;
  bit polled;
  int fixed_words;
  int assured_words;
} review_tcont_t;

// Fixed and assured sweeps over T-CONTs given in slot order. Returns the number of shortfalls,
// each T-CONT's data words (-1 with no allocation), the room left and the ONUs with a burst.
function automatic int review_guarantees(review_tcont_t tconts[$], int room, output int data[int],
                                         output int room_left, output bit opened[int]);
  int shortfalls = 0;
  data.delete();
  opened.delete();
  foreach (tconts[index]) data[tconts[index].alloc_id] = -1;

  // Fixed sweep
  foreach (tconts[index]) begin
    review_tcont_t tcont;
    int extras;
    tcont = tconts[index];
    extras = (tcont.report ? olv_pkg::DbruWords : 0) +
        (opened.exists(tcont.onu) ? 0 : tcont.overhead);
    if (tcont.fixed_words > 0) begin
      if (tcont.fixed_words + extras <= room) begin
        room -= tcont.fixed_words + extras;
        opened[tcont.onu] = 1;
        data[tcont.alloc_id] = tcont.fixed_words;
      end else begin
        shortfalls++;
      end
    end else if (tcont.polled && extras <= room) begin
      room -= extras;
      opened[tcont.onu] = 1;
      data[tcont.alloc_id] = 0;
    end
  end

  // Assured sweep
  foreach (tconts[index]) begin
    review_tcont_t tcont;
    int extras;
    int grant;
    tcont = tconts[index];
    if (tcont.assured_words == 0) continue;
    extras = 0;
    if (data[tcont.alloc_id] < 0) begin
      extras = (tcont.report ? olv_pkg::DbruWords : 0) +
          (opened.exists(tcont.onu) ? 0 : tcont.overhead);
    end
    grant = 0;
    if (room >= extras)
      grant = (room - extras < tcont.assured_words) ? room - extras : tcont.assured_words;
    if (grant > 0) begin
      room -= grant + extras;
      opened[tcont.onu] = 1;
      data[tcont.alloc_id] = (data[tcont.alloc_id] < 0 ? 0 : data[tcont.alloc_id]) + grant;
    end
    if (grant < tcont.assured_words) shortfalls++;
  end
  room_left = room;
  return shortfalls;
endfunction

task automatic review_counter(int index, output int value);
  int unsigned word;
  env.read(RegCounter0 + 4 * index, word);
  value = word[15:0];
endtask

// Idle report-sourced T-CONTs with poll interval 4: every one is polled every fourth map from
// its staggered start. ONU 0 opens a burst only every fourth map.
task automatic test_poll_stagger();
  int interval = 4;
  int maps = 20;
  int alloc_ids[$];
  int onu_of[int];
  int profile_of[int];
  int first;
  int polls_seen = 0;
  int onus[10] = '{0, 0, 1, 2, 2, 2, 3, 3, 3, 3};

  // ONU 0 holds two slots of one poll phase; the others mix phases and Alloc-IDs above N
  alloc_ids = '{
      3,
      12,
      8 + env.cfg.num_tcont,
      17,
      26,
      40 + 2 * env.cfg.num_tcont,
      13,
      22,
      31,
      48 + 3 * env.cfg.num_tcont
  };
  foreach (alloc_ids[index]) onu_of[alloc_ids[index]] = onus[index];
  env.start();
  review_profiles();
  env.param_set(ParamPollInterval, interval);
  for (int onu = 0; onu < 4; onu++) begin
    profile_of[onu] = 3 - onu;
    env.onu_set(onu, profile_of[onu], 1);
  end
  foreach (alloc_ids[index]) begin
    env.tcont_set(alloc_ids[index], onu_of[alloc_ids[index]], SourceReport, 0, 0, 400, 1);
  end
  env.wait_map_done();
  env.commit();
  first = first_map_after_commit();
  env.run_frames(maps + 1);
  env.wait_map_done();

  for (int index = first; index < first + maps; index++) begin
    olv_map_result map;
    int pass;
    pass = index - first;
    map  = env.maps[index];
    if (!review_normal(map, "poll_stagger")) continue;
    review_check_layout(map, onu_of, profile_of);
    foreach (alloc_ids[position]) begin
      int alloc_id;
      int start_pass;
      bit expected;
      int data;
      alloc_id   = alloc_ids[position];

      // Poll age starts at the slot's three low bits and grows by one before the check
      start_pass = interval - 1 - (alloc_id % env.cfg.num_tcont) % 8;
      if (start_pass < 0) start_pass = 0;
      expected = pass >= start_pass && (pass - start_pass) % interval == 0;
      data = review_data(map, alloc_id);
      env.check((data >= 0) == expected, $sformatf(
                "pass %0d after the commit: Alloc-ID %0d %s, first poll expected in pass %0d",
                pass,
                alloc_id,
                data >= 0 ? "polled" : "not polled",
                start_pass
                ));
      env.check(data <= 0, $sformatf(
                "idle Alloc-ID %0d has %0d data words in pass %0d", alloc_id, data, pass));
      if (data == 0) polls_seen++;
    end
  end
  env.check(polls_seen >= maps * alloc_ids.size() / interval - alloc_ids.size(), $sformatf(
            "only %0d polls in %0d maps", polls_seen, maps));
  env.check_counters();
endtask

// A PLOAM_REQ written during a pass is charged in the next pass only; a deadline abort keeps a
// request pending unless the fallback map carried it
task automatic test_ploam_midframe();
  int deadline;
  int offsets[5] = '{2, 7, 20, 60, 150};
  int onu_of[int];
  int profile_of[int];
  olv_map_result map;
  deadline = env.cfg.frame_words / 2;
  onu_of = '{0: 0, 1: 1, 2: 2, 3: 0};
  profile_of = '{0: 1, 1: 2, 2: 3};
  env.start();
  review_profiles();
  env.param_set(ParamPollInterval, 2);
  env.param_set(ParamDeadline, deadline);
  foreach (profile_of[onu]) env.onu_set(onu, profile_of[onu], 1);

  // ONU 0 opens at slot 0 of the fixed sweep, ONU 1 in the assured sweep
  env.tcont_set(0, 0, SourceFixed, 10 << 8, 0, 100, 0);
  env.tcont_set(1, 1, SourceReport, 0, 30 << 8, 1000, 0);
  env.tcont_set(2, 2, SourceReport, 0, 30 << 8, 1000, 0);
  env.tcont_set(3, 0, SourceReport, 0, 15 << 8, 1000, 0);
  env.traffic(0, TrafficBacklog, 0);
  env.traffic(1, TrafficBacklog, 0);
  env.traffic(2, TrafficConstant, 20);
  env.traffic(3, TrafficConstant, 10);
  env.commit();
  env.run_frames(5);

  // Written during the sweeps, and once during the pack
  for (int attempt = 0; attempt <= $size(offsets); attempt++) begin
    int frame;
    env.run_frames(1);
    frame = env.current_frame();
    if (attempt < $size(offsets)) begin
      wait_offset(offsets[attempt]);
    end else begin
      env.cfg.ready_percent = 20;
      while (env.open_map.first_record_cycle < 0) @(negedge env.vif.clk);
    end
    env.ploam(0);
    env.cfg.ready_percent = 100;
    $display("PLOAM_REQ for ONU 0 written in cycle %0d of frame %0d",
             env.now - env.last_strobe_cycle, frame);

    env.wait_map_done();
    map = review_map(frame);
    if (review_normal(map, "ploam_midframe")) begin
      review_check_layout(map, onu_of, profile_of);
      env.check(review_ploam(map, onu_of, 0) == 0, $sformatf(
                "map %0d carries PLOAMu for ONU 0 requested during its own pass", frame + 1));
    end
    env.run_frames(1);
    env.wait_map_done();
    map = review_map(frame + 1);
    if (review_normal(map, "ploam_midframe")) begin
      review_check_layout(map, onu_of, profile_of);
      env.check(review_ploam(map, onu_of, 0) == 1, $sformatf(
                "map %0d lacks the PLOAMu for ONU 0 requested in frame %0d", frame + 2, frame));
    end
    env.run_frames(1);
    env.wait_map_done();
    map = review_map(frame + 2);
    if (review_normal(map, "ploam_midframe")) begin
      env.check(review_ploam(map, onu_of, 0) == 0, $sformatf(
                "map %0d carries PLOAMu for ONU 0 again after a normal map sent it", frame + 3));
    end
  end

  // A pass with requests for ONUs 0 and 1 is aborted at the deadline
  begin
    int frame;
    env.wait_map_done();
    env.ploam(0);
    env.ploam(1);
    env.cfg.ready_percent = 0;
    env.run_frames(1);
    frame = env.current_frame();
    wait_offset(deadline + 2);
    env.cfg.ready_percent = 100;
    env.resync_deficits();
    map = review_map(frame);
    if (map == null || map.status != 2) begin
      env.error($sformatf("map %0d did not end in a fallback map", frame + 1));
    end else begin
      review_check_layout(map, onu_of, profile_of);
      env.check(review_ploam(map, onu_of, 0) == 1, "fallback map lacks the PLOAMu of ONU 0");
      env.check(review_ploam(map, onu_of, 1) == -1, "fallback map has a burst for ONU 1");
    end
    env.run_frames(1);
    env.wait_map_done();
    map = review_map(frame + 1);
    if (review_normal(map, "ploam_midframe")) begin
      review_check_layout(map, onu_of, profile_of);
      env.check(review_ploam(map, onu_of, 0) == 0, $sformatf(
                "map %0d carries PLOAMu for ONU 0 after the fallback map sent it", frame + 2));
      env.check(review_ploam(map, onu_of, 1) == 1, $sformatf(
                "map %0d lost the PLOAMu request of ONU 1 after a deadline abort", frame + 2));
    end
    env.run_frames(1);
    env.wait_map_done();
    map = review_map(frame + 2);
    if (review_normal(map, "ploam_midframe")) begin
      env.check(review_ploam(map, onu_of, 1) == 0, $sformatf(
                "map %0d carries PLOAMu for ONU 1 again", frame + 3));
    end
  end
  env.check_counters();
endtask

// Records of the traffic T-CONTs that arrive after the strobe following their upstream frame
int review_late_arrivals;
bit review_watching;

task automatic review_watch_late(int alloc_ids[$]);
  while (review_watching) begin
    int frame;
    @(negedge env.vif.clk);
    if (env.vif.st_valid !== 1'b1 || !env.running) continue;
    frame = (env.vif.fs_strobe === 1'b1) ? env.vif.fs_frame : env.current_frame();
    foreach (alloc_ids[index]) begin
      if (env.vif.st_alloc_id == alloc_ids[index] && env.vif.st_frame != frame) begin
        review_late_arrivals++;
      end
    end
  end
endtask

// Reports that arrive one frame late are reconciled against both later maps, so no word is
// granted that the queue does not hold; reports two frames late count in DROP_LATE
task automatic test_late_report();
  int alloc_ids[$];
  int idle_alloc_id = 30;
  int injected = 0;
  int drop_late;
  int drop_late_before;
  olv_tcont idle;
  env.cfg.lateness_max = 2 * env.cfg.frame_words;
  env.start();
  review_profiles();
  env.param_set(ParamPollInterval, 4);
  for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);

  // Service held to the assured rate, so the maps after a report carry words it must subtract
  for (int index = 0; index < 8; index++) begin
    alloc_ids.push_back(10 + index + env.cfg.num_tcont * (index % 2));
    env.tcont_set(alloc_ids[index], index % 4, SourceReport, 0, (24 + 4 * index) << 8, 3000, 0);
    env.traffic(alloc_ids[index], TrafficRandom, 14 + 3 * index);
  end
  env.tcont_set(idle_alloc_id, 1, SourceReport, 0, 50 << 8, 3000, 1);
  idle = env.population.get(idle_alloc_id);
  idle.mute = 1;
  env.commit();
  env.run_frames(3);
  env.wait_quiet_point();
  review_counter(CntDropLate, drop_late_before);
  env.release_inputs();

  review_late_arrivals = 0;
  review_watching = 1;
  fork
    review_watch_late(alloc_ids);
  join_none

  // Each frame one record for the idle T-CONT from two frames back
  for (int frame = 0; frame < 16; frame++) begin
    env.wait_map_done();
    env.inject_status(idle_alloc_id, (env.current_frame() + 65534) % 65536, 1, 3000, 0, 0, 5);
    injected++;
    env.run_frames(1);
  end

  // Traffic stops and the queues drain
  foreach (alloc_ids[index]) env.traffic(alloc_ids[index], TrafficIdle, 0);
  env.run_frames(14);
  review_watching = 0;
  env.wait_quiet_point();
  review_counter(CntDropLate, drop_late);
  env.release_inputs();

  $display("%0d records of the traffic T-CONTs arrived a frame late", review_late_arrivals);
  env.check(review_late_arrivals >= 8, $sformatf(
            "only %0d records arrived after the next strobe", review_late_arrivals));
  env.check(drop_late - drop_late_before == injected, $sformatf(
            "DROP_LATE counted %0d records, %0d arrived two frames late",
            drop_late - drop_late_before,
            injected
            ));
  env.check(data_words(idle_alloc_id, 0, env.maps.size() - 1) == 0,
            "a record two frames late gave the idle T-CONT data words");
  foreach (alloc_ids[index]) begin
    olv_tcont tcont;
    longint   granted;
    tcont   = env.population.get(alloc_ids[index]);
    granted = data_words(alloc_ids[index], 0, env.maps.size() - 1);
    env.check(granted == tcont.served, $sformatf(
              "Alloc-ID %0d was granted %0d data words, its queue filled %0d of them",
              alloc_ids[index],
              granted,
              tcont.served
              ));
    env.check(tcont.queue == 0 && tcont.served == tcont.arrived, $sformatf(
              "Alloc-ID %0d still holds %0d words after its traffic stopped",
              alloc_ids[index],
              tcont.queue
              ));
  end
  env.check_counters();
  env.check_tcont(alloc_ids[1]);
endtask

// Every T-CONT polled in the same map: one DBRu-only record per cycle, each report reaching the
// demand of the map two frames later
task automatic test_poll_burst();
  int count;
  int most_words;
  int onu_of[int];
  int profile_of[int];
  count = env.cfg.num_tcont;
  most_words = env.cfg.frame_words / count - 2;
  if (most_words > 60) most_words = 60;
  env.start();
  env.param_set(ParamPollInterval, 1);
  for (int onu = 0; onu < env.cfg.num_onu; onu++) begin
    profile_of[onu] = 0;
    env.onu_set(onu, 0, 1);
  end
  for (int slot = 0; slot < count; slot++) begin
    int alloc_id;
    alloc_id = slot + env.cfg.num_tcont * (slot % 3);
    onu_of[alloc_id] = slot % env.cfg.num_onu;
    env.tcont_set(alloc_id, onu_of[alloc_id], SourceReport, 0, 64 << 8, 1000, 0);
  end
  env.commit();
  env.run_frames(4);

  for (int round = 0; round < 3; round++) begin
    int frame;
    int words[int];
    olv_map_result map;

    // The queues fill just before a map of polls is sent
    env.wait_map_done();
    frame = env.current_frame();
    foreach (onu_of[alloc_id]) begin
      olv_tcont tcont;
      tcont = env.population.get(alloc_id);
      words[alloc_id] = 1 + (alloc_id * 7 + round * 13) % most_words;
      tcont.queue += words[alloc_id];
      tcont.arrived += words[alloc_id];
    end
    env.run_frames(3);
    env.wait_map_done();

    // Map sent with the reports, the map built while they arrive, the map that serves them
    for (int ahead = 0; ahead < 3; ahead++) begin
      map = review_map(frame + ahead);
      if (!review_normal(map, "poll_burst")) continue;
      review_check_layout(map, onu_of, profile_of);
      foreach (words[alloc_id]) begin
        int data;
        int expected;
        data = review_data(map, alloc_id);
        expected = (ahead == 2) ? words[alloc_id] : 0;
        env.check(data == expected, $sformatf(
                  "round %0d, map %0d: Alloc-ID %0d has %0d data words, expected %0d",
                  round,
                  frame + ahead + 1,
                  alloc_id,
                  data,
                  expected
                  ));
      end
    end
  end
  env.check_counters();
endtask

// A quiet window leaves too little room for the guarantees: the shortfalls count and no
// T-CONT receives surplus in that map
task automatic test_shortfall_quiet();
  review_tcont_t tconts[$];
  int onu_of[int];
  int profile_of[int];
  int full_cost;
  int rooms[$];
  int unused[int];
  int room_left;
  bit opened[int];
  profile_of = '{0: 0, 1: 1, 3: 3};
  env.start();
  review_profiles();
  env.param_set(ParamPollInterval, 4);
  foreach (profile_of[onu]) env.onu_set(onu, profile_of[onu], 1);

  // Slot order: one fixed-sourced T-CONT, then assured ones whose maximum allows some surplus,
  // the last one alone on ONU 3
  for (int index = 0; index <= 4; index++) begin
    review_tcont_t tcont;
    tcont.alloc_id = index;
    tcont.onu = (index == 4) ? 3 : index % 2;
    tcont.overhead = review_overhead(profile_of[tcont.onu]);
    tcont.report = (index > 0);
    tcont.polled = 0;
    tcont.fixed_words = (index > 0) ? 0 : 40;
    tcont.assured_words = (index > 0) ? 300 : 0;
    tconts.push_back(tcont);
  end
  foreach (tconts[index]) begin
    review_tcont_t tcont;
    tcont = tconts[index];
    onu_of[tcont.alloc_id] = tcont.onu;
    if (tcont.report) begin
      env.tcont_set(tcont.alloc_id, tcont.onu, SourceReport, 0, tcont.assured_words << 8, 400,
                    index);
    end else begin
      env.tcont_set(tcont.alloc_id, tcont.onu, SourceFixed, tcont.fixed_words << 8, 0, 100, 0);
    end
    env.traffic(tcont.alloc_id, TrafficBacklog, 0);
  end
  env.commit();
  env.run_frames(6);

  // Exactly the guarantees, one word short, a cut and a refusal, a refusal that leaves 20 words
  // unused, and a refused fixed grant
  void'(review_guarantees(tconts, env.cfg.frame_words, unused, room_left, opened));
  full_cost = env.cfg.frame_words - room_left;
  rooms = '{
      full_cost,
      full_cost - 1,
      full_cost * 7 / 10,
      full_cost - tconts[4].assured_words - olv_pkg::DbruWords - tconts[4].overhead + 20,
      40 + review_overhead(0) - 1
  };
  foreach (rooms[attempt]) begin
    int expected_data[int];
    int expected_shortfalls;
    int shortfalls_before;
    int shortfalls_after;
    int frame;
    int windows;
    olv_map_result map;
    expected_shortfalls =
        review_guarantees(tconts, rooms[attempt], expected_data, room_left, opened);

    env.wait_map_done();
    review_counter(CntShortfall, shortfalls_before);
    windows = env.windows.size();
    env.quiet_port(2, env.cfg.frame_words - rooms[attempt]);
    env.wait_quiet_port();
    frame = env.current_frame();
    if (env.windows.size() != windows + 1 || env.windows[$].frame != frame) begin
      env.error($sformatf("quiet window for room %0d not accepted in this frame", rooms[attempt]));
      continue;
    end
    env.run_frames(1);
    env.wait_map_done();
    review_counter(CntShortfall, shortfalls_after);
    map = review_map(frame + 1);
    if (review_normal(map, "shortfall_quiet")) begin
      review_check_layout(map, onu_of, profile_of);
      foreach (tconts[index]) begin
        int alloc_id;
        alloc_id = tconts[index].alloc_id;
        env.check(review_data(map, alloc_id) == expected_data[alloc_id], $sformatf(
                  "room %0d: Alloc-ID %0d has %0d data words, expected %0d",
                  rooms[attempt],
                  alloc_id,
                  review_data(
                      map, alloc_id
                  ),
                  expected_data[alloc_id]
                  ));
      end
    end
    env.check(shortfalls_after - shortfalls_before == expected_shortfalls, $sformatf(
              "room %0d: SHORTFALL counted %0d, expected %0d",
              rooms[attempt],
              shortfalls_after - shortfalls_before,
              expected_shortfalls
              ));
    env.run_frames(2);
  end

  // Outside the windows every T-CONT reaches its maximum
  env.wait_map_done();
  foreach (tconts[index]) begin
    if (tconts[index].report) begin
      env.check(review_data(env.open_map, tconts[index].alloc_id) == 400, $sformatf(
                "Alloc-ID %0d got no surplus with the whole frame free", tconts[index].alloc_id));
    end
  end
  env.check_counters();
endtask

// Fixed and assured credits of idle T-CONTs keep only their fraction, so a backlog reported at
// once gets exactly the current credits two frames later
task automatic test_banked_credit();
  int count = 32;
  int alloc_ids[$];
  int fixed_rates[int];
  int assured_rates[int];
  int first;
  int frame;
  env.start();
  review_profiles();
  for (int onu = 0; onu < 8; onu++) env.onu_set(onu, onu % 4, 1);
  for (int index = 0; index < count; index++) begin
    int alloc_id;
    alloc_id = 2 * index + 1;
    alloc_ids.push_back(alloc_id);
    fixed_rates[alloc_id]   = 'h0280 + 'h35 * index;
    assured_rates[alloc_id] = 'h0A40 + 'h57 * index;
    env.tcont_set(alloc_id, index % 8, SourceReport, fixed_rates[alloc_id], assured_rates[alloc_id],
                  3000, 0);
  end
  env.wait_map_done();
  env.commit();
  first = first_map_after_commit();
  env.run_frames(7);

  // Every queue fills before the same map is sent
  env.wait_map_done();
  frame = env.current_frame();
  foreach (alloc_ids[index]) env.traffic(alloc_ids[index], TrafficBacklog, 0);
  env.run_frames(5);
  env.wait_map_done();

  for (int index = first; index < env.maps.size(); index++) begin
    olv_map_result map;
    int pass;
    bit backlogged;
    map  = env.maps[index];
    pass = index - first;
    if (!review_normal(map, "banked_credit")) continue;

    // The reports arrive in frame+1 and count from the pass after it
    backlogged = ((map.frame - frame + 65536) % 65536) < 32768 &&
        ((map.frame - frame + 65536) % 65536) >= 2;
    foreach (alloc_ids[position]) begin
      int alloc_id;
      longint expected;
      alloc_id = alloc_ids[position];
      expected = credit_words(fixed_rates[alloc_id], pass, pass + 1);
      if (backlogged) expected += credit_words(assured_rates[alloc_id], pass, pass + 1);
      env.check(review_data(map, alloc_id) == expected, $sformatf(
                "pass %0d after the commit: Alloc-ID %0d has %0d data words, expected %0d",
                pass,
                alloc_id,
                review_data(
                    map, alloc_id
                ),
                expected
                ));
    end
  end
  env.check_counters();
  env.check_tcont(alloc_ids[5]);
endtask

// Capped T-CONTs leave the surplus rounds early; the two uncapped ones of weight 1 and 4 share
// the rest in that ratio within one quantum each, a quantum being the weight times the largest
// round quantum of the measured maps
task automatic test_round_caps();
  int maps = 24;
  int light = 9;
  int heavy = 20;
  int alloc_ids[5] = '{2, 5, 9, 12, 20};
  int onus[5] = '{0, 1, 2, 3, 0};
  int weights[5] = '{2, 1, 1, 3, 4};
  int maxima[5] = '{100, 500, WordMax, 1200, WordMax};
  int quantum = 0;
  int largest[int];
  int first;
  longint light_words = 0;
  longint heavy_words = 0;
  real light_share;
  env.start();
  review_profiles();
  env.param_set(ParamPollInterval, 1);
  for (int onu = 0; onu < 4; onu++) env.onu_set(onu, onu, 1);
  foreach (alloc_ids[index]) begin
    env.tcont_set(alloc_ids[index], onus[index], SourceReport, 0, 0, maxima[index], weights[index]);
    env.traffic(alloc_ids[index], TrafficBacklog, 0);
  end
  env.wait_map_done();
  env.commit();
  first = first_map_after_commit();

  // Largest round quantum of each pass, from the model
  repeat (maps + 4) begin
    env.run_frames(1);
    env.wait_map_done();
    largest[env.open_map.frame] = env.model.largest_quantum();
  end

  for (int index = first + 3; index < first + 3 + maps; index++) begin
    olv_map_result map;
    map = env.maps[index];
    if (!review_normal(map, "round_caps")) continue;
    if (!largest.exists(map.frame))
      env.error($sformatf("no quantum of the map of frame %0d", map.frame));
    else if (largest[map.frame] > quantum) quantum = largest[map.frame];
    foreach (alloc_ids[position]) begin
      env.check(review_data(map, alloc_ids[position]) <= maxima[position], $sformatf(
                "Alloc-ID %0d above its maximum %0d", alloc_ids[position], maxima[position]));
    end
    if (review_data(map, light) > 0) light_words += review_data(map, light);
    if (review_data(map, heavy) > 0) heavy_words += review_data(map, heavy);
  end
  light_share = real'(light_words + heavy_words) / 5.0;
  $display(
      "round_caps: weight 1 got %0d words, weight 4 got %0d, fair share of weight 1 %0.1f, quantum %0d",
      light_words, heavy_words, light_share, quantum);
  env.check(light_words + heavy_words > 0, "the uncapped T-CONTs got no surplus");
  env.check(quantum > 0, "no surplus round in the measured maps");
  env.check(light_words >= light_share - quantum && light_words <= light_share + quantum, $sformatf(
            "weight 1 got %0d words, %0.1f from its share, more than one quantum (%0d)",
            light_words,
            light_words - light_share,
            quantum
            ));
  env.check(
      heavy_words >= 4 * light_share - 4 * quantum && heavy_words <= 4 * light_share + 4 * quantum,
      $sformatf(
      "weight 4 got %0d words, %0.1f from its share, more than one quantum (%0d)",
      heavy_words,
      heavy_words - 4 * light_share,
      4 * quantum
      ));
  env.check_counters();
endtask

// Idle monitor-sourced T-CONTs are probed only from the room the assured grants leave, never
// in a map with a shortfall
task automatic test_probe_order();
  review_tcont_t tconts[$];
  review_tcont_t busy;
  int monitors[$];
  int onu_of[int];
  int profile_of[int];
  int spare = 40;
  int budget;
  int first;
  int windows[6];
  int probed_maps = 0;
  int shortfall_maps = 0;
  env.start();
  review_profiles();
  env.param_set(ParamPollInterval, 1);
  for (int onu = 0; onu <= 4; onu++) begin
    profile_of[onu] = (onu == 4) ? 3 : onu;
    env.onu_set(onu, profile_of[onu], 1);
  end

  // A monitor with demand alone on ONU 4 takes the last assured grant
  busy.alloc_id = 8;
  busy.onu = 4;
  busy.overhead = review_overhead(profile_of[4]);
  busy.report = 0;
  busy.polled = 0;
  busy.fixed_words = 0;
  busy.assured_words = 50;

  // Eight polled report-sourced T-CONTs on ONUs 0 to 3 before it leave `spare` words
  budget = env.cfg.frame_words - spare - busy.assured_words - busy.overhead;
  for (int onu = 0; onu < 4; onu++) budget -= review_overhead(onu) + 2 * olv_pkg::DbruWords;
  for (int slot = 0; slot < 8; slot++) begin
    review_tcont_t tcont;
    tcont.alloc_id = slot;
    tcont.onu = slot % 4;
    tcont.overhead = review_overhead(slot % 4);
    tcont.report = 1;
    tcont.polled = 1;
    tcont.fixed_words = 0;
    tcont.assured_words = (slot == 7) ? budget - 7 * (budget / 8) : budget / 8;
    tconts.push_back(tcont);
  end
  tconts.push_back(busy);
  foreach (tconts[index]) begin
    review_tcont_t tcont;
    tcont = tconts[index];
    onu_of[tcont.alloc_id] = tcont.onu;
    env.tcont_set(tcont.alloc_id, tcont.onu, tcont.report ? SourceReport : SourceMonitor, 0,
                  tcont.assured_words << 8, 2000, 0);
    env.traffic(tcont.alloc_id, TrafficBacklog, 0);
  end

  // Idle monitors behind them in slot order, each on an ONU that already has a burst
  for (int slot = 9; slot < 13; slot++) begin
    monitors.push_back(slot);
    onu_of[slot] = slot % 4;
    env.tcont_set(slot, slot % 4, SourceMonitor, 0, 0, 100, 0);
  end
  env.wait_map_done();
  env.commit();
  first = first_map_after_commit();

  // The busy monitor's estimate settles at 75 words after some eight passes
  env.run_frames(10);

  // No window, exactly the spare words, half of them, one word more, one word less, and a
  // window that leaves 30 words, too few for the busy monitor's overhead
  windows = '{
      0,
      spare,
      spare / 2,
      spare + 1,
      spare - 1,
      spare + busy.assured_words + busy.overhead - 30
  };
  foreach (windows[index]) begin
    if (windows[index] > 0) begin
      env.wait_map_done();
      env.quiet_port(2, windows[index]);
      env.wait_quiet_port();
    end
    env.run_frames(2);
  end
  env.run_frames(2);
  env.wait_map_done();

  for (int index = first + 10; index < env.maps.size(); index++) begin
    olv_map_result map;
    int expected_data[int];
    int shortfalls;
    int room_left;
    bit opened[int];
    int probes = 0;
    int room;
    map = env.maps[index];
    if (!review_normal(map, "probe_order")) continue;
    review_check_layout(map, onu_of, profile_of);
    room = env.cfg.frame_words - env.quiet_prefix((map.frame + 1) % 65536);
    shortfalls = review_guarantees(tconts, room, expected_data, room_left, opened);
    if (shortfalls > 0) shortfall_maps++;
    foreach (tconts[position]) begin
      int alloc_id;
      alloc_id = tconts[position].alloc_id;
      env.check(review_data(map, alloc_id) == expected_data[alloc_id], $sformatf(
                "room %0d: Alloc-ID %0d has %0d data words, expected %0d",
                room,
                alloc_id,
                review_data(
                    map, alloc_id
                ),
                expected_data[alloc_id]
                ));
    end

    // Probes in slot order from resume pointer 0, while a minimum grant fits
    foreach (monitors[position]) begin
      int expected;
      expected = -1;
      if (shortfalls == 0 && opened.exists(
              monitors[position] % 4
          ) && room_left >= MinGrantReset) begin
        expected = MinGrantReset;
        room_left -= MinGrantReset;
        probes++;
      end
      env.check(review_data(map, monitors[position]) == expected, $sformatf(
                "room %0d with %0d shortfalls: monitor %0d has %0d data words, expected %0d",
                room,
                shortfalls,
                monitors[position],
                review_data(
                    map, monitors[position]
                ),
                expected
                ));
    end
    if (probes > 0) probed_maps++;
  end
  env.check(probed_maps > 0 && shortfall_maps > 0, $sformatf(
            "%0d maps with probes and %0d with a shortfall", probed_maps, shortfall_maps));
  env.check_counters();
endtask

// Demand of a T-CONT as READ_TCONT shows it
task automatic review_read_demand(int alloc_id, output int demand);
  int unsigned status;
  int unsigned value;
  bit pslverr;
  env.command(OpReadTcont, alloc_id, env.args[1], env.args[2], env.args[3], pslverr);
  do env.read(RegStatus, status); while (!status[StatusReadDone]);
  env.read(RegRdData0 + 4 * 8, value);
  demand = value[15:0];
endtask

// Backlogged T-CONTs wait many frames for a surplus turn of one large minimum grant; each is
// polled once its report is two frames old, so it keeps its demand until it is served
task automatic test_aging_poll();
  int count = 40;
  int maps = 30;
  int first;
  int longest_wait = 0;
  env.start();
  review_profiles();
  env.param_set(ParamMinGrant, 1000);
  env.param_set(ParamPollInterval, 1);
  for (int onu = 0; onu < 8; onu++) env.onu_set(onu, onu % 4, 1);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % 8, SourceReport, 0, 0, 5000, 1);
    env.traffic(alloc_id, TrafficBacklog, 0);
  end
  env.commit();
  env.run_frames(4);

  // From here on only the report age brings a poll
  env.wait_map_done();
  env.param_set(ParamPollInterval, 255);
  env.commit();
  first = first_map_after_commit();
  for (int frame = 0; frame < maps; frame++) begin
    env.run_frames(1);
    if (frame % 3 != 2) continue;
    env.wait_quiet_point(1000);
    for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
      int demand;
      review_read_demand(alloc_id, demand);
      env.check(
          demand > 0, $sformatf(
          "backlogged Alloc-ID %0d lost its demand in frame %0d", alloc_id, env.current_frame()));
    end
    env.release_inputs();
  end
  env.run_frames(1);
  env.wait_map_done();

  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    int since_allocation = 0;
    int since_data = 0;
    bit served = 0;
    for (int index = first; index < first + maps; index++) begin
      int data;
      if (!review_normal(env.maps[index], "aging_poll")) continue;
      data = review_data(env.maps[index], alloc_id);
      since_allocation = (data >= 0) ? 0 : since_allocation + 1;
      since_data = (data > 0) ? 0 : since_data + 1;
      if (data > 0) served = 1;
      if (since_data > longest_wait) longest_wait = since_data;

      // A report arrives in its own frame or the next, ages two passes, then the poll goes into
      // the next map
      env.check(since_allocation <= 4, $sformatf(
                "Alloc-ID %0d has no allocation in %0d maps in a row", alloc_id, since_allocation));
    end
    env.check(served, $sformatf("Alloc-ID %0d got no surplus in %0d maps", alloc_id, maps));
  end
  $display("longest wait for a surplus grant: %0d maps", longest_wait);
  env.check(longest_wait >= 4, $sformatf(
            "no T-CONT waited more than %0d maps for its surplus turn", longest_wait));
  env.check_counters();
endtask

task automatic run_review_test(string name, output bit matched);
  matched = 1;
  case (name)
    "poll_stagger": test_poll_stagger();
    "ploam_midframe": test_ploam_midframe();
    "late_report": test_late_report();
    "poll_burst": test_poll_burst();
    "shortfall_quiet": test_shortfall_quiet();
    "banked_credit": test_banked_credit();
    "round_caps": test_round_caps();
    "probe_order": test_probe_order();
    "aging_poll": test_aging_poll();
    default: matched = 0;
  endcase
endtask
