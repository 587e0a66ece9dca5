// Fill under short frames with capped bursts ahead of absorbers, included in module tb

localparam int AbsorbMaps = 26;
localparam int AbsorbStrobeLow = 500;
localparam int AbsorbStrobeHigh = 2000;
localparam int AbsorbLateCount = 4;

typedef struct {
  int maps;
  int measured;
  real lowest;
  int lowest_frame;
  int lowest_idle;
  int low_maps;
  int held;
  int late_missed;
} absorb_figures_t;

// Maps of a run, 26 unless +maps=N is given
function automatic int absorb_maps();
  int maps = AbsorbMaps;
  void'($value$plusargs("maps=%d", maps));
  return maps;
endfunction

// ONUs of `profiles` active, and on ONU o the T-CONT with Alloc-ID o and the maximum in `maxima`,
// report-sourced, weight 1, backlogged and muted for the short frames, then a commit
task automatic absorb_provision(int profiles[int], int maxima[int]);
  int alloc_ids[$];
  foreach (profiles[onu]) env.onu_set(onu, profiles[onu], 1);
  foreach (maxima[alloc_id]) begin
    env.tcont_set(alloc_id, alloc_id, SourceReport, 0, 0, maxima[alloc_id], 1);
    env.traffic(alloc_id, TrafficBacklog, 0);
    alloc_ids.push_back(alloc_id);
  end
  surplus_mute(alloc_ids);
  env.commit();
endtask

function automatic int absorb_reserve(int overhead[4], int min_grant);
  int largest = 0;
  foreach (overhead[profile]) if (overhead[profile] > largest) largest = overhead[profile];
  return min_grant + largest + olv_pkg::PloamWords + olv_pkg::DbruWords;
endfunction

// A map leaves room idle that a late T-CONT could have taken when none of the late T-CONTs has a
// record and one of them, opening a burst of its own in place of the largest capped burst, would
// need no more than that burst's words plus the idle room (data room less data words granted).
// Its need is its profile's overhead, a DBRu word and its want, the lesser of its maximum and its
// demand in the model, with no PLOAMu words because these tests make no PLOAMu request.
function automatic int absorb_late_missed(olv_map_result map, int late_first, int profiles[int],
                                          output int idle, output int capped_burst);
  int burst[int];
  idle = target_idle(map);
  capped_burst = 0;
  foreach (map.records[index]) begin
    model_rec_t record = map.records[index];
    if (record.alloc_id >= late_first) return -1;
    if (!burst.exists(record.alloc_id))
      burst[record.alloc_id] = env.live_params.overhead[record.profile];
    if (record.ploam) burst[record.alloc_id] += olv_pkg::PloamWords;
    burst[record.alloc_id] += record.grant;
  end
  foreach (burst[alloc_id]) if (burst[alloc_id] > capped_burst) capped_burst = burst[alloc_id];
  if (capped_burst == 0) return -1;

  for (int late = late_first; late < late_first + AbsorbLateCount; late++) begin
    int demand = env.model.demand_for_invariant(late);
    int maximum = env.model.max_words(late);
    int want = (demand < maximum) ? demand : maximum;
    int need = env.live_params.overhead[profiles[late]] + olv_pkg::DbruWords + want;
    if (want > 0 && need <= capped_burst + idle) return late;
  end
  return -1;
endfunction

