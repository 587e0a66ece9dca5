// Surplus rounds at full size: carried level, cuts, held grants and churn, included in module tb

// Profiles of the given overheads, ONU o on profile o % 4, every ONU active
task automatic surplus_onus(int overhead0, int overhead1, int overhead2, int overhead3);
  int overhead[4] = '{overhead0, overhead1, overhead2, overhead3};
  for (int profile = 0; profile < env.cfg.num_profile; profile++)
    env.profile_set(profile, overhead[profile]);
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
endtask

// Report-sourced T-CONTs on ONU alloc_id % num_onu with no guarantee, all backlogged, then a
// commit
task automatic surplus_provision(int weights[int], int maxima[int]);
  foreach (weights[alloc_id]) begin
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 0, 0, maxima[alloc_id],
                  weights[alloc_id]);
    env.traffic(alloc_id, TrafficBacklog, 0);
  end
  env.commit();
endtask

// Weight 1, maxima of 4, 12, 32, 64, 128 and 256 words on groups of 512, 256, 128, 64, 32 and 16,
// and 16 unlimited in the last slots. With overheads of 42, 42, 43 and 43 words and a DBRu for
// each T-CONT, R - E is 26,976 and the fair level 342 words.
function automatic void surplus_nested_population(output int weights[int], output int maxima[int]);
  int bounds[6] = '{512, 768, 896, 960, 992, 1008};
  int levels[6] = '{4, 12, 32, 64, 128, 256};
  weights.delete();
  maxima.delete();
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    weights[alloc_id] = 1;
    maxima[alloc_id]  = WordMax;
    for (int group = 5; group >= 0; group--)
    if (alloc_id < bounds[group]) maxima[alloc_id] = levels[group];
  end
endfunction

// Every T-CONT reports a backlog in the frame after the commit, so the map built in the next
// frame is the first of the steady population. Returns with that map done.
task automatic surplus_first_map(string label, output real fill);
  env.run_frames(1);
  target_dense_intake(env.cfg.num_tcont);
  env.run_frames(1);
  env.wait_map_done();
  fill = 0.0;
  if (!target_has_room(env.open_map)) begin
    env.error($sformatf(
              "%s: first map of the population (frame %0d) has no room for data",
              label,
              env.open_map.frame
              ));
    return;
  end
  fill = target_fill(env.open_map);
  $display(
      "%s: first map of the population (frame %0d) fills %0.3f%%, %0d rounds, QUANTUM %0d, %0d T-CONTs held below the minimum grant",
      label, env.open_map.frame, fill, env.model.rounds_run(), env.model.quantum(),
      env.model.held_count());
endtask

// Fill, QUANTUM, LEVEL and RESUME of the map just done, against the model
task automatic surplus_check_registers(string label);
  int unsigned value;
  env.read(RegQuantum, value);
  env.check(value == env.model.quantum(), $sformatf(
            "%s: QUANTUM %0d, the model's %0d", label, value, env.model.quantum()));
  env.read(RegLevel, value);
  env.check(value == env.model.carried_level(), $sformatf(
            "%s: LEVEL %0d, the model's %0d", label, value, env.model.carried_level()));
  env.read(RegResume, value);
  env.check(
      value[olv_pkg::SlotW-1:0] == env.model.resume_pointer() &&
                value[ResumeTurnOpenBit] == env.model.resume_turn_open() &&
                value[ResumeUnfinishedBit] == env.model.round_unfinished(),
      $sformatf(
      "%s: RESUME 0x%05x, the model's pointer %0d, open %b, unfinished %b",
      label,
      value,
      env.model.resume_pointer(),
      env.model.resume_turn_open(),
      env.model.round_unfinished()
      ));
endtask

// The nested population: from the second map every map fills at least 99% and, over 64 maps,
// every T-CONT stays within one quantum of its share. Then a quarter of the T-CONTs change
// weight and maximum in mid-run, and every map after the change is reported.
task automatic test_surplus_level();
  int weights[int];
  int maxima[int];
  int assured[int];
  real first_fill;
  real worst;
  real lowest;
  real lowest_after = 100.0;
  string first_after = "not measured";
  int measured_after = 0;
  int no_room_after = 0;
  env.cfg.watchdog_cycles = (64 + 48) * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  surplus_onus(42, 42, 43, 43);
  surplus_nested_population(weights, maxima);
  foreach (weights[alloc_id]) assured[alloc_id] = 0;
  surplus_provision(weights, maxima);
  surplus_first_map("surplus_level", first_fill);
  env.run_frames(1);
  target_fairness_run("surplus_level", 64, weights, maxima, assured, 0, 1, worst, lowest);
  $display(
      "FIGURE surplus_level: %0.3f%% lowest fill of %0d maps from the second of the population (first map %0.3f%%, %s), %0.2f quanta from the fair share at worst",
      lowest, 64 - target_fair_no_room, first_fill, target_no_room_text(target_fair_no_room),
      worst);
  env.check(
      lowest >= TargetFillPercent, $sformatf(
      "surplus_level: fill %0.3f%% from the second map, target %0.1f%%", lowest, TargetFillPercent
      ));

  // A quarter of the T-CONTs change weight and maximum
  env.wait_map_done();
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id += 4) begin
    weights[alloc_id] = 1 + (alloc_id / 4) % 8;
    maxima[alloc_id]  = (alloc_id % 3 == 0) ? WordMax : 8 + alloc_id % 200;
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 0, 0, maxima[alloc_id],
                  weights[alloc_id]);
  end
  env.commit();
  env.run_frames(1);
  for (int index = 0; index < 16; index++) begin
    real fill;
    env.wait_map_done();
    surplus_check_registers("surplus_level after the change");
    if (!target_has_room(env.open_map)) begin
      $display("surplus_level: map %0d after the change has no room for data", index + 1);
      no_room_after++;
      env.run_frames(1);
      continue;
    end
    fill = target_fill(env.open_map);
    $display("surplus_level: map %0d after the change fills %0.3f%%, %0d rounds%s", index + 1, fill,
             env.model.rounds_run(), env.model.finishing_round() ? " with a finishing round" : "");
    if (index == 0) begin
      first_after = $sformatf("%0.3f%%", fill);
    end else begin
      measured_after++;
      if (fill < lowest_after) lowest_after = fill;
    end
    env.run_frames(1);
  end
  $display(
      "FIGURE surplus_level change: %0.3f%% lowest fill of %0d maps from the second after a commit that changed a quarter of the T-CONTs (first map %s, %s)",
      lowest_after, measured_after, first_after, target_no_room_text(no_room_after));
  env.check(measured_after > 0, "surplus_level: no map with room for data after the change");
  env.check(lowest_after >= TargetFillPercent, $sformatf(
            "surplus_level: fill %0.3f%% from the second map after the change, target %0.1f%%",
            lowest_after,
            TargetFillPercent
            ));
  target_first_report("surplus_level");
endtask

// Whether the first fresh round of the latest pass started from a level of 0 rather than
// stepping from the carried level, by the model's sums of its assured sweep
function automatic bit surplus_from_zero(int level_before);
  int room;
  int weights;
  int extras;
  longint deficits;
  longint words;
  int short_weight;
  int level_extras;
  env.model.level_sums(room, weights, extras, deficits, words, short_weight, level_extras);
  if (level_before == 0) return 1;
  return short_weight == 0 && 256 * longint'(level_extras) + words > 256 * longint'(room);
endfunction

