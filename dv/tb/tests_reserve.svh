// Reserve held for an absorber at full size, included in module tb

localparam int ReserveWarmMaps = 16;
localparam int ReserveMaps = 24;
localparam int ReserveHeldMaps = 48;

// What the model's passes did with the reserve over a run
typedef struct {
  int held;
  int ended;
  int passed;
  int passes_passing;
  int whole_pass;
  int held_last;
  int held_last_kept;
} reserve_counts_t;

// Report-sourced and backlogged, or monitor-sourced and idle, on ONU alloc_id % num_onu
task automatic reserve_tcont(int alloc_id, int source, int assured_words, int max_words,
                             int weight);
  env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, source, 0, assured_words * 256, max_words,
                weight);
  if (source == SourceReport) env.traffic(alloc_id, TrafficBacklog, 0);
endtask

// How many capped T-CONTs from slot `first`, each on an ONU of its own, fill the frame, and the
// words they leave
function automatic int reserve_capped_count(int first, int words, int overhead[4], output int left);
  int count = 0;
  left = env.cfg.frame_words;
  while (first + count < env.cfg.num_onu - 8) begin
    int cost = words + olv_pkg::DbruWords + overhead[(first+count)%env.cfg.num_profile];
    if (cost > left) break;
    left -= cost;
    count++;
  end
  return count;
endfunction

// Whether the latest pass ran its last fresh round after an assured sweep that left at least the
// reserve
function automatic bit reserve_last_round_ran();
  int room;
  int weights;
  int extras;
  longint deficits;
  longint words;
  int short_weight;
  int level_extras;
  env.model.level_sums(room, weights, extras, deficits, words, short_weight, level_extras);
  return room >= env.model.reserve() &&
      env.model.rounds_run() - int'(env.model.finishing_round()) >= env.model.max_rounds;
endfunction

// Maps from the next one: each is compared with the model by the environment. Here the fill of
// the overloaded ones is measured and the model's hold, ended holds and slots passed by to keep
// the reserve are counted.
task automatic reserve_run(string label, int maps, output real lowest, output int lowest_frame,
                           output int low_maps, output int measured,
                           output reserve_counts_t counts);
  lowest = 100.0;
  lowest_frame = -1;
  low_maps = 0;
  measured = 0;
  counts = '{default: 0};
  for (int index = 0; index < maps; index++) begin
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf("%s: map of frame %0d did not end normally", label, env.open_map.frame));
    end else if (target_overloaded(env.open_map)) begin
      real fill = target_fill(env.open_map);
      measured++;
      if (fill < TargetFillPercent) low_maps++;
      if (lowest_frame < 0 || fill < lowest) begin
        lowest = fill;
        lowest_frame = env.open_map.frame;
      end
    end
    if (env.model.reserve_held()) counts.held++;
    if (env.model.reserve_hold_ended()) counts.ended++;
    if (env.model.reserve_held() && !env.model.reserve_hold_ended()) counts.whole_pass++;
    if (env.model.reserve_passed_count() > 0) counts.passes_passing++;
    counts.passed += env.model.reserve_passed_count();

    // Holds that reached the last fresh round with room for the reserve
    if (env.model.reserve_held() && reserve_last_round_ran()) begin
      counts.held_last++;
      if (!env.model.reserve_hold_ended()) counts.held_last_kept++;
    end
    if (env.verbose)
      $display(
          "%s: map of frame %0d, hold %b, ended %b, %0d passed by for the reserve",
          label,
          env.open_map.frame,
          env.model.reserve_held(),
          env.model.reserve_hold_ended(),
          env.model.reserve_passed_count()
      );
    env.run_frames(1);
  end
  env.check(lowest_frame >= 0, $sformatf("%s: no overloaded map was measured", label));
endtask