// Maps from the next one, each followed by a strobe 500 to 2,000 cycles after its map_done. The
// fill of every overloaded map is measured. With late_first at 0 or above, each overloaded map
// is also checked for room left idle that a late T-CONT could have taken.
task automatic absorb_run(string label, int late_first, int profiles[int],
                          output absorb_figures_t figures);
  figures = '{lowest: 100.0, lowest_frame: -1, default: 0};
  figures.maps = absorb_maps();
  for (int index = 0; index < figures.maps; index++) begin
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf("%s: map of frame %0d did not end normally", label, env.open_map.frame));
    end else if (target_overloaded(env.open_map)) begin
      real fill = target_fill(env.open_map);
      int idle = target_idle(env.open_map);
      bit held = env.model.reserve_held();
      string hold = held ? "held" : "not held";
      figures.measured++;
      if (held) figures.held++;
      if (fill < TargetFillPercent) begin
        figures.low_maps++;
        $display("%s: map %0d of %0d (frame %0d) fills %0.3f%% with %0d words idle, reserve %s",
                 label, index + 1, figures.maps, env.open_map.frame, fill, idle, hold);
      end
      if (figures.lowest_frame < 0 || fill < figures.lowest) begin
        figures.lowest = fill;
        figures.lowest_frame = env.open_map.frame;
        figures.lowest_idle = idle;
      end

      if (late_first >= 0) begin
        int capped_burst;
        int late = absorb_late_missed(env.open_map, late_first, profiles, idle, capped_burst);
        if (late >= 0) begin
          figures.late_missed++;
          env.error($sformatf(
                    "%s: map of frame %0d leaves %0d words idle and none to Alloc-IDs %0d to %0d, while Alloc-ID %0d in place of a capped burst of %0d words would take its whole want",
                    label,
                    env.open_map.frame,
                    idle,
                    late_first,
                    late_first + AbsorbLateCount - 1,
                    late,
                    capped_burst
                    ));
        end
      end
      if (env.verbose)
        $display(
            "%s: map of frame %0d fills %0.3f%%, %0d words idle, %0d rounds, QUANTUM %0d, reserve %s%s",
            label,
            env.open_map.frame,
            fill,
            idle,
            env.model.rounds_run(),
            env.model.quantum(),
            hold,
            env.model.reserve_hold_ended() ? " and ended" : ""
        );
    end
    surplus_short_frame(AbsorbStrobeLow, AbsorbStrobeHigh);
  end
  env.check(figures.measured > 0, $sformatf("%s: no overloaded map was measured", label));
endtask

function automatic void absorb_figure(string label, absorb_figures_t figures, string more);
  $display(
      "FIGURE %s: %0.3f%% lowest fill of the %0d overloaded maps among %0d (map of frame %0d, %0d words idle), %0d maps below %0.1f%%, reserve held in %0d%s",
      label, figures.lowest, figures.measured, figures.maps, figures.lowest_frame,
      figures.lowest_idle, figures.low_maps, TargetFillPercent, figures.held, more);
endfunction

function automatic void absorb_check_fill(string label, absorb_figures_t figures);
  env.check(figures.lowest >= TargetFillPercent, $sformatf(
            "%s: fill %0.3f%% in the map of frame %0d, target %0.1f%%",
            label,
            figures.lowest,
            figures.lowest_frame,
            TargetFillPercent
            ));
endfunction

// The reserve's example: overhead 359 on every profile and G = 16, ONUs 0 to 103 with a T-CONT
// each, 0 to 98 capped at 25 words, 99 at 35 and the late ones, 100 to 103, at late_max
task automatic absorb_example(string label, int late_max, bit check_late,
                              output absorb_figures_t figures);
  int overhead[4] = '{359, 359, 359, 359};
  int profiles[int];
  int maxima[int];
  env.cfg.watchdog_cycles = (absorb_maps() + 16) * longint'(env.cfg.frame_words);
  env.start();
  foreach (overhead[profile]) env.profile_set(profile, overhead[profile]);
  for (int onu = 0; onu < 100 + AbsorbLateCount; onu++) begin
    profiles[onu] = 0;
    maxima[onu]   = (onu < 99) ? 25 : (onu == 99) ? 35 : late_max;
  end
  absorb_provision(profiles, maxima);
  absorb_run(label, check_late ? 100 : -1, profiles, figures);
endtask

// Four unlimited absorbers left closed by the assured sweep. The map must fill although grants
// on bursts already open, such as Alloc-ID 99's after a poll, come out of the reserve.
task automatic test_surplus_absorb_open();
  absorb_figures_t figures;
  absorb_example("surplus_absorb_open", WordMax, 0, figures);
  absorb_figure("surplus_absorb_open", figures, "");
  env.check(figures.held > 0, "surplus_absorb_open: no pass held the reserve");
  absorb_check_fill("surplus_absorb_open", figures);