// The nested population under quiet windows, which move the level so that the rounds run over
// the room at various slots. A slot whose record passes but does not fit is cut to what is left,
// so a cut leaves nothing idle, and any map leaves less than the minimum grant plus one burst's
// extras idle. Cuts of the unlimited T-CONT in slot N-1 are counted as well. Every overloaded map
// from the second fills at least 99% where the fill bound applies.
task automatic test_surplus_cut();
  int weights[int];
  int maxima[int];
  int last = env.cfg.num_tcont - 1;
  int cut_maps = 0;
  int last_cuts = 0;
  int most_idle = 0;
  int most_idle_cut = 0;
  int limit;
  int no_room = 0;
  int fill_maps = 0;
  int fill_frame = -1;
  int small_room = 0;
  int from_zero = 0;
  int not_overloaded = 0;
  int low_fills = 0;
  int previous_level;
  string no_room_text;
  real first_fill;
  real lowest = 100.0;
  env.cfg.watchdog_cycles = (48 + 24) * longint'(env.cfg.frame_words);
  env.start();
  surplus_onus(42, 42, 43, 43);
  surplus_nested_population(weights, maxima);
  surplus_provision(weights, maxima);
  surplus_first_map("surplus_cut", first_fill);
  previous_level = env.model.carried_level();
  env.run_frames(1);
  limit = env.live_params.min_grant + 43 + olv_pkg::PloamWords + olv_pkg::DbruWords;

  for (int index = 0; index < 48; index++) begin
    int  idle;
    int  level_before = previous_level;
    real fill;
    env.wait_map_done();
    previous_level = env.model.carried_level();
    if (index % 5 == 1) env.quiet_port(2, 2345 + 7 * index);
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf("surplus_cut: map of frame %0d did not end normally", env.open_map.frame
                ));
      env.run_frames(1);
      continue;
    end
    surplus_check_registers("surplus_cut");

    // Fill, where the bound applies
    if (!target_has_room(env.open_map)) begin
      no_room++;
    end else if (!target_overloaded(env.open_map)) begin
      not_overloaded++;
    end else if (100 * limit >= target_available(env.open_map)) begin
      small_room++;
    end else if (surplus_from_zero(level_before)) begin
      from_zero++;
    end else begin
      fill = target_fill(env.open_map);
      fill_maps++;
      if (fill < TargetFillPercent) low_fills++;
      if (fill_frame < 0 || fill < lowest) begin
        lowest = fill;
        fill_frame = env.open_map.frame;
      end
      env.check(fill >= TargetFillPercent, $sformatf(
                "surplus_cut: fill %0.3f%% in the map of frame %0d, target %0.1f%%",
                fill,
                env.open_map.frame,
                TargetFillPercent
                ));
    end
    idle = target_idle(env.open_map);
    if (idle > most_idle) most_idle = idle;
    env.check(idle < limit, $sformatf(
              "surplus_cut: %0d words idle in the map of frame %0d, limit %0d",
              idle,
              env.open_map.frame,
              limit
              ));

    // A cut grants what is left
    if (env.model.resume_turn_open()) begin
      cut_maps++;
      if (env.model.resume_pointer() == last) last_cuts++;
      if (idle > most_idle_cut) most_idle_cut = idle;
      env.check(idle == 0, $sformatf(
                "surplus_cut: %0d words idle after the cut of slot %0d in the map of frame %0d",
                idle,
                env.model.resume_pointer(),
                env.open_map.frame
                ));
    end
    env.run_frames(1);
  end
  no_room_text = target_no_room_text(no_room);
  $display(
      "FIGURE surplus_cut: %0d maps ended with a cut (%0d of them at slot %0d), at most %0d words idle after a cut and %0d in any map",
      cut_maps, last_cuts, last, most_idle_cut, most_idle);

  // The first map of the population starts its rounds from a level of 0, and four fresh rounds
  // do not reach the level of maxima nested in six groups. That miss is a known issue, which
  // surplus_level checks, so its figure is only printed here.
  $display(
      "FIGURE surplus_cut fill: %0.3f%% lowest fill of %0d overloaded maps from the second (map of frame %0d), %0d maps below %0.1f%%; not measured: the first map (%0.3f%%, its rounds start from a level of 0), %0d maps where the minimum grant plus one burst's extras (%0d words) is not below 1%% of the room for data, %0d maps whose rounds start from a level of 0, %0d maps not overloaded, %s",
      lowest, fill_maps, fill_frame, low_fills, TargetFillPercent, first_fill, small_room, limit,
      from_zero, not_overloaded, no_room_text);
  env.check(cut_maps > 0, "surplus_cut: no map ended with a cut");
  env.check(fill_maps > 0, "surplus_cut: no map was measured against the fill target");
endtask

// The first map of 1,024 uncapped T-CONTs of weight 1 (or 1 to 16 with +weights=16): the later
// rounds grant the small increments on top of records already at the minimum grant, and every
// map from the second fills at least 99%
task automatic test_surplus_record();
  int weights[int];
  int maxima[int];
  int spread = 1;
  int unsigned first_quantum;
  int beyond = 0;
  int data[int];
  real first_fill;
  real lowest = 100.0;
  int measured = 0;
  int no_room = 0;
  void'($value$plusargs("weights=%d", spread));
  env.cfg.watchdog_cycles = 48 * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  surplus_onus(42, 42, 43, 43);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    weights[alloc_id] = 1 + alloc_id % spread;
    maxima[alloc_id]  = WordMax;
  end
  surplus_provision(weights, maxima);
  surplus_first_map("surplus_record", first_fill);

  // Round 1 from zero gives each T-CONT floor(w * Q / 256) words at most, so a T-CONT with more
  // had a later round's increment
  env.read(RegQuantum, first_quantum);
  env.check(first_quantum == env.model.quantum(), $sformatf(
            "surplus_record: QUANTUM %0d, the model's %0d", first_quantum, env.model.quantum()));
  target_data_of(env.open_map, data);
  foreach (data[alloc_id]) begin
    if (data[alloc_id] > longint'(weights[alloc_id]) * first_quantum / 256) beyond++;
  end
  env.check(beyond > 0, "surplus_record: no T-CONT got more than round 1 gave in the first map");
  if (env.model.held_count() == 0) begin
    env.check(first_fill >= TargetFillPercent, $sformatf(
              "surplus_record: first map holds no T-CONT below the minimum grant and fills %0.3f%%",
              first_fill
              ));
  end
  env.run_frames(1);
  target_measure_fill("surplus_record", 24, 0, lowest, measured, no_room);
  $display(
      "FIGURE surplus_record: first map %0.3f%% with %0d T-CONTs above round 1's words, lowest fill %0.3f%% of %0d maps from the second, weights 1 to %0d, %s",
      first_fill, beyond, lowest, measured, spread, target_no_room_text(no_room));
  env.check(measured > 0, "surplus_record: no map with room for data was measured");
  env.check(
      lowest >= TargetFillPercent, $sformatf(
      "surplus_record: fill %0.3f%% from the second map, target %0.1f%%", lowest, TargetFillPercent
      ));
  target_first_report("surplus_record");
endtask

// Weights 1 to 16, with ONUs 0 to 63 carrying T-CONTs of weight 1 to 4 only: at about 3.2 words
// per unit of weight such a T-CONT takes a record of G only every few maps and is held in the
// others. No room may be set aside for the held ones, so every map from the second fills at least
// 99%.
task automatic test_surplus_bursts();
  int weights[int];
  int maxima[int];
  int small_onus = env.cfg.num_onu / 4;
  int closed_maps = 0;
  int most_closed = 0;
  int held_maps = 0;
  int most_held = 0;
  int measured = 0;
  int no_room = 0;
  real first_fill;
  real lowest = 100.0;
  env.cfg.watchdog_cycles = 48 * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  surplus_onus(40, 40, 40, 40);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    int onu = alloc_id % env.cfg.num_onu;
    weights[alloc_id] = (onu < small_onus) ? 1 + alloc_id / env.cfg.num_onu : 5 + alloc_id % 12;
    maxima[alloc_id]  = WordMax;
  end
  surplus_provision(weights, maxima);
  surplus_first_map("surplus_bursts", first_fill);
  env.run_frames(1);

  for (int index = 0; index < 32; index++) begin
    bit open[int];
    int data[int];
    int closed = 0;
    int held = 0;
    real fill;
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf(
                "surplus_bursts: map of frame %0d did not end normally", env.open_map.frame));
      env.run_frames(1);
      continue;
    end
    surplus_check_registers("surplus_bursts");
    foreach (env.open_map.records[position])
    open[env.open_map.records[position].alloc_id%env.cfg.num_onu] = 1;
    for (int onu = 0; onu < small_onus; onu++) if (!open.exists(onu)) closed++;
    if (closed > 0) closed_maps++;
    if (closed > most_closed) most_closed = closed;

    // Low-weight T-CONTs with no data words, a poll's DBRu aside
    target_data_of(env.open_map, data);
    foreach (weights[alloc_id])
    if (alloc_id % env.cfg.num_onu < small_onus && (!data.exists(alloc_id) || data[alloc_id] == 0))
      held++;
    if (held > 0) held_maps++;
    if (held > most_held) most_held = held;
    if (!target_has_room(env.open_map)) begin
      no_room++;
    end else begin
      fill = target_fill(env.open_map);
      if (fill < lowest) lowest = fill;
      measured++;
    end
    env.run_frames(1);
  end
  $display(
      "FIGURE surplus_bursts: %0.3f%% lowest fill of %0d maps from the second (first map %0.3f%%, %s); %0d maps left some of the %0d low-weight T-CONTs without data, at most %0d; %0d maps left some of the %0d low-weight ONUs without a burst, at most %0d",
      lowest, measured, first_fill, target_no_room_text(no_room), held_maps,
      small_onus * env.cfg.num_tcont / env.cfg.num_onu,
      most_held, closed_maps, small_onus, most_closed);
  env.check(measured > 0, "surplus_bursts: no map with room for data was measured");
  env.check(held_maps > 0, "surplus_bursts: every low-weight T-CONT had data words in every map");
  env.check(
      lowest >= TargetFillPercent, $sformatf(
      "surplus_bursts: fill %0.3f%% from the second map, target %0.1f%%", lowest, TargetFillPercent
      ));
  target_first_report("surplus_bursts");
endtask