// Populations
//
// late: capped T-CONTs on bursts of their own fill the frame ahead of four unlimited ones, with
// overheads and G by variant.
// early: the same with the unlimited ones in the first slots. With +open the first of them has an
// assured rate, so its burst opens in the assured sweep and no pass holds the reserve.
// shared: the unlimited ones last, the first on the ONU of an earlier capped T-CONT with an
// assured rate, whose burst is open after the assured sweep.
// shared_later: as shared, but the T-CONT with the assured rate lies after the absorber on its
// ONU.
// held: G = 600, 255 capped T-CONTs of weight 8 and one unlimited absorber of weight 1, which is
// often held below half a record of G until late in the pass.
// probe: late, with monitor-sourced T-CONTs due for a probe between the capped and the unlimited
// ones.
// none: late with the unlimited ones capped one word below the reserve less their own extras, so
// that none of them is an absorber.
task automatic test_surplus_reserve();
  string population = "late";
  int variant = 0;
  bit open = $test$plusargs("open");
  int overheads[3][4] = '{'{359, 359, 359, 359}, '{200, 320, 260, 359}, '{120, 150, 180, 90}};
  int grants[3] = '{16, 32, 64};
  int capped_words[3] = '{25, 40, 70};
  int overhead[4];
  int min_grant;
  int capped;
  int reserve;
  int count;
  int left;
  int maps;
  int first_absorber;
  bit fill_bound = 1;
  string label;
  real lowest;
  int lowest_frame;
  int low_maps;
  int measured;
  reserve_counts_t counts;

  void'($value$plusargs("population=%s", population));
  void'($value$plusargs("variant=%d", variant));
  variant = variant % 3;
  label = $sformatf("surplus_reserve %s%s", population, open ? " open" : "");
  overhead = overheads[variant];
  min_grant = grants[variant];
  capped = capped_words[variant];
  if (population == "held") begin
    overhead  = '{40, 40, 40, 40};
    min_grant = 600;
  end
  reserve = 0;
  foreach (overhead[profile]) if (overhead[profile] > reserve) reserve = overhead[profile];
  reserve += min_grant + olv_pkg::PloamWords + olv_pkg::DbruWords;
  maps = (population == "held") ? ReserveHeldMaps : ReserveMaps;
  env.cfg.watchdog_cycles = (maps + ReserveWarmMaps + 16) * longint'(env.cfg.frame_words);

  env.start();
  surplus_onus(overhead[0], overhead[1], overhead[2], overhead[3]);
  env.param_set(ParamMinGrant, min_grant);
  case (population)
    "late", "probe", "none": begin
      int monitors = (population == "probe") ? 4 : 0;
      count = reserve_capped_count(0, capped, overhead, left);
      for (int slot = 0; slot < count; slot++) reserve_tcont(slot, SourceReport, 0, capped, 1);
      for (int slot = count; slot < count + monitors; slot++)
      reserve_tcont(slot, SourceMonitor, 0, 2 * min_grant, 1);
      first_absorber = count + monitors;
      for (int slot = first_absorber; slot < first_absorber + 4; slot++) begin
        int profile = (slot % env.cfg.num_onu) % env.cfg.num_profile;
        int own_extras = overhead[profile] + olv_pkg::DbruWords;
        reserve_tcont(slot, SourceReport, 0,
                      (population == "none") ? reserve - 1 - own_extras : WordMax, 1);
      end
      if (population == "probe") env.param_set(ParamPollInterval, 2);
      if (population == "none") fill_bound = 0;
    end
    "early": begin
      first_absorber = 0;
      for (int slot = 0; slot < 4; slot++)
      reserve_tcont(slot, SourceReport, (open && slot == 0) ? 8 : 0, WordMax, 1);
      count = reserve_capped_count(4, capped, overhead, left);
      for (int slot = 4; slot < 4 + count; slot++) reserve_tcont(slot, SourceReport, 0, capped, 1);
    end
    "shared", "shared_later": begin
      int sibling;
      count = reserve_capped_count(0, capped, overhead, left);
      first_absorber = count + 4;
      sibling = first_absorber + env.cfg.num_onu;
      if (population == "shared") begin
        sibling = first_absorber;
        first_absorber += env.cfg.num_onu;
      end
      for (int slot = 0; slot < count; slot++) reserve_tcont(slot, SourceReport, 0, capped, 1);
      reserve_tcont(sibling, SourceReport, 8, capped, 1);
      for (int slot = first_absorber; slot < first_absorber + 4; slot++)
      reserve_tcont(slot, SourceReport, 0, WordMax, 1);
      $display("%s: Alloc-ID %0d with an assured rate on the ONU of Alloc-ID %0d", label, sibling,
               first_absorber);
    end
    "held": begin
      count = env.cfg.num_onu - 1;
      first_absorber = count;
      for (int slot = 0; slot < count; slot++) reserve_tcont(slot, SourceReport, 0, min_grant, 8);
      reserve_tcont(count, SourceReport, 0, WordMax, 1);
      fill_bound = 0;
    end
    default: $fatal(1, "surplus_reserve: unknown population %s", population);
  endcase
  env.commit();
  $display(
      "%s: overheads %0d %0d %0d %0d, G = %0d, reserve %0d words, %0d capped T-CONTs of %0d words leaving %0d words, first absorber Alloc-ID %0d",
      label, overhead[0], overhead[1], overhead[2], overhead[3], min_grant, reserve, count,
      (population == "held") ? min_grant : capped, left, first_absorber);

  if (fill_bound) target_first_watch();
  while (env.commit_armed) env.run_frames(1);
  env.run_frames(ReserveWarmMaps);
  reserve_run(label, maps, lowest, lowest_frame, low_maps, measured, counts);
  $display(
      "FIGURE %s%s: %0.3f%% lowest fill of the %0d overloaded maps among %0d (map of frame %0d), %0d maps below %0.1f%%, G = %0d, reserve %0d words; hold in %0d passes, ended by an absorber's grant in %0d, kept the whole pass in %0d, reached the last fresh round in %0d, %0d visits passed by for the reserve in %0d passes",
      label, (population == "late") ? $sformatf(" variant %0d", variant) : "", lowest, measured,
      maps, lowest_frame, low_maps, TargetFillPercent, min_grant, reserve, counts.held,
      counts.ended, counts.whole_pass, counts.held_last, counts.passed, counts.passes_passing);
  if (fill_bound) begin
    env.check(lowest >= TargetFillPercent, $sformatf(
              "%s: fill %0.3f%% in the map of frame %0d, target %0.1f%%",
              label,
              lowest,
              lowest_frame,
              TargetFillPercent
              ));
    target_first_report(label);
  end

  // The population must reach the edge it is meant for
  case (population)
    "late": env.check(counts.held > 0, $sformatf("%s: no pass held the reserve", label));
    "probe":
    env.check(counts.passed > 0, $sformatf("%s: no slot was passed by for the reserve", label));
    "held": begin
      env.check(counts.held_last > 0 && counts.passed > 0, $sformatf(
                "%s: no hold reached the last fresh round while passing slots by", label));
      env.check(counts.held_last_kept == 0, $sformatf(
                "%s: %0d passes kept the hold through the last fresh round, whose quantum of G lets the absorber in",
                label, counts.held_last_kept));
    end
    "none", "shared":
    env.check(counts.held == 0, $sformatf(
              "%s: %0d passes held the reserve with no absorber left closed", label, counts.held));
    "early":
    if (open)
      env.check(counts.held == 0, $sformatf(
                "%s: %0d passes held the reserve with the absorber's burst open", label, counts.held
                ));
    default: ;
  endcase
endtask

task automatic run_reserve_test(string name, output bit matched);
  matched = 1;
  case (name)
    "surplus_reserve": test_surplus_reserve();
    default: matched = 0;
  endcase
endtask