endtask

// The late T-CONTs capped one word below the reserve. With their own extras each can still take
// a room of the reserve whole, so they count as absorbers.
task automatic test_surplus_absorb_none();
  int overhead[4] = '{359, 359, 359, 359};
  int late_max = absorb_reserve(overhead, 16) - 1;
  absorb_figures_t figures;
  absorb_example("surplus_absorb_none", late_max, 1, figures);
  absorb_figure("surplus_absorb_none", figures, $sformatf(
                ", %0d maps leave room idle that a late T-CONT capped at %0d words could have taken",
                figures.late_missed,
                late_max
                ));
  env.check(figures.held > 0, "surplus_absorb_none: no pass held the reserve");
endtask

// Capped T-CONTs on ONUs of random profiles ahead of four unlimited ones. A capped T-CONT passed
// by for two maps is polled by the fixed sweep, which opens its burst before the surplus rounds.
// With +draw the overheads, G and the capped maximum are drawn, and capped T-CONTs are added until
// they ask for 5% more than the frame, about as much as the 141 of the fixed set ask.
task automatic test_surplus_absorb_polled();
  bit draw = $test$plusargs("draw");
  int grants[3] = '{16, 32, 64};
  int capped_words[3] = '{25, 40, 70};
  int overhead[4] = '{231, 260, 219, 340};
  int min_grant = 16;
  int capped = 25;
  int count = 141;
  int profiles[int];
  int maxima[int];
  string label = draw ? "surplus_absorb_polled draw" : "surplus_absorb_polled";
  absorb_figures_t figures;

  if (draw) begin
    foreach (overhead[profile]) overhead[profile] = $urandom_range(359, 120);
    min_grant = grants[$urandom_range(2, 0)];
    capped = capped_words[$urandom_range(2, 0)];
  end
  for (int onu = 0; onu < env.cfg.num_onu; onu++) profiles[onu] = $urandom_range(3, 0);
  if (draw) begin
    longint asked = 0;
    count = 0;
    while (count < env.cfg.num_onu - AbsorbLateCount &&
           asked * 100 < 105 * longint'(env.cfg.frame_words)) begin
      asked += overhead[profiles[count]] + olv_pkg::DbruWords + capped;
      count++;
    end
  end
  for (int onu = count + AbsorbLateCount; onu < env.cfg.num_onu; onu++) profiles.delete(onu);
  for (int alloc_id = 0; alloc_id < count + AbsorbLateCount; alloc_id++)
    maxima[alloc_id] = (alloc_id < count) ? capped : WordMax;

  env.cfg.watchdog_cycles = (absorb_maps() + 16) * longint'(env.cfg.frame_words);
  env.start();
  foreach (overhead[profile]) env.profile_set(profile, overhead[profile]);
  env.param_set(ParamMinGrant, min_grant);
  absorb_provision(profiles, maxima);
  $display(
      "%s: overheads %0d %0d %0d %0d, G = %0d, reserve %0d words, %0d capped T-CONTs of %0d words, unlimited Alloc-IDs %0d to %0d",
      label, overhead[0], overhead[1], overhead[2], overhead[3], min_grant,
      absorb_reserve(overhead, min_grant), count, capped, count, count + AbsorbLateCount - 1);

  absorb_run(label, -1, profiles, figures);
  absorb_figure(label, figures, $sformatf(", G = %0d, capped at %0d words", min_grant, capped));
  env.check(figures.held > 0, $sformatf("%s: no pass held the reserve", label));
  absorb_check_fill(label, figures);
endtask

task automatic run_absorb_test(string name, output bit matched);
  matched = 1;
  case (name)
    "surplus_absorb_open": test_surplus_absorb_open();
    "surplus_absorb_polled": test_surplus_absorb_polled();
    "surplus_absorb_none": test_surplus_absorb_none();
    default: matched = 0;
  endcase
endtask