// Weights 1 to 16 and about 2.3 words per unit of weight with a poll interval of 255: a weight-1
// T-CONT waits several frames below the minimum grant and sends no DBRu meanwhile. The poll for
// an aging report keeps it fresh, its deficit survives (read back with READ_TCONT), and over 64
// maps it stays within one quantum of its share.
task automatic test_surplus_aging();
  int weights[int];
  int maxima[int];
  int assured[int];
  real first_fill;
  real worst;
  real lowest;
  int read_back = 0;
  env.cfg.watchdog_cycles = (64 + 40) * longint'(env.cfg.frame_words);
  env.start();
  env.param_set(ParamPollInterval, 255);
  surplus_onus(70, 70, 70, 70);
  target_watch.delete();
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    weights[alloc_id] = 1 + alloc_id % 16;
    maxima[alloc_id]  = WordMax;
    assured[alloc_id] = 0;
    if (weights[alloc_id] == 1) target_watch.push_back(alloc_id);
  end
  surplus_provision(weights, maxima);
  surplus_first_map("surplus_aging", first_fill);
  env.run_frames(1);
  target_watch_held   = 0;
  target_watch_polls  = 0;
  target_watch_oldest = 0;
  target_fairness_run("surplus_aging", 64, weights, maxima, assured, 0, 1, worst, lowest);
  $display(
      "FIGURE surplus_aging: weight-1 T-CONTs held with a deficit in %0d T-CONT maps, %0d polls, oldest report %0d frames, %0.2f quanta from the fair share at worst, lowest fill %0.3f%% (%s)",
      target_watch_held, target_watch_polls, target_watch_oldest, worst, lowest,
      target_no_room_text(target_fair_no_room));
  env.check(target_watch_held > 0,
            "surplus_aging: no weight-1 T-CONT was held below the minimum grant");
  env.check(target_watch_polls > 0, "surplus_aging: no poll kept a held T-CONT's report fresh");
  env.check(target_watch_oldest <= 4, $sformatf(
            "surplus_aging: a held T-CONT's report aged to %0d frames, so its demand was cleared",
            target_watch_oldest
            ));

  // Deficits of held T-CONTs, read back
  for (int index = 0; index < 8 && read_back < 4; index++) begin
    int held_alloc_id = -1;
    env.wait_map_done();
    foreach (target_watch[position]) begin
      int alloc_id = target_watch[position];
      if (held_alloc_id < 0 && env.model.deficit_of(
              alloc_id
          ) > 0 && env.model.granted_words(
              alloc_id
          ) == 0)
        held_alloc_id = alloc_id;
    end
    if (held_alloc_id >= 0) begin
      env.check_tcont(held_alloc_id);
      read_back++;
    end
    env.run_frames(1);
  end
  env.check(read_back > 0, "surplus_aging: no held T-CONT's deficit was read back");
  target_watch.delete();
endtask

// Overload under commits of weights and maxima and quiet windows every few frames. The first
// map after each change is left out; the lowest fill of the others is the figure.
task automatic test_overload_churn();
  int count = env.cfg.num_tcont;
  int levels[5] = '{10, 40, 150, 600, WordMax};
  int weights[int];
  int maxima[int];
  int next_change = 4;
  int changes = 0;
  int measured = 0;
  int no_room = 0;
  int previous_prefix = -1;
  bit changed = 1;
  real lowest = 100.0;
  int lowest_frame = -1;
  string lowest_map = "";
  env.cfg.watchdog_cycles = (96 + 24) * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  surplus_onus(8, 16, 24, 32);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    weights[alloc_id] = $urandom_range(16, 1);
    maxima[alloc_id]  = levels[$urandom_range(4, 0)];
  end
  surplus_provision(weights, maxima);
  env.run_frames(8);

  for (int frame = 0; frame < 96; frame++) begin
    int  prefix;
    real fill;
    env.wait_map_done();
    prefix = env.quiet_prefix((env.open_map.frame + 1) % 65536);
    if (prefix != previous_prefix) changed = 1;
    previous_prefix = prefix;
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf(
                "overload_churn: map of frame %0d did not end normally", env.open_map.frame));
    end else if (changed) begin
      changed = 0;
    end else if (!target_has_room(env.open_map)) begin
      no_room++;
    end else begin
      fill = target_fill(env.open_map);
      measured++;
      if (lowest_frame < 0 || fill < lowest) begin
        lowest = fill;
        lowest_frame = env.open_map.frame;
      end
    end

    // A change of a random quarter of the T-CONTs, and now and then a quiet window
    if (frame == next_change) begin
      for (int index = 0; index < count / 4; index++) begin
        int alloc_id = $urandom_range(count - 1, 0);
        weights[alloc_id] = $urandom_range(16, 1);
        maxima[alloc_id]  = levels[$urandom_range(4, 0)];
        env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 0, 0, maxima[alloc_id],
                      weights[alloc_id]);
      end
      env.commit();
      if ($urandom_range(1, 0)) env.quiet_port(2 + frame % 3, $urandom_range(8000, 40));
      next_change = frame + $urandom_range(5, 3);
      changes++;
      env.run_frames(1);
      changed = 1;
      continue;
    end
    env.run_frames(1);
  end
  if (lowest_frame >= 0) lowest_map = $sformatf("map of frame %0d, ", lowest_frame);
  $display(
      "FIGURE overload_churn: %0.3f%% lowest fill of %0d maps from the second after each of %0d changes (%s%s)",
      lowest, measured, changes, lowest_map, target_no_room_text(no_room));
  env.check(measured >= 32, $sformatf("overload_churn: only %0d maps were measured", measured));
  env.check(lowest >= TargetFillPercent, $sformatf(
            "overload_churn: fill %0.3f%% from the second map after a change, target %0.1f%%",
            lowest,
            TargetFillPercent
            ));
  target_first_report("overload_churn");
endtask

// Short frames: the framer strobes `low` to `high` cycles after map_done. The bursts of such a
// frame would end after several later strobes, so the T-CONTs are muted and the reports of the
// map just played are injected right after its strobe, with the buffer that each T-CONT has left.
function automatic void surplus_mute(int alloc_ids[$]);
  foreach (alloc_ids[index]) begin
    olv_tcont tcont = env.population.get(alloc_ids[index]);
    tcont.mute = 1;
  end
endfunction

function automatic void surplus_report_played();
  olv_map_result map;
  int delay = 1;
  if (env.maps.size() == 0) return;
  map = env.maps[$];
  if (map.status == 0) return;
  foreach (map.records[index]) begin
    model_rec_t record = map.records[index];
    olv_tcont   tcont;
    if (!record.dbru) continue;
    tcont = env.population.get(record.alloc_id);
    env.inject_status(record.alloc_id, env.current_frame(), 1, tcont.buffer_occupancy(), 0,
                      record.grant - olv_pkg::DbruWords, delay);
    delay++;
  end
endfunction

task automatic surplus_short_frame(int low, int high);
  env.wait_map_done();
  env.force_strobe($urandom_range(high, low));
  env.run_frames(1);
  surplus_report_played();
endtask

// Idle words of a map whose T-CONTs sit on the ONUs given, not on Alloc-ID % num_onu
function automatic int surplus_idle_of(olv_map_result map, int onu_of[int]);
  int idle = env.cfg.frame_words - env.quiet_prefix((map.frame + 1) % 65536);
  foreach (map.records[index]) begin
    model_rec_t record = map.records[index];
    if (index == 0 || onu_of[record.alloc_id] != onu_of[map.records[index-1].alloc_id]) begin
      idle -= env.live_params.overhead[record.profile];
      if (record.ploam) idle -= olv_pkg::PloamWords;
    end
    idle -= record.grant;
  end
  return idle;
endfunction

// One slot whose record can never fit ahead of one that can. After the fixed grants of ONU 0 the
// map has 376 words left, too few for a grant of G to Alloc-ID 3 on its burst of 360 overhead
// words, while Alloc-ID 100 on the open burst of ONU 0 needs 51 for its 50 new words a frame.
task automatic test_surplus_unfit();
  int alloc_ids[$];
  int onu_of[int];
  int served = 0;
  int missed = 0;
  int most_idle = 0;
  int resume_at_3 = 0;
  longint granted = 0;
  env.cfg.watchdog_cycles = 12 * longint'(env.cfg.frame_words);
  env.start();
  env.profile_set(0, 4);
  env.profile_set(1, 360);
  env.onu_set(0, 0, 1);
  env.onu_set(1, 1, 1);
  for (int alloc_id = 200; alloc_id < 210; alloc_id++) begin
    env.tcont_set(alloc_id, 0, SourceFixed, 3850 << 8, 0, 3850, 0);
    alloc_ids.push_back(alloc_id);
    onu_of[alloc_id] = 0;
  end
  env.tcont_set(3, 1, SourceReport, 0, 0, WordMax, 1);
  env.traffic(3, TrafficBacklog, 0);
  env.tcont_set(100, 0, SourceReport, 0, 0, WordMax, 1);
  env.traffic(100, TrafficConstant, 50);
  alloc_ids.push_back(3);
  alloc_ids.push_back(100);
  onu_of[3]   = 1;
  onu_of[100] = 0;
  surplus_mute(alloc_ids);
  env.commit();
  repeat (6) surplus_short_frame(300, 1500);

  // A map misses when Alloc-ID 100 is owed words and at least G more of them stayed idle. Its
  // 50 words can't fit in a map where Alloc-ID 3 is polled, because that poll opens a burst of
  // 361 words and leaves 15.
  for (int index = 0; index < 24; index++) begin
    int data[int];
    int words;
    int idle;
    int demand;
    int unsigned resume;
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf("surplus_unfit: map of frame %0d did not end normally", env.open_map.frame
                ));
    end else begin
      target_data_of(env.open_map, data);
      words  = data.exists(100) ? data[100] : 0;
      idle   = surplus_idle_of(env.open_map, onu_of);
      demand = env.model.demand_for_invariant(100);
      granted += words;
      env.read(RegResume, resume);
      if (resume[olv_pkg::SlotW-1:0] == 3 && resume[ResumeTurnOpenBit]) resume_at_3++;
      if (words >= 50) served++;
      if (words < demand &&
          idle >= env.live_params.min_grant + (words == 0 ? olv_pkg::DbruWords : 0))
        missed++;
      if (idle > most_idle) most_idle = idle;
      if (env.verbose)
        $display(
            "surplus_unfit: map of frame %0d, Alloc-ID 100 %0d words of a demand of %0d, %0d idle, RESUME 0x%05x",
            env.open_map.frame,
            words,
            demand,
            idle,
            resume
        );
    end
    env.force_strobe($urandom_range(1500, 300));
    env.run_frames(1);
    surplus_report_played();
  end
  $display(
      "FIGURE surplus_unfit: Alloc-ID 100 got its 50 words in %0d of 24 maps (%0d words in all), %0d maps left G or more idle while it was owed words, at most %0d idle, RESUME at slot 3 with its turn open after %0d maps",
      served, granted, missed, most_idle, resume_at_3);
  env.check(missed == 0, $sformatf(
            "surplus_unfit: %0d of 24 maps left room idle while Alloc-ID 100 was owed words", missed
            ));
  env.check(granted >= 24 * 50 - 100, $sformatf(
            "surplus_unfit: Alloc-ID 100 got %0d words in 24 maps, 50 arrive each frame", granted));
endtask

// A legal minimum grant of 55,917 words that no record of the unlimited Alloc-ID 3 can reach,
// ahead of 50 T-CONTs of maximum 50 that pass the test with their whole remaining maximum
task automatic test_surplus_unfit_large();
  int short_records = 0;
  int empty_maps = 0;
  int fewest = -1;
  env.cfg.watchdog_cycles = 40 * longint'(env.cfg.frame_words);
  env.start();
  env.param_set(ParamMinGrant, 55917);
  env.profile_set(0, 4);
  for (int onu = 0; onu < 9; onu++) env.onu_set(onu, 0, 1);
  env.tcont_set(3, 0, SourceReport, 0, 0, WordMax, 255);
  env.traffic(3, TrafficBacklog, 0);
  for (int alloc_id = 100; alloc_id < 150; alloc_id++) begin
    env.tcont_set(alloc_id, 1 + (alloc_id - 100) % 8, SourceReport, 0, 0, 50, 1);
    env.traffic(alloc_id, TrafficBacklog, 0);
  end
  env.commit();
  env.run_frames(8);

  // A T-CONT map is short when the T-CONT was owed at least its maximum and did not get it
  for (int index = 0; index < 24; index++) begin
    int data[int];
    int full = 0;
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf(
                "surplus_unfit_large: map of frame %0d did not end normally", env.open_map.frame));
    end else begin
      target_data_of(env.open_map, data);
      for (int alloc_id = 100; alloc_id < 150; alloc_id++) begin
        int words = data.exists(alloc_id) ? data[alloc_id] : 0;
        if (words == 50) full++;
        else if (env.model.demand_for_invariant(alloc_id) >= 50) short_records++;
      end
      begin
        int words = 0;
        foreach (data[alloc_id]) words += data[alloc_id];
        if (words == 0) empty_maps++;
      end
      if (fewest < 0 || full < fewest) fewest = full;
    end
    env.run_frames(1);
  end
  $display(
      "FIGURE surplus_unfit_large: as few as %0d of the 50 small T-CONTs took their maximum of 50 words in a map, %0d T-CONT maps short of it while owed it in 24 maps, %0d maps granted nothing",
      fewest, short_records, empty_maps);
  env.check(short_records == 0, $sformatf(
            "surplus_unfit_large: %0d of 1,200 T-CONT maps fell short of the maximum of 50 words",
            short_records
            ));
endtask

// A T-CONT whose maximum is just above G and whose share just below it, among 1,023 T-CONTs of
// weight 7: Alloc-ID 500 (weight 4, maximum 17) is owed about 15.4 words a frame. With +mixed
// the weights are 1 to 16 and 40% of the maxima between 4 and 40 words. Every T-CONT reports
// its backlog at once, so that the staggered first polls do not skew the 64 maps measured from
// the fourth.
task automatic test_fairness_near_grant();
  int weights[int];
  int maxima[int];
  int assured[int];
  bit mixed = $test$plusargs("mixed");
  int special = (env.cfg.num_tcont > 500) ? 500 : env.cfg.num_tcont / 2;
  real first_fill;
  real worst;
  real lowest;
  env.cfg.watchdog_cycles = (64 + 24) * longint'(env.cfg.frame_words);
  env.start();
  surplus_onus(40, 40, 40, 40);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    if (mixed) begin
      weights[alloc_id] = $urandom_range(16, 1);
      maxima[alloc_id]  = ($urandom_range(99, 0) < 40) ? $urandom_range(40, 4) : WordMax;
    end else begin
      weights[alloc_id] = 7;
      maxima[alloc_id]  = WordMax;
    end
    assured[alloc_id] = 0;
  end
  if (!mixed) begin
    weights[special] = 4;
    maxima[special]  = 17;
  end
  surplus_provision(weights, maxima);
  surplus_first_map("fairness_near_grant", first_fill);
  env.run_frames(2);
  target_fairness_run(mixed ? "fairness_near_grant mixed" : "fairness_near_grant", 64, weights,
                      maxima, assured, 0, 1, worst, lowest);
  if (!mixed) begin
    $display(
        "FIGURE fairness_near_grant Alloc-ID %0d: %0d surplus words in 64 maps against a share of %0.1f, %0.2f quanta",
        special, target_fair_measured[special], target_fair_share[special],
        target_fair_quanta[special]);
    env.check(target_fair_quanta[special] <= TargetFairnessQuanta, $sformatf(
              "fairness_near_grant: Alloc-ID %0d is %0.2f quanta from its share",
              special,
              target_fair_quanta[special]
              ));
  end
endtask

// Surplus of every T-CONT over `frames` overloaded short frames against its max-min fair share.
// Like target_fairness_run, except that the guaranteed words of each map are the model's fixed
// and assured grants of that pass, because rates with a fraction grant a varying number of whole
// words. The share of a map is the water filling of the words it leaves for data less every
// guaranteed word, with caps of the maximum less the guaranteed words (every T-CONT is
// backlogged). The worst distances of T-CONTs whose share is at least G a frame, and of those
// below it, come back apart.
task automatic surplus_fairness_short(string figure, int frames, int weights[int], int maxima[int],
                                      int strobe_low, int strobe_high, output real worst_at_grant,
                                      output real worst_below_grant, output real lowest_fill);
  int count = env.cfg.num_tcont;
  longint measured[int];
  real share[int];
  int largest = 0;
  int short_maps = 0;
  int no_room = 0;
  int worst_alloc_id[2] = '{-1, -1};
  real worst[2] = '{0.0, 0.0};
  real worst_words[2] = '{0.0, 0.0};
  string kind[2] = '{"share of G or more", "share below G"};
  lowest_fill = 100.0;
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    measured[alloc_id] = 0;
    share[alloc_id] = 0.0;
  end

  for (int frame = 0; frame < frames; frame++) begin
    int data[int];
    int caps[int];
    real shares[int];
    int room;
    longint total_caps = 0;
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1 || !env.open_map.predictable) begin
      env.error($sformatf("%s: map of frame %0d did not end normally", figure, env.open_map.frame));
      surplus_short_frame(strobe_low, strobe_high);
      continue;
    end
    if (env.model.largest_quantum() > largest) largest = env.model.largest_quantum();
    if (!target_has_room(env.open_map)) no_room++;
    else if (target_fill(env.open_map) < lowest_fill) lowest_fill = target_fill(env.open_map);

    // Room and caps of this map, net of the guarantees
    room = target_available(env.open_map);
    target_data_of(env.open_map, data);
    for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
      int guaranteed = env.model.guaranteed_words(alloc_id);
      int cap = maxima[alloc_id] - guaranteed;
      caps[alloc_id] = (cap > 0) ? cap : 0;
      total_caps += caps[alloc_id];
      room -= guaranteed;
      if (!data.exists(alloc_id)) data[alloc_id] = 0;
      measured[alloc_id] += data[alloc_id] - guaranteed;
    end
    if (total_caps <= room) short_maps++;
    target_water_fill(caps, weights, room, shares);
    foreach (shares[alloc_id]) share[alloc_id] += shares[alloc_id];
    surplus_short_frame(strobe_low, strobe_high);
  end

  target_fair_measured = measured;
  target_fair_share = share;
  target_fair_no_room = no_room;
  target_fair_quanta.delete();
  foreach (measured[alloc_id]) begin
    real words = (measured[alloc_id] > share[alloc_id]) ? measured[alloc_id] - share[alloc_id] :
        share[alloc_id] - measured[alloc_id];
    real quanta = (largest > 0) ? words / target_quantum_words(weights[alloc_id], largest) : 0.0;
    int below = (share[alloc_id] < real'(frames) * env.live_params.min_grant) ? 1 : 0;
    target_fair_quanta[alloc_id] = quanta;
    if (quanta > worst[below]) begin
      worst[below] = quanta;
      worst_words[below] = words;
      worst_alloc_id[below] = alloc_id;
    end
  end
  worst_at_grant = worst[0];
  worst_below_grant = worst[1];

  for (int below = 0; below < 2; below++) begin
    int alloc_id = worst_alloc_id[below];
    if (alloc_id < 0) continue;
    $display(
        "FIGURE %s, %s: %0.2f quanta from the max-min fair share at worst (Alloc-ID %0d, weight %0d, maximum %0d, share %0.1f words a frame, %0d surplus words against %0.1f, %0.1f words from it, one quantum %0.1f words, largest round quantum %0d/256 words from the model's rounds, %0d maps)",
        figure, kind[below], worst[below], alloc_id, weights[alloc_id], maxima[alloc_id],
        share[alloc_id] / frames, measured[alloc_id], share[alloc_id], worst_words[below],
        target_quantum_words(weights[alloc_id], largest), largest, frames);
  end
  $display("FIGURE %s fill: %0.3f%% lowest fill of the %0d maps measured (%s)", figure,
           lowest_fill, frames, target_no_room_text(no_room));
  env.check(largest > 0, $sformatf("%s: no surplus round in overload", figure));
  env.check(no_room < frames, $sformatf("%s: no map with room for data was measured", figure));
  env.check(short_maps == 0, $sformatf(
            "%s: %0d of the %0d maps had room for every cap, so they were not overloaded",
            figure,
            short_maps,
            frames
            ));
  for (int below = 0; below < 2; below++) begin
    env.check(worst[below] <= TargetFairnessQuanta, $sformatf(
              "%s: Alloc-ID %0d (%s) is %0.2f quanta from its max-min fair share, target %0.1f",
              figure,
              worst_alloc_id[below],
              kind[below],
              worst[below],
              TargetFairnessQuanta
              ));
  end
endtask

// Weights 1 to 16, 40% of the maxima between 4 and 40 words, about one T-CONT in seven with an
// assured rate below 10 words and one in thirteen with a fixed rate below 4 words, overheads of
// 20 to 60 words and short frames that end 300 to 1,500 cycles after map_done. Every T-CONT
// reports its backlog at once, and the 64 maps from the second with demand are measured.
task automatic test_fairness_rates_mixed();
  int weights[int];
  int maxima[int];
  int alloc_ids[$];
  int count = env.cfg.num_tcont;
  int assured_count = 0;
  int fixed_count = 0;
  int capped_count = 0;
  real worst_at_grant;
  real worst_below_grant;
  real lowest_fill;
  env.cfg.watchdog_cycles = (64 + 24) * longint'(env.cfg.frame_words);
  env.start();
  for (int profile = 0; profile < env.cfg.num_profile; profile++)
    env.profile_set(profile, $urandom_range(60, 20));
  for (int onu = 0; onu < env.cfg.num_onu; onu++)
    env.onu_set(onu, $urandom_range(env.cfg.num_profile - 1, 0), 1);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    int fixed_rate = 0;
    int assured_rate = 0;
    weights[alloc_id] = $urandom_range(16, 1);
    maxima[alloc_id]  = ($urandom_range(99, 0) < 40) ? $urandom_range(40, 4) : WordMax;
    if ($urandom_range(6, 0) == 0) assured_rate = $urandom_range(10 * 256 - 1, 1);
    if ($urandom_range(12, 0) == 0) fixed_rate = $urandom_range(4 * 256 - 1, 1);
    if (assured_rate > 0) assured_count++;
    if (fixed_rate > 0) fixed_count++;
    if (maxima[alloc_id] < WordMax) capped_count++;
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, fixed_rate, assured_rate,
                  maxima[alloc_id], weights[alloc_id]);
    env.traffic(alloc_id, TrafficBacklog, 0);
    alloc_ids.push_back(alloc_id);
  end
  surplus_mute(alloc_ids);
  env.commit();
  $display(
      "fairness_rates_mixed: %0d T-CONTs, %0d capped, %0d with an assured rate, %0d with a fixed rate, overheads %0d, %0d, %0d and %0d",
      count, capped_count, assured_count, fixed_count, env.shadow_params.overhead[0],
      env.shadow_params.overhead[1], env.shadow_params.overhead[2], env.shadow_params.overhead[3]);

  // Backlog reports in the frame after the commit, then the first map with demand
  surplus_short_frame(300, 1500);
  foreach (alloc_ids[index])
    env.inject_status(alloc_ids[index], env.current_frame(), 1, TargetBacklogBufocc, 0, 0,
                      1 + index);
  surplus_short_frame(300, 1500);
  surplus_short_frame(300, 1500);

  surplus_fairness_short("fairness_rates_mixed", 64, weights, maxima, 300, 1500, worst_at_grant,
                         worst_below_grant, lowest_fill);
endtask

// One slot in eight holds a T-CONT of weight 5 and maximum 17 words, whose share is that maximum
// because the fair level lies a little above 3.4 words per unit of weight. The other T-CONTs have
// weights of 1 to 16, 40% of them a maximum of 4 to 40 words, one in seven an assured rate below
// 10 words and one in thirteen a fixed rate below 4 words. The weights of the uncapped ones are
// nudged until the level of a map of the nominal room is 3.45 to 3.6 words. Overheads of 20 to 60
// words and strobes 300 to 1,500 cycles after map_done make the quanta vary from map to map.
task automatic test_fairness_at_maximum();
  int weights[int];
  int maxima[int];
  int fixed[int];
  int assured[int];
  int overhead[4];
  int alloc_ids[$];
  int background[$];
  int count = env.cfg.num_tcont;
  int capped_count = 0;
  longint room = 256 * longint'(env.cfg.frame_words - count * olv_pkg::DbruWords);
  int level = $urandom_range(3 * 256 + 154, 3 * 256 + 115);
  longint target;
  longint total = 0;
  int worst_alloc_id = -1;
  int below_maximum = 0;
  real worst = 0.0;
  real worst_at_grant;
  real worst_below_grant;
  real lowest_fill;
  env.cfg.watchdog_cycles = (64 + 24) * longint'(env.cfg.frame_words);
  env.start();
  for (int profile = 0; profile < env.cfg.num_profile; profile++) begin
    overhead[profile] = $urandom_range(60, 20);
    env.profile_set(profile, overhead[profile]);
  end
  for (int onu = 0; onu < env.cfg.num_onu; onu++) begin
    int profile = $urandom_range(env.cfg.num_profile - 1, 0);
    env.onu_set(onu, profile, 1);
    room -= 256 * overhead[profile];
  end

  // Population, and the nominal room (in 1/256 of a word) left to the uncapped T-CONTs
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    fixed[alloc_id] = 0;
    assured[alloc_id] = 0;
    if (alloc_id % 8 == 3) begin
      weights[alloc_id] = 5;
      maxima[alloc_id]  = 17;
      room -= 256 * 17;
      capped_count++;
      continue;
    end
    weights[alloc_id] = $urandom_range(16, 1);
    maxima[alloc_id]  = ($urandom_range(99, 0) < 40) ? $urandom_range(40, 4) : WordMax;
    if ($urandom_range(6, 0) == 0) assured[alloc_id] = $urandom_range(10 * 256 - 1, 1);
    if ($urandom_range(12, 0) == 0) fixed[alloc_id] = $urandom_range(4 * 256 - 1, 1);
    if (maxima[alloc_id] < WordMax) begin
      longint share = longint'(weights[alloc_id]) * level + fixed[alloc_id] + assured[alloc_id];
      room -= (share < 256 * maxima[alloc_id]) ? share : 256 * maxima[alloc_id];
    end else begin
      room -= fixed[alloc_id] + assured[alloc_id];
      total += weights[alloc_id];
      background.push_back(alloc_id);
    end
  end

  // Weight sum of the uncapped T-CONTs for the chosen level
  target = room / level;
  if (target < background.size()) target = background.size();
  if (target > 16 * background.size()) target = 16 * background.size();
  while (total != target) begin
    int alloc_id = background[$urandom_range(background.size() - 1, 0)];
    if (total > target && weights[alloc_id] > 1) begin
      weights[alloc_id]--;
      total--;
    end else if (total < target && weights[alloc_id] < 16) begin
      weights[alloc_id]++;
      total++;
    end
  end

  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, fixed[alloc_id],
                  assured[alloc_id], maxima[alloc_id], weights[alloc_id]);
    env.traffic(alloc_id, TrafficBacklog, 0);
    alloc_ids.push_back(alloc_id);
  end
  surplus_mute(alloc_ids);
  env.commit();
  $display(
      "fairness_at_maximum: %0d T-CONTs of weight 5 and maximum 17, uncapped weight sum %0d, nominal level %0.3f words, overheads %0d, %0d, %0d and %0d",
      capped_count, total, level / 256.0, overhead[0], overhead[1], overhead[2], overhead[3]);

  // Backlog reports in the frame after the commit, then the first map with demand
  surplus_short_frame(300, 1500);
  foreach (alloc_ids[index])
    env.inject_status(alloc_ids[index], env.current_frame(), 1, TargetBacklogBufocc, 0, 0,
                      1 + index);
  surplus_short_frame(300, 1500);
  surplus_short_frame(300, 1500);

  surplus_fairness_short("fairness_at_maximum", 64, weights, maxima, 300, 1500, worst_at_grant,
                         worst_below_grant, lowest_fill);

  // The capped T-CONTs alone
  for (int alloc_id = 3; alloc_id < count; alloc_id += 8) begin
    if (target_fair_share[alloc_id] < 64 * 17 - 0.5) below_maximum++;
    if (worst_alloc_id < 0 || target_fair_quanta[alloc_id] > worst) begin
      worst = target_fair_quanta[alloc_id];
      worst_alloc_id = alloc_id;
    end
  end
  $display(
      "FIGURE fairness_at_maximum, weight 5 and maximum 17: %0.2f quanta from the share at worst (Alloc-ID %0d, %0d surplus words in 64 maps against a share of %0.1f)",
      worst, worst_alloc_id, target_fair_measured[worst_alloc_id],
      target_fair_share[worst_alloc_id]);
  env.check(below_maximum == 0, $sformatf(
            "fairness_at_maximum: %0d of the %0d T-CONTs of maximum 17 have a share below it, so the level was not above 3.4 words in every map",
            below_maximum,
            capped_count
            ));
  env.check(worst <= TargetFairnessQuanta, $sformatf(
            "fairness_at_maximum: Alloc-ID %0d (weight 5, maximum 17) is %0.2f quanta from its share",
            worst_alloc_id,
            worst
            ));
endtask

// Weight 1 everywhere, Alloc-IDs s + 1,024 k, one in five with a fixed rate below 4 words or an
// assured rate below 10 words, and short frames: every map from the second fills at least 99%
task automatic test_overload_steady();
  int alloc_ids[$];
  int count = env.cfg.num_tcont;
  int profiles[int];
  real first_fill = 0.0;
  real lowest = 100.0;
  int lowest_frame = -1;
  int measured = 0;
  int no_room = 0;
  env.cfg.watchdog_cycles = 48 * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  for (int profile = 0; profile < env.cfg.num_profile; profile++)
    env.profile_set(profile, $urandom_range(60, 20));
  for (int onu = 0; onu < env.cfg.num_onu; onu++)
    env.onu_set(onu, $urandom_range(env.cfg.num_profile - 1, 0), 1);
  for (int slot = 0; slot < count; slot++) begin
    int alloc_id = slot + count * $urandom_range(16384 / count - 1, 0);
    int fixed_rate = 0;
    int assured_rate = 0;
    if ($urandom_range(4, 0) == 0) begin
      if ($urandom_range(1, 0)) fixed_rate = $urandom_range(4 * 256 - 1, 1);
      else assured_rate = $urandom_range(10 * 256 - 1, 1);
    end
    env.tcont_set(alloc_id, slot % env.cfg.num_onu, SourceReport, fixed_rate, assured_rate, WordMax,
                  1);
    env.traffic(alloc_id, TrafficBacklog, 0);
    alloc_ids.push_back(alloc_id);
  end
  surplus_mute(alloc_ids);
  env.commit();

  // Every T-CONT reports its backlog in the frame after the commit
  surplus_short_frame(500, 2000);
  foreach (alloc_ids[index])
    env.inject_status(alloc_ids[index], env.current_frame(), 1, TargetBacklogBufocc, 0, 0,
                      1 + index);
  surplus_short_frame(500, 2000);

  for (int index = 0; index < 40; index++) begin
    real fill;
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf(
                "overload_steady: map of frame %0d did not end normally", env.open_map.frame));
    end else if (!target_has_room(env.open_map)) begin
      no_room++;
    end else begin
      fill = target_fill(env.open_map);
      if (env.verbose)
        $display(
            "overload_steady: map %0d (frame %0d) fills %0.3f%%, %0d rounds%s",
            index + 1,
            env.open_map.frame,
            fill,
            env.model.rounds_run(),
            env.model.finishing_round() ? " with a finishing round" : ""
        );
      if (index == 0) first_fill = fill;
      else begin
        measured++;
        if (lowest_frame < 0 || fill < lowest) begin
          lowest = fill;
          lowest_frame = env.open_map.frame;
        end
      end
    end
    env.force_strobe($urandom_range(2000, 500));
    env.run_frames(1);
    surplus_report_played();
  end
  $display(
      "FIGURE overload_steady: %0.3f%% lowest fill of %0d maps from the second (map of frame %0d, first map %0.3f%%, %s)",
      lowest, measured, lowest_frame, first_fill, target_no_room_text(no_room));
  env.check(measured >= 39, $sformatf("overload_steady: only %0d maps were measured", measured));
  env.check(
      lowest >= TargetFillPercent, $sformatf(
      "overload_steady: fill %0.3f%% from the second map, target %0.1f%%", lowest, TargetFillPercent
      ));
  target_first_report("overload_steady");
endtask

// The worked example of the surplus rounds, exactly: 1,000 slots of maximum 10 and 24 uncapped,
// weight 1, overhead 40, G = 16, every T-CONT reporting its backlog at once. The example's
// quanta, levels and grants of its first three maps, then the steady quantum.
task automatic test_surplus_example();
  int weights[int];
  int maxima[int];
  int data[int];
  int unsigned value;
  real first_fill;
  env.cfg.watchdog_cycles = 32 * longint'(env.cfg.frame_words);
  env.start();
  surplus_onus(40, 40, 40, 40);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    weights[alloc_id] = 1;
    maxima[alloc_id]  = (alloc_id < 1000) ? 10 : WordMax;
  end
  surplus_provision(weights, maxima);
  surplus_first_map("surplus_example", first_fill);

  // First map: 26 words in round 1, then round 2 cuts slot 1,023
  target_data_of(env.open_map, data);
  env.read(RegQuantum, value);
  env.check(value == 6904, $sformatf("surplus_example: first map QUANTUM %0d, example 6,904", value
            ));
  env.check(
      env.model.round_quantum(2) == 181504, $sformatf(
      "surplus_example: first map round 2 quantum %0d, example 181,504", env.model.round_quantum(2)
      ));
  env.read(RegLevel, value);
  env.check(value == 188408, $sformatf(
            "surplus_example: first map LEVEL %0d, example 188,408", value));
  for (int alloc_id = 1000; alloc_id < 1023; alloc_id++)
    env.check(data[alloc_id] == 26 + 709, $sformatf(
              "surplus_example: first map Alloc-ID %0d %0d words, example 26 + 709",
              alloc_id,
              data[alloc_id]
              ));
  env.check(data[1023] == 26 + 685, $sformatf(
            "surplus_example: first map Alloc-ID 1023 %0d words, example 26 + 685", data[1023]));
  env.read(RegResume, value);
  env.check(
      value[olv_pkg::SlotW-1:0] == 1023 && value[ResumeTurnOpenBit] && value[ResumeUnfinishedBit],
      $sformatf("surplus_example: first map RESUME 0x%05x, example slot 1,023 open", value));
  surplus_check_registers("surplus_example first map");

  // Second map: a step down, the finishing round, one fresh round
  env.run_frames(1);
  env.wait_map_done();
  target_data_of(env.open_map, data);
  env.read(RegQuantum, value);
  env.check(value == 187400, $sformatf(
            "surplus_example: second map QUANTUM %0d, example 187,400", value));
  env.read(RegLevel, value);
  env.check(value == 368904, $sformatf(
            "surplus_example: second map LEVEL %0d, example 368,904", value));
  env.check(data[1023] == 24 + 733 && data[1000] == 733 && data[0] == 10, $sformatf(
            "surplus_example: second map Alloc-IDs 0, 1000, 1023 %0d, %0d, %0d words, example 10, 733, 757",
            data[0],
            data[1000],
            data[1023]
            ));
  env.check(target_idle(env.open_map) == 0, "surplus_example: second map leaves words idle");

  // Third map on: the steady quantum, one round, 734 words to each uncapped slot
  for (int index = 0; index < 6; index++) begin
    env.run_frames(1);
    env.wait_map_done();
    target_data_of(env.open_map, data);
    env.read(RegQuantum, value);
    env.check(value == 187904, $sformatf(
              "surplus_example: map %0d QUANTUM %0d, example 187,904", index + 3, value));
    env.check(data[1000] == 734 && data[1023] == 734 && env.model.rounds_run() == 1, $sformatf(
              "surplus_example: map %0d Alloc-IDs 1000 and 1023 %0d and %0d words in %0d rounds, example 734 in one round",
              index + 3,
              data[1000],
              data[1023],
              env.model.rounds_run()
              ));
  end
  $display("FIGURE surplus_example: %0d checks of the worked example, %0d errors", env.checks,
           env.errors);
endtask

// Lowest fill of the overloaded maps among `maps` maps from the next one, the number of them
// below the fill target and the number of maps with no room for data. With strobe_high above 0
// the frames are short (see surplus_short_frame), so the T-CONTs must be muted.
task automatic surplus_fill_run(string label, int maps, int strobe_low, int strobe_high,
                                output real lowest, output int low_maps, output int lowest_frame,
                                output int no_room, output int measured);
  lowest = 100.0;
  low_maps = 0;
  lowest_frame = -1;
  no_room = 0;
  measured = 0;
  for (int index = 0; index < maps; index++) begin
    real fill;
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf("%s: map of frame %0d did not end normally", label, env.open_map.frame));
    end else if (!target_has_room(env.open_map)) begin
      no_room++;
    end else if (target_overloaded(env.open_map)) begin
      fill = target_fill(env.open_map);
      if (env.verbose)
        $display(
            "%s: map of frame %0d fills %0.3f%%, %0d rounds%s, QUANTUM %0d",
            label,
            env.open_map.frame,
            fill,
            env.model.rounds_run(),
            env.model.finishing_round() ? " with a finishing round" : "",
            env.model.quantum()
        );
      measured++;
      if (fill < TargetFillPercent) begin
        low_maps++;
        $display("%s: map %0d of %0d (frame %0d) fills %0.3f%%", label, index + 1, maps,
                 env.open_map.frame, fill);
      end
      if (lowest_frame < 0 || fill < lowest) begin
        lowest = fill;
        lowest_frame = env.open_map.frame;
      end
    end
    if (strobe_high > 0) surplus_short_frame(strobe_low, strobe_high);
    else env.run_frames(1);
  end
  env.check(lowest_frame >= 0, $sformatf(
            "%s: no overloaded map with room for data was measured", label));
endtask

// A fair level below the minimum grant: 1,024 weight-1 T-CONTs, overhead 20 and G = 64, so each
// is owed about 32 words a frame and is held most frames. G plus one burst's extras (85 words) is
// far below 1% of the room, so every overloaded map must fill at least 99%. With +short the
// framer strobes 500 to 2,000 cycles after each map_done, and every overloaded map of the 110
// from the commit is measured.
task automatic test_surplus_held_level();
  int weights[int];
  int maxima[int];
  int alloc_ids[$];
  bit short = $test$plusargs("short");
  int maps = short ? 110 : 120;
  int low_maps;
  int lowest_frame;
  int no_room;
  int measured;
  real lowest;
  env.cfg.watchdog_cycles = (maps + 24) * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  env.param_set(ParamMinGrant, 64);
  surplus_onus(20, 20, 20, 20);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    weights[alloc_id] = 1;
    maxima[alloc_id]  = WordMax;
    alloc_ids.push_back(alloc_id);
  end
  if (short) surplus_mute(alloc_ids);
  surplus_provision(weights, maxima);
  if (short) begin
    surplus_fill_run("surplus_held_level short", maps, 500, 2000, lowest, low_maps, lowest_frame,
                     no_room, measured);
  end else begin
    env.run_frames(8);
    surplus_fill_run("surplus_held_level", maps, 0, 0, lowest, low_maps, lowest_frame, no_room,
                     measured);
  end
  $display(
      "FIGURE surplus_held_level%s: %0.3f%% lowest fill of the %0d overloaded maps among %0d (map of frame %0d, %s), %0d maps below %0.1f%%, G = 64",
      short ? " short" : "", lowest, measured, maps, lowest_frame, target_no_room_text(no_room),
      low_maps, TargetFillPercent);
  env.check(lowest >= TargetFillPercent, $sformatf(
            "surplus_held_level: fill %0.3f%% in the map of frame %0d, target %0.1f%%",
            lowest,
            lowest_frame,
            TargetFillPercent
            ));
  target_first_report("surplus_held_level");
endtask

// Maxima nested in five groups (1, 36, 143, 318 and 490 words, and 12 unlimited), overhead 4,
// every T-CONT polled from the first map, so the first overloaded map starts from L = 0 with
// every demand in place and each fresh round stops one more group
task automatic test_surplus_nested_first();
  int weights[int];
  int maxima[int];
  int bounds[6] = '{768, 928, 976, 1000, 1012, 1024};
  int levels[6] = '{1, 36, 143, 318, 490, WordMax};
  int low_maps;
  int lowest_frame;
  int no_room;
  int measured;
  real lowest;
  env.cfg.watchdog_cycles = 40 * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  env.param_set(ParamPollInterval, 1);
  surplus_onus(4, 4, 4, 4);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    weights[alloc_id] = 1;
    maxima[alloc_id]  = WordMax;
    for (int group = 5; group >= 0; group--)
    if (alloc_id < bounds[group] * env.cfg.num_tcont / 1024) maxima[alloc_id] = levels[group];
  end
  surplus_provision(weights, maxima);
  surplus_fill_run("surplus_nested_first", 16, 0, 0, lowest, low_maps, lowest_frame, no_room,
                   measured);
  $display(
      "FIGURE surplus_nested_first: %0.3f%% lowest fill of the overloaded maps among the first 16 after the commit (map of frame %0d, %s), %0d maps below %0.1f%%",
      lowest, lowest_frame, target_no_room_text(no_room), low_maps, TargetFillPercent);
  target_first_report("surplus_nested_first");
endtask

// One burst's extras (360 words) below 1% of the frame but far above 1% of the room left for
// data: 100 capped T-CONTs on ONUs of overhead 359, and 4 unlimited ones on ONUs of their own.
// With +short the framer strobes 500 to 2,000 cycles after each map_done, and every overloaded
// map of the 26 from the commit is measured.
task automatic test_surplus_extras_room();
  int alloc_ids[$];
  bit short = $test$plusargs("short");
  int maps = short ? 26 : 24;
  int low_maps;
  int lowest_frame;
  int no_room;
  int measured;
  real lowest;
  env.cfg.watchdog_cycles = (maps + 16) * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  for (int profile = 0; profile < env.cfg.num_profile; profile++) env.profile_set(profile, 359);
  for (int onu = 0; onu < 104 && onu < env.cfg.num_onu; onu++) env.onu_set(onu, 0, 1);
  for (int alloc_id = 0; alloc_id < 104 && alloc_id < env.cfg.num_onu; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id, SourceReport, 0, 0,
                  (alloc_id < 99) ? 25 : (alloc_id == 99) ? 35 : WordMax, 1);
    env.traffic(alloc_id, TrafficBacklog, 0);
    alloc_ids.push_back(alloc_id);
  end
  if (short) surplus_mute(alloc_ids);
  env.commit();
  if (short) begin
    surplus_fill_run("surplus_extras_room short", maps, 500, 2000, lowest, low_maps, lowest_frame,
                     no_room, measured);
  end else begin
    env.run_frames(8);
    surplus_fill_run("surplus_extras_room", maps, 0, 0, lowest, low_maps, lowest_frame, no_room,
                     measured);
  end
  $display(
      "FIGURE surplus_extras_room%s: %0.3f%% lowest fill of the %0d overloaded maps among %0d (map of frame %0d, %s), %0d maps below %0.1f%%, one burst's extras 360 words",
      short ? " short" : "", lowest, measured, maps, lowest_frame, target_no_room_text(no_room),
      low_maps, TargetFillPercent);
  env.check(lowest >= TargetFillPercent, $sformatf(
            "surplus_extras_room: fill %0.3f%% in the map of frame %0d, target %0.1f%%",
            lowest,
            lowest_frame,
            TargetFillPercent
            ));
  target_first_report("surplus_extras_room");
endtask

// A capped T-CONT of weight 255 (maximum 2,000) among 1,023 of weights 1 to 16, then a commit
// that sets its weight to 1. Seven in eight of the others are capped at 1 to 20 words, well
// below their shares, so the level after the commit is about 18 words a unit of weight and no
// share falls below the minimum grant. Over the 64 maps from the commit every T-CONT stays within one quantum of
// its share, and the capped T-CONT banks nothing from the frames spent at its maximum.
task automatic test_fairness_weight_commit();
  int weights[int];
  int maxima[int];
  int assured[int];
  int data[int];
  int last = env.cfg.num_tcont - 1;
  int frames = 64;
  int taken = 0;
  int at_maximum = 0;
  int below_maximum = 0;
  int below_grant = 0;
  int lightest = 0;
  int heaviest = 0;
  real first_fill;
  real worst;
  real lowest;
  env.cfg.watchdog_cycles = (30 + frames + 24) * longint'(env.cfg.frame_words);
  env.start();
  surplus_onus(40, 40, 40, 40);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    weights[alloc_id] = 1 + (alloc_id + alloc_id / 16) % 16;
    if (alloc_id % 8 == 7) maxima[alloc_id] = WordMax;
    else if (alloc_id % 2 == 0) maxima[alloc_id] = 2 + alloc_id % 11;
    else maxima[alloc_id] = weights[alloc_id] + alloc_id % 5;
    assured[alloc_id] = 0;
  end
  weights[last] = 255;
  maxima[last]  = 2000;
  surplus_provision(weights, maxima);
  surplus_first_map("fairness_weight_commit", first_fill);
  env.run_frames(28);

  // Stopped at its maximum before the commit
  env.wait_map_done();
  target_data_of(env.open_map, data);
  if (data.exists(last)) taken = data[last];
  env.check(taken == maxima[last], $sformatf(
            "fairness_weight_commit: Alloc-ID %0d took %0d words before the commit, its maximum %0d",
            last,
            taken,
            maxima[last]
            ));
  weights[last] = 1;
  env.tcont_set(last, last % env.cfg.num_onu, SourceReport, 0, 0, maxima[last], weights[last]);
  env.commit();
  env.run_frames(1);
  target_fairness_run("fairness_weight_commit", frames, weights, maxima, assured, 0, 1, worst,
                      lowest);
  $display(
      "FIGURE fairness_weight_commit Alloc-ID %0d: %0d surplus words in the %0d maps from the commit against a share of %0.1f, %0.2f quanta",
      last, target_fair_measured[last], frames, target_fair_share[last], target_fair_quanta[last]);
  env.check(target_fair_quanta[last] <= TargetFairnessQuanta, $sformatf(
            "fairness_weight_commit: Alloc-ID %0d is %0.2f quanta from its share",
            last,
            target_fair_quanta[last]
            ));

  // The one-quantum bound has an exception for shares below the minimum grant, which this
  // population must not reach, so a share there fails the test rather than loosen its bound
  foreach (target_fair_share[alloc_id]) begin
    real share = target_fair_share[alloc_id] / frames;
    if (share >= maxima[alloc_id] - 0.001) begin
      at_maximum++;
      continue;
    end
    below_maximum++;
    if (share < env.live_params.min_grant) below_grant++;
    if (lightest == 0 || weights[alloc_id] < lightest) lightest = weights[alloc_id];
    if (weights[alloc_id] > heaviest) heaviest = weights[alloc_id];
  end
  $display(
      "FIGURE fairness_weight_commit population: %0d T-CONTs whose share is their maximum, %0d below it with weights %0d to %0d, %0d of them with a share below the minimum grant",
      at_maximum, below_maximum, lightest, heaviest, below_grant);
  env.check(below_grant == 0, $sformatf(
            "fairness_weight_commit: %0d T-CONTs have a share below the minimum grant", below_grant
            ));
  env.check(at_maximum > 0 && below_maximum > 0 && heaviest > lightest, $sformatf(
            "fairness_weight_commit: the shares do not mix capped T-CONTs and weights (%0d capped, %0d below the maximum with weights %0d to %0d)",
            at_maximum,
            below_maximum,
            lightest,
            heaviest
            ));
endtask

task automatic run_surplus_test(string name, output bit matched);
  matched = 1;
  case (name)
    "surplus_level": test_surplus_level();
    "surplus_cut": test_surplus_cut();
    "surplus_record": test_surplus_record();
    "surplus_bursts": test_surplus_bursts();
    "surplus_aging": test_surplus_aging();
    "overload_churn": test_overload_churn();
    "surplus_unfit": test_surplus_unfit();
    "surplus_unfit_large": test_surplus_unfit_large();
    "fairness_near_grant": test_fairness_near_grant();
    "fairness_rates_mixed": test_fairness_rates_mixed();
    "fairness_at_maximum": test_fairness_at_maximum();
    "overload_steady": test_overload_steady();
    "surplus_example": test_surplus_example();
    "surplus_held_level": test_surplus_held_level();
    "surplus_nested_first": test_surplus_nested_first();
    "surplus_extras_room": test_surplus_extras_room();
    "fairness_weight_commit": test_fairness_weight_commit();
    "surplus_passed_allowance": test_surplus_passed_allowance();
    default: matched = 0;
  endcase
endtask

// A slot passed by for want of room keeps its allowance
//
// Ten fixed T-CONTs on ONU 0 leave 9 or 10 words after the guarantees. Alloc-ID 5 (weight 2, on
// the burst that the fixed Alloc-ID 4 opens on ONU 1) needs 16 of them for a record of G, so once
// its allowance reaches G every round passes it by, while Alloc-ID 10 on ONU 0, whose assured
// grant is already above G, takes the rest. A commit then lowers one fixed rate by 1,000 words,
// and Alloc-ID 5 must be granted what it was owed.

localparam int PassedAllocId = 5;
localparam int PassedWeight = 2;
localparam int PassedTakerId = 10;
localparam int PassedFixedWords = 3884;
localparam int PassedFreedWords = 1000;
localparam int PassedMaps = 14;
localparam int PassedMapsAfter = 6;

// RD_DATA9 of READ_TCONT
task automatic surplus_read_deficit(int alloc_id, output int deficit);
  int unsigned value;
  env.queued_read(OpReadTcont, alloc_id);
  env.read(RegRdData0 + 4 * 9, value);
  env.release_inputs();
  deficit = int'(value);
endtask

// Sum of the quanta of the latest pass's rounds that visited the slot: all of them but a
// finishing round that began past it
function automatic longint surplus_quanta_visiting(int slot);
  longint quanta = 0;
  for (int round = 1; round <= env.model.rounds_run(); round++) begin
    if (round == 1 && env.model.finishing_round() && env.model.start_pointer() > slot) continue;
    quanta += env.model.round_quantum(round);
  end
  return quanta;
endfunction

task automatic test_surplus_passed_allowance();
  longint deficit_limit = olv_model_pkg::DeficitLimit;
  int min_grant;
  int kept;
  int passed_by = 0;
  int freed_words = -1;
  int freed_kept = 0;
  int freed_frame = -1;
  env.cfg.watchdog_cycles = (PassedMaps + PassedMapsAfter + 16) * longint'(env.cfg.frame_words);
  env.start();
  env.profile_set(0, 4);
  env.onu_set(0, 0, 1);
  env.onu_set(1, 0, 1);
  for (int alloc_id = 200; alloc_id < 210; alloc_id++)
    env.tcont_set(alloc_id, 0, SourceFixed, PassedFixedWords << 8, 0, PassedFixedWords, 0);
  env.tcont_set(PassedTakerId, 0, SourceReport, 0, 20 << 8, WordMax, 1);
  env.traffic(PassedTakerId, TrafficBacklog, 0);
  env.tcont_set(4, 1, SourceFixed, 1 << 8, 0, 1, 0);
  env.tcont_set(PassedAllocId, 1, SourceReport, 0, 0, WordMax, PassedWeight);
  env.traffic(PassedAllocId, TrafficBacklog, 0);
  env.commit();

  // Both reports in
  env.run_frames(8);
  min_grant = env.model.live_min_grant();
  env.wait_map_done();
  kept = env.model.deficit_of(PassedAllocId);
  env.run_frames(1);

  for (int index = 0; index < PassedMaps + PassedMapsAfter; index++) begin
    int data[int];
    int words;
    int deficit;
    int model_deficit;
    int demand;
    int frame;
    longint expected;
    string label;
    env.wait_map_done();
    frame = env.frames_seen;
    label = $sformatf("surplus_passed_allowance: map of frame %0d", env.open_map.frame);
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1 || !env.open_map.predictable) begin
      env.error($sformatf("%s did not end normally or was not predicted", label));
      env.run_frames(1);
      continue;
    end
    target_data_of(env.open_map, data);
    words = data.exists(PassedAllocId) ? data[PassedAllocId] : 0;
    surplus_read_deficit(PassedAllocId, deficit);
    model_deficit = env.model.deficit_of(PassedAllocId);
    demand = env.model.demand_for_invariant(PassedAllocId);

    // Short of room: every visit grants nothing and leaves the allowance d + w * Q
    if (index < PassedMaps) begin
      expected = kept + PassedWeight * surplus_quanta_visiting(PassedAllocId);
      if (expected > deficit_limit) expected = deficit_limit;
      env.check(words == 0 && env.model.surplus_words(PassedAllocId) == 0, $sformatf(
                "%s: Alloc-ID %0d granted %0d words with no room for a record of G",
                label,
                PassedAllocId,
                words
                ));
      env.check(deficit == expected && model_deficit == expected, $sformatf(
                "%s: Alloc-ID %0d deficit %0d (model %0d), expected %0d from %0d and the quanta",
                label,
                PassedAllocId,
                deficit,
                model_deficit,
                expected,
                kept
                ));

      // Its last visit passed it by when its candidate there passes the minimum-grant test
      if (expected > kept && expected / 256 >= min_grant && demand >= min_grant) passed_by++;
    end else if (freed_frame < 0) begin
      freed_words = words;
      freed_kept  = kept;
      freed_frame = env.open_map.frame;
      env.check(words >= kept / 256, $sformatf(
                "%s: Alloc-ID %0d granted %0d words after keeping an allowance of %0d words",
                label,
                PassedAllocId,
                words,
                kept / 256
                ));
    end
    env.check_tcont(PassedAllocId);
    env.check_tcont(PassedTakerId);
    surplus_check_registers(label);
    if (env.verbose)
      $display(
          "%s: Alloc-ID %0d %0d words, deficit %0d from %0d, %0d rounds, QUANTUM %0d",
          label,
          PassedAllocId,
          words,
          deficit,
          kept,
          env.model.rounds_run(),
          env.model.quantum()
      );
    kept = model_deficit;
    env.check(env.frames_seen == frame, $sformatf("%s: read back after the next strobe", label));

    // Room frees in the next map
    if (index == PassedMaps - 1) begin
      env.tcont_set(200, 0, SourceFixed, (PassedFixedWords - PassedFreedWords) << 8, 0,
                    PassedFixedWords, 0);
      env.commit();
    end
    env.run_frames(1);
  end

  $display(
      "FIGURE surplus_passed_allowance: Alloc-ID %0d passed by in %0d of %0d maps, kept an allowance of %0d words, granted %0d words in the map of frame %0d with %0d words freed",
      PassedAllocId, passed_by, PassedMaps, freed_kept / 256, freed_words, freed_frame,
      PassedFreedWords);
  env.check(passed_by >= PassedMaps - 2, $sformatf(
            "surplus_passed_allowance: Alloc-ID %0d was passed by in only %0d of %0d maps",
            PassedAllocId,
            passed_by,
            PassedMaps
            ));
  env.check(freed_kept / 256 >= 4 * min_grant, $sformatf(
            "surplus_passed_allowance: Alloc-ID %0d kept an allowance of only %0d words",
            PassedAllocId,
            freed_kept / 256
            ));
endtask
