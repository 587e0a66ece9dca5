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

// Room left for the surplus rounds with a quiet prefix, when every T-CONT of the population
// (report-sourced, on ONU alloc_id % num_onu, profile onu % num_profile) has an allocation and
// before any data word is granted
function automatic int target_room(int prefix);
  int room = env.cfg.frame_words - prefix - env.cfg.num_tcont * olv_pkg::DbruWords;
  for (int onu = 0; onu < env.cfg.num_onu; onu++)
  room -= env.shadow_params.overhead[onu%env.cfg.num_profile];
  return room;
endfunction

// Words left for data by the quiet prefix, overheads, PLOAMu and DBRu words of a map. ONUs follow
// Alloc-ID % num_onu.
function automatic int target_available(olv_map_result map);
  int available = env.cfg.frame_words - env.quiet_prefix((map.frame + 1) % 65536);
  foreach (map.records[index]) begin
    model_rec_t record = map.records[index];
    bit opens_burst = (index == 0) || (record.alloc_id % env.cfg.num_onu !=
                                       map.records[index-1].alloc_id % env.cfg.num_onu);
    if (opens_burst) begin
      available -= env.live_params.overhead[record.profile];
      if (record.ploam) available -= olv_pkg::PloamWords;
    end
    if (record.dbru) available -= olv_pkg::DbruWords;
  end
  return available;
endfunction

// A map has no room for data when its quiet prefix leaves no more than the smallest live
// overhead, so that no record fits and no burst is placed, or when its bursts take every word
// left. The fill bound has nothing to measure there, so the fill figures count such a map apart.
function automatic bit target_has_room(olv_map_result map);
  int smallest = env.live_params.overhead[0];
  int left = env.cfg.frame_words - env.quiet_prefix((map.frame + 1) % 65536);
  for (int profile = 1; profile < env.cfg.num_profile; profile++)
  if (env.live_params.overhead[profile] < smallest) smallest = env.live_params.overhead[profile];
  if (map.records.size() == 0 && left <= smallest) return 0;
  return target_available(map) != 0;
endfunction

function automatic string target_no_room_text(int count);
  return $sformatf("%0d maps with no room for data not measured", count);
endfunction

// Percentage of the words left for data that a map grants as data. Callers leave out a map with
// no room for data first, because its fill is 0/0.
function automatic real target_fill(olv_map_result map);
  int available = target_available(map);
  int data = 0;
  if (!target_has_room(map)) begin
    env.error($sformatf("fill asked of the map of frame %0d, which has no room for data", map.frame
              ));
    return 0.0;
  end
  foreach (map.records[index]) begin
    model_rec_t record = map.records[index];
    data += record.grant - (record.dbru ? olv_pkg::DbruWords : 0);
  end
  return (available > 0) ? 100.0 * data / available : 0.0;
endfunction

// Words of a map left idle: neither quiet, overhead, PLOAMu nor granted
function automatic int target_idle(olv_map_result map);
  int data = 0;
  foreach (map.records[index]) begin
    model_rec_t record = map.records[index];
    data += record.grant - (record.dbru ? olv_pkg::DbruWords : 0);
  end
  return target_available(map) - data;
endfunction

// One quantum of a T-CONT in words: its weight times the largest round quantum measured, which
// is in 1/256 of a word, or the minimum grant if that is larger
function automatic real target_quantum_words(int weight, int largest);
  real words = weight * largest / 256.0;
  return (words > env.live_params.min_grant) ? words : env.live_params.min_grant;
endfunction

// Max-min fair split of `room` words: each T-CONT gets the lesser of its cap and its weight times
// one level, the level set by bisection so that the shares add up to the room
function automatic void target_water_fill(int caps[int], int weights[int], longint room,
                                          output real shares[int]);
  real low = 0.0;
  real high = 0.0;
  longint total = 0;
  shares.delete();
  foreach (caps[alloc_id]) begin
    total += caps[alloc_id];
    if (real'(caps[alloc_id]) / weights[alloc_id] > high)
      high = real'(caps[alloc_id]) / weights[alloc_id];
  end
  if (total > room) begin
    repeat (64) begin
      real level = (low + high) / 2.0;
      real sum = 0.0;
      foreach (caps[alloc_id]) begin
        real offer = weights[alloc_id] * level;
        sum += (offer < caps[alloc_id]) ? offer : caps[alloc_id];
      end
      if (sum > room) high = level;
      else low = level;
    end
  end else low = high;
  foreach (caps[alloc_id]) begin
    real offer = weights[alloc_id] * low;
    shares[alloc_id] = (offer < caps[alloc_id]) ? offer : caps[alloc_id];
  end
endfunction

// Maxima nested so that each round of water filling from zero stops most of the weight still in
// it. Group r can take one word per unit of weight beyond what rounds 1 to r-1 offered it. We
// follow the room from `room` through rounds whose quantum is the room per unit of weight,
// rounded up and at least the minimum grant; the T-CONTs left after the last group keep the
// largest maximum.
function automatic void target_nested_maxima(int weights[int], int guaranteed, int room,
                                             output int maxima[int]);
  int count = env.cfg.num_tcont;
  int keep = (count >= 256) ? 4 : 2;
  int first = 0;
  int weight_sum = 0;
  int offered = 0;
  maxima.delete();
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    maxima[alloc_id] = WordMax;
    weight_sum += weights[alloc_id];
  end
  for (int round = 1; round <= env.cfg.max_rounds; round++) begin
    int left = count - first;
    int group = left - left / keep;
    int quantum = (room + weight_sum - 1) / weight_sum;
    if (quantum < MinGrantReset) quantum = MinGrantReset;
    if (left / keep == 0) group = left - 1;
    for (int alloc_id = first; alloc_id < count; alloc_id++) begin
      int weight = weights[alloc_id];
      if (alloc_id < first + group) begin
        maxima[alloc_id] = guaranteed + weight * (offered + 1);
        room -= weight;
        weight_sum -= weight;
      end else room -= weight * quantum;
    end
    offered += quantum;
    first += group;
    env.check(room > 0, $sformatf("nested maxima: round %0d would use up the room", round));
  end
endfunction

// Weights 1 to 16, maxima of 10, 40, 150 and 600 words or none, and an assured word or three so
// that every T-CONT opens its burst and spends its DBRu before the surplus rounds. Most of the
// weight sits at the two lowest maxima.
task automatic target_mixed_provision(output int weights[int], output int maxima[int],
                                      output int assured[int]);
  int levels[5] = '{10, 40, 150, 600, WordMax};
  int low_weight = 0;
  int weight_sum = 0;
  weights.delete();
  maxima.delete();
  assured.delete();
  for (int profile = 0; profile < env.cfg.num_profile; profile++)
    env.profile_set(profile, 8 * (profile + 1));
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++) begin
    int pick = $urandom_range(99, 0);
    int level = (pick < 35) ? 0 : (pick < 60) ? 1 : (pick < 75) ? 2 : (pick < 85) ? 3 : 4;
    weights[alloc_id] = $urandom_range(16, 1);
    maxima[alloc_id]  = levels[level];
    assured[alloc_id] = $urandom_range(3, 1);
    weight_sum += weights[alloc_id];
    if (level < 2) low_weight += weights[alloc_id];
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 0, assured[alloc_id] << 8,
                  maxima[alloc_id], weights[alloc_id]);
  end
  env.commit();
  env.check(2 * low_weight > weight_sum, $sformatf(
            "only %0d of the weight %0d is capped at 10 or 40 words", low_weight, weight_sum));
endtask

// T-CONTs watched while a fairness run measures: maps in which one was held below the minimum
// grant with a deficit, polls that kept its report fresh, and its oldest report
int target_watch[$];
int target_watch_held = 0;
int target_watch_polls = 0;
int target_watch_oldest = 0;

function automatic void target_watch_map(olv_map_result map);
  int data[int];
  target_data_of(map, data);
  foreach (target_watch[index]) begin
    int alloc_id = target_watch[index];
    bit listed = 0;
    foreach (map.records[position]) if (map.records[position].alloc_id == alloc_id) listed = 1;
    if (listed && data[alloc_id] == 0) target_watch_polls++;
    if ((!data.exists(alloc_id) || data[alloc_id] == 0) && env.model.deficit_of(alloc_id) > 0)
      target_watch_held++;
    if (env.model.report_age_of(alloc_id) > target_watch_oldest)
      target_watch_oldest = env.model.report_age_of(alloc_id);
  end
endfunction

// Surplus, share and distance in quanta of every T-CONT in the last fairness run
longint target_fair_measured[int];
real target_fair_share[int];
real target_fair_quanta[int];
int target_fair_no_room;

// Surplus of every T-CONT over `frames` overloaded maps against its max-min fair share. The
// share of each map is the water filling of the words the map leaves for data, less the assured
// words, with caps of min(demand, maximum) less the assured words. One quantum of a T-CONT is
// the larger of its weight times the largest round quantum and the minimum grant. QUANTUM shows
// the first fresh round's quantum only, so the largest one of each map comes from the model's
// rounds. With `quiet` set, quiet windows shorten some of the maps. With `backlogged` set every
// T-CONT is known to be backlogged, so its cap is its maximum whatever demand the block holds for
// it. The lowest fill of the maps with room for data is returned as well.
task automatic target_fairness_run(string figure, int frames, int weights[int], int maxima[int],
                                   int assured[int], bit quiet, bit backlogged, output real worst,
                                   output real lowest_fill);
  int count = env.cfg.num_tcont;
  longint measured[int];
  real share[int];
  int largest = 0;
  int short_maps = 0;
  int no_room = 0;
  real worst_words = 0.0;
  int worst_alloc_id = -1;
  worst = 0.0;
  lowest_fill = 100.0;
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    measured[alloc_id] = 0;
    share[alloc_id] = 0.0;
  end

  for (int frame = 0; frame < frames; frame++) begin
    int data[int];
    int caps[int];
    real shares[int];
    int unsigned shown;
    int room;
    real fill;
    longint total_caps = 0;
    env.wait_map_done();
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1 || !env.open_map.predictable) begin
      env.error($sformatf("map of frame %0d did not end normally", env.open_map.frame));
      env.run_frames(1);
      continue;
    end
    if (quiet && frame % 16 == 4)
      env.quiet_port(2 + frame % 3, env.cfg.frame_words / (3 + frame % 5));

    env.read(RegQuantum, shown);
    env.check(shown == env.model.quantum(), $sformatf(
              "QUANTUM %0d, the model's first fresh quantum %0d", shown, env.model.quantum()));
    env.read(RegLevel, shown);
    env.check(shown == env.model.carried_level(), $sformatf(
              "LEVEL %0d, the model's carried level %0d", shown, env.model.carried_level()));
    if (env.model.largest_quantum() > largest) largest = env.model.largest_quantum();
    if (!target_has_room(env.open_map)) begin
      no_room++;
    end else begin
      fill = target_fill(env.open_map);
      if (fill < lowest_fill) lowest_fill = fill;
    end
    target_watch_map(env.open_map);

    // The room of this map and every T-CONT's cap
    room = target_available(env.open_map);
    target_data_of(env.open_map, data);
    for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
      int demand = backlogged ? maxima[alloc_id] : env.model.demand_for_invariant(alloc_id);
      int cap = (demand < maxima[alloc_id]) ? demand : maxima[alloc_id];
      cap -= assured[alloc_id];
      caps[alloc_id] = (cap > 0) ? cap : 0;
      total_caps += caps[alloc_id];
      room -= assured[alloc_id];
      if (!data.exists(alloc_id)) data[alloc_id] = 0;
      measured[alloc_id] += data[alloc_id] - assured[alloc_id];
    end
    if (total_caps <= room) short_maps++;
    target_water_fill(caps, weights, room, shares);
    foreach (shares[alloc_id]) share[alloc_id] += shares[alloc_id];
    env.run_frames(1);
  end

  target_fair_measured = measured;
  target_fair_share = share;
  target_fair_no_room = no_room;
  target_fair_quanta.delete();
  foreach (measured[alloc_id]) begin
    real words = (measured[alloc_id] > share[alloc_id]) ? measured[alloc_id] - share[alloc_id] :
        share[alloc_id] - measured[alloc_id];
    real quanta = (largest > 0) ? words / target_quantum_words(weights[alloc_id], largest) : 0.0;
    target_fair_quanta[alloc_id] = quanta;
    if (quanta > worst) begin
      worst = quanta;
      worst_words = words;
      worst_alloc_id = alloc_id;
    end
  end

  $display(
      "FIGURE %s: %0.2f quanta from the max-min fair share at worst (Alloc-ID %0d, weight %0d, maximum %0d, %0.1f words, largest round quantum %0d/256 words from the model's rounds, minimum grant %0d, %0d maps, lowest fill %0.3f%%, %s)",
      figure, worst, worst_alloc_id, worst_alloc_id < 0 ? 0 : weights[worst_alloc_id],
      worst_alloc_id < 0 ? 0 : maxima[worst_alloc_id], worst_words, largest,
      env.live_params.min_grant, frames, lowest_fill, target_no_room_text(no_room));
  if (worst_alloc_id >= 0) begin
    $display("%s: Alloc-ID %0d got %0d surplus words, share %0.1f", figure, worst_alloc_id,
             measured[worst_alloc_id], share[worst_alloc_id]);
  end
  env.check(largest > 0, "no surplus round in overload");
  env.check(no_room < frames, $sformatf("%s: no map with room for data was measured", figure));
  env.check(
      short_maps == 0, $sformatf(
      "%0d of the %0d maps had room for every cap, so they were not overloaded", short_maps, frames
      ));
  env.check(worst <= TargetFairnessQuanta, $sformatf(
            "Alloc-ID %0d is %0.2f quanta from its max-min fair share, target %0.1f",
            worst_alloc_id,
            worst,
            TargetFairnessQuanta
            ));
endtask

task automatic target_fairness(string figure, int frames, int weights[int], int maxima[int],
                               int assured[int], bit quiet);
  real worst;
  real lowest_fill;
  target_fairness_run(figure, frames, weights, maxima, assured, quiet, 0, worst, lowest_fill);
endtask

// First overloaded map after every change. A change is the reset, a COMMIT made live at a strobe
// or a new quiet prefix. The first normal map after it whose T-CONTs ask for more data words than
// the map leaves (the model's demands, capped by the maxima) is measured against the fill target.
bit target_first_on = 0;
bit target_first_pending = 0;
int target_first_measured = 0;
real target_first_lowest = 100.0;
int target_first_frame = -1;
int target_first_changes = 0;
int target_first_no_room = 0;

function automatic bit target_overloaded(olv_map_result map);
  longint wanted = 0;
  if (!target_has_room(map)) return 0;
  foreach (env.population.tconts[alloc_id]) begin
    int demand = env.model.demand_for_invariant(alloc_id);
    int maximum = env.model.max_words(alloc_id);
    wanted += (demand < maximum) ? demand : maximum;
  end
  return wanted > target_available(map);
endfunction

task automatic target_first_monitor();
  longint seen_strobe = -1;
  int previous_prefix = -1;
  bit armed = 0;
  while (target_first_on) begin
    @(negedge env.vif.clk);
    if (env.in_reset && !target_first_pending) begin
      target_first_pending = 1;
      target_first_changes++;
    end
    if (env.commit_armed) armed = 1;
    if (env.open_map == null || env.open_map.strobe_cycle == seen_strobe) continue;

    // A new pass: its commit and quiet prefix
    if (armed && !env.commit_armed) begin
      armed = 0;
      if (!target_first_pending) target_first_changes++;
      target_first_pending = 1;
    end
    if (env.quiet_prefix((env.open_map.frame + 1) % 65536) != previous_prefix) begin
      if (previous_prefix >= 0 && !target_first_pending) target_first_changes++;
      target_first_pending = 1;
      previous_prefix = env.quiet_prefix((env.open_map.frame + 1) % 65536);
    end
    if (env.open_map.done_cycle < 0) continue;
    seen_strobe = env.open_map.strobe_cycle;
    if (!target_first_pending || env.open_map.status != 1 || !env.open_map.predictable) continue;

    // Still pending, so the first map with room after the change is measured
    if (!target_has_room(env.open_map)) begin
      target_first_no_room++;
      continue;
    end
    if (!target_overloaded(env.open_map)) continue;
    begin
      real fill = target_fill(env.open_map);
      target_first_pending = 0;
      target_first_measured++;
      if (env.verbose)
        $display(
            "first overloaded map after a change: frame %0d fills %0.3f%%, %0d rounds%s",
            env.open_map.frame,
            fill,
            env.model.rounds_run(),
            env.model.finishing_round() ? " with a finishing round" : ""
        );
      if (target_first_frame < 0 || fill < target_first_lowest) begin
        target_first_lowest = fill;
        target_first_frame  = env.open_map.frame;
      end
    end
  end
endtask

// Called right after env.start(), which counts as the first change
function automatic void target_first_watch();
  target_first_on = 1;
  target_first_pending = 1;
  target_first_changes = 1;
  target_first_measured = 0;
  target_first_lowest = 100.0;
  target_first_frame = -1;
  target_first_no_room = 0;
  fork
    target_first_monitor();
  join_none
endfunction

function automatic void target_first_report(string label);
  target_first_on = 0;
  $display(
      "FIGURE %s first maps: %0.3f%% lowest fill of the first overloaded map after each of %0d changes (%0d measured, map of frame %0d, %s)",
      label, target_first_lowest, target_first_changes, target_first_measured, target_first_frame,
      target_no_room_text(target_first_no_room));
  env.check(target_first_measured > 0, $sformatf(
            "%s: no first overloaded map after a change was measured", label));
  env.check(target_first_lowest >= TargetFillPercent, $sformatf(
            "%s: first overloaded map after a change fills %0.3f%% (frame %0d), target %0.1f%%",
            label,
            target_first_lowest,
            target_first_frame,
            TargetFillPercent
            ));
endfunction

// Lowest fill of `maps` consecutive normal maps, from the map of the current frame on, with
// QUANTUM and LEVEL read in each, and maps with no room for data counted in `no_room`. With
// `worked` set, the population of the worked example is steady: every capped T-CONT takes its 10
// words and every other one the fair level of 734 words, and less than the minimum grant and one
// burst's extras stay idle. Its history differs from the example's, so its deficits and quanta
// may settle elsewhere (surplus_example checks those).
task automatic target_measure_fill(string label, int maps, bit worked, inout real lowest,
                                   inout int measured, inout int no_room);
  for (int index = 0; index < maps; index++) begin
    int unsigned shown;
    int unsigned level;
    bit finishing;
    real fill;
    int idle;
    env.wait_map_done();
    finishing = env.model.finishing_round();
    env.read(RegQuantum, shown);
    env.check(shown == env.model.quantum(), $sformatf(
              "QUANTUM %0d, the model's first fresh quantum %0d", shown, env.model.quantum()));
    env.read(RegLevel, level);
    env.check(level == env.model.carried_level(), $sformatf(
              "LEVEL %0d, the model's carried level %0d", level, env.model.carried_level()));

    if (worked && env.open_map.status == 1) begin
      int data[int];
      int off = 0;
      target_data_of(env.open_map, data);
      foreach (data[alloc_id]) if (data[alloc_id] != ((alloc_id < 1000) ? 10 : 734)) off++;
      env.check(data.size() == env.cfg.num_tcont && off == 0, $sformatf(
                "%s: %0d of %0d T-CONTs off the fair split of 10 and 734 words in the map of frame %0d",
                label,
                off + env.cfg.num_tcont - data.size(),
                env.cfg.num_tcont,
                env.open_map.frame
                ));
    end
    if (env.open_map.done_cycle < 0 || env.open_map.status != 1) begin
      env.error($sformatf("%s: map of frame %0d did not end normally", label, env.open_map.frame));
    end else if (!target_has_room(env.open_map)) begin
      no_room++;
    end else begin
      fill = target_fill(env.open_map);
      idle = target_idle(env.open_map);
      if (worked) begin
        env.check(idle < env.live_params.min_grant + 40 + olv_pkg::PloamWords + olv_pkg::DbruWords,
                  $sformatf("%s: %0d words idle in the worked example", label, idle));
      end
      if (env.verbose) begin
        $display("%s: map of frame %0d fills %0.3f%%, %squanta %0d %0d %0d %0d", label,
                 env.open_map.frame, fill, finishing ? "finishing round, " : "",
                 env.model.round_quantum(1), env.model.round_quantum(2), env.model.round_quantum(3
                 ), env.model.round_quantum(4));
      end
      if (fill < lowest) lowest = fill;
      measured++;
    end
    env.run_frames(1);
  end
endtask

// Every T-CONT backlogged, a commit pending at each measured strobe and the densest intake: the
// map must end within 30,000 cycles. With `rounds` set, weight 1, no guarantee and a minimum grant
// of 110 words, about four times the surplus of one T-CONT, hold every T-CONT for several rounds,
// so passes of a finishing round and the most fresh rounds come now and then. We measure every
// map and require some of that kind.
task automatic worst_case_run(string figure, bit rounds);
  int count = env.cfg.num_tcont;
  int highest = 0;
  int measured = 0;
  int frames = rounds ? 48 : 6;
  int longest_maps = 0;
  int longest_start = -1;
  int longest_cycles = 0;
  int weights[int];
  env.cfg.watchdog_cycles = (frames + 24) * longint'(env.cfg.frame_words);
  env.start();
  if (rounds) begin
    env.param_set(ParamMinGrant, 110);
    for (int profile = 0; profile < env.cfg.num_profile; profile++) env.profile_set(profile, 70);
    for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
    for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
      weights[alloc_id] = 1;
      env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 0, 0, WordMax,
                    weights[alloc_id]);
    end
    env.commit();
  end else begin
    target_provision(count, 4, 8, 4, 8);
    for (int alloc_id = 0; alloc_id < count; alloc_id++) weights[alloc_id] = 1 + alloc_id % 4;
  end
  for (int alloc_id = 0; alloc_id < count; alloc_id++) env.traffic(alloc_id, TrafficBacklog, 0);
  env.run_frames(6);

  // From here the injected records stand in for those of the bursts
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    olv_tcont tcont = env.population.get(alloc_id);
    tcont.mute = 1;
  end

  for (int frame = 0; frame < frames; frame++) begin
    int last;
    int register_highest;
    int alloc_id = frame % count;

    // A commit waiting for the next strobe, with one real change of weight
    env.wait_map_done();
    weights[alloc_id] = 1 + (weights[alloc_id] + 7) % 16;
    if (rounds) begin
      env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 0, 0, WordMax,
                    weights[alloc_id]);
    end else begin
      env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 4 << 8, 8 << 8, WordMax,
                    weights[alloc_id]);
    end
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

    // A finishing round from the resume pointer, then every fresh round the rules allow
    if (env.model.finishing_round() && env.model.rounds_run() == env.model.max_rounds + 1) begin
      longest_maps++;
      if (longest_start < 0 || env.model.start_pointer() < longest_start) begin
        longest_start  = env.model.start_pointer();
        longest_cycles = last;
      end
    end
  end

  $display("FIGURE %s: %0d cycles from the strobe to map_done, highest of %0d maps", figure,
           highest, measured);
  if (rounds) begin
    $display(
        "FIGURE %s: %0d maps ran a finishing round and %0d fresh rounds, the longest from slot %0d took %0d cycles",
        figure, longest_maps, env.model.max_rounds, longest_start, longest_cycles);
    env.check(longest_maps > 0, $sformatf(
              "no map ran a finishing round and %0d fresh rounds", env.model.max_rounds));
  end
  env.check(measured > 0, "no map of the worst case was measured");
  env.check(highest <= TargetMapCycles, $sformatf(
            "worst-case map took %0d cycles, target %0d", highest, TargetMapCycles));
endtask

// Every T-CONT backlogged, a commit pending at each measured strobe and the
// densest intake: the map must end within 30,000 cycles
task automatic test_worst_case();
  worst_case_run("worst_case", 0);
endtask

// The same with a finishing round and the most fresh rounds in many passes
task automatic test_worst_rounds();
  worst_case_run("worst_rounds", 1);
endtask

// Overload with quiet windows: the grants fill the words left by overheads
// and quiet windows
task automatic test_overload_fill();
  int  count = env.cfg.num_tcont;
  real lowest = 100.0;
  int  measured = 0;
  int  no_room = 0;
  int  first_frame;
  env.cfg.watchdog_cycles = 40 * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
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
    if (!target_has_room(map)) begin
      no_room++;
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
      "FIGURE overload_fill: %0.3f%% of the words left by overheads and quiet windows granted, lowest of %0d maps, %s",
      lowest, measured, target_no_room_text(no_room));
  env.check(measured > 0, "no overloaded map was measured");
  env.check(lowest >= TargetFillPercent, $sformatf(
            "overload fill %0.3f%%, target %0.1f%%", lowest, TargetFillPercent));
  target_first_report("overload_fill");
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

// 64 overloaded frames of backlogged, uncapped T-CONTs of weights 1 to 3, every one polled in
// each fixed sweep: each T-CONT's surplus within one quantum of its max-min fair share
task automatic test_fairness64();
  int count = env.cfg.num_tcont;
  int weights[int];
  int maxima[int];
  int assured[int];
  env.cfg.watchdog_cycles = (64 + 24) * longint'(env.cfg.frame_words);
  env.start();
  env.param_set(ParamPollInterval, 1);
  target_provision(count, 0, 0, 3, 4);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.traffic(alloc_id, TrafficBacklog, 0);
    weights[alloc_id] = 1 + alloc_id % 3;
    maxima[alloc_id]  = WordMax;
    assured[alloc_id] = 0;
  end
  env.run_frames(8);
  target_fairness("fairness64", 64, weights, maxima, assured, 0);
endtask

// Overload of mixed maxima. First the worked case of the surplus rounds at full size: 1,000
// T-CONTs capped at 10 words and 24 uncapped, weight 1, overhead 40, no guarantee. Then weights
// 1 to 16 with maxima mostly low, under quiet windows.
task automatic test_overload_mixed();
  int count = env.cfg.num_tcont;
  int weights[int];
  int maxima[int];
  int assured[int];
  real lowest = 100.0;
  int measured = 0;
  int no_room = 0;
  int first_frame;
  bit worked = (count == 1024 && env.cfg.num_onu == 256 && env.cfg.frame_words == 38880);
  env.cfg.watchdog_cycles = 60 * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();

  if (worked) begin
    for (int profile = 0; profile < env.cfg.num_profile; profile++) env.profile_set(profile, 40);
    for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
    for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
      env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 0, 0,
                    alloc_id < 1000 ? 10 : 30000, 1);
      env.traffic(alloc_id, TrafficBacklog, 0);
    end
    env.commit();
    env.run_frames(14);

    // One fresh round near the example's steady quantum
    target_measure_fill("overload_mixed worked case", 8, 1, lowest, measured, no_room);
  end else begin
    for (int alloc_id = 0; alloc_id < count; alloc_id++) env.traffic(alloc_id, TrafficBacklog, 0);
  end

  // Mixed population, same T-CONTs and ONUs so their state carries over
  env.wait_map_done();
  target_mixed_provision(weights, maxima, assured);
  env.run_frames(4);
  first_frame = env.current_frame();
  env.quiet_port(2, env.cfg.frame_words / 13);
  env.quiet_port(5, env.cfg.frame_words / 2);
  env.quiet_port(9, 12);
  env.quiet_port(12, env.cfg.frame_words / 3);
  env.wait_quiet_port();
  target_measure_fill("overload_mixed", worked ? 16 : 24, 0, lowest, measured, no_room);

  $display(
      "FIGURE overload_mixed: %0.3f%% of the words left by overheads, DBRu, PLOAMu and quiet windows granted as data, lowest of %0d maps, %s",
      lowest, measured, target_no_room_text(no_room));
  env.check(measured >= 15, $sformatf("only %0d overloaded maps were measured", measured));
  env.check(lowest >= TargetFillPercent, $sformatf(
            "overload fill %0.3f%%, target %0.1f%%", lowest, TargetFillPercent));
  target_first_report("overload_mixed");
endtask

// The mixed population of overload_mixed over 64 overloaded frames, with quiet windows. The
// plusarg +min_grant=N sets another minimum grant.
task automatic test_fairness_mixed();
  int weights[int];
  int maxima[int];
  int assured[int];
  int min_grant;
  env.cfg.watchdog_cycles = (64 + 30) * longint'(env.cfg.frame_words);
  env.start();
  if ($value$plusargs("min_grant=%d", min_grant)) env.param_set(ParamMinGrant, min_grant);
  target_mixed_provision(weights, maxima, assured);
  for (int alloc_id = 0; alloc_id < env.cfg.num_tcont; alloc_id++)
    env.traffic(alloc_id, TrafficBacklog, 0);
  env.run_frames(16);
  target_fairness("fairness_mixed", 64, weights, maxima, assured, 1);
endtask

// Maxima nested so that every round of water filling from zero stops most of the weight still in
// it: four such rounds run out before the room does, and the carried level must fill the maps
task automatic test_overload_nested();
  int count = env.cfg.num_tcont;
  int weights[int];
  int maxima[int];
  real lowest = 100.0;
  int measured = 0;
  int no_room = 0;
  env.cfg.watchdog_cycles = 40 * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();

  // Polled in every fixed sweep, so round 1 starts with every burst and DBRu charged
  env.param_set(ParamPollInterval, 1);
  for (int profile = 0; profile < env.cfg.num_profile; profile++)
    env.profile_set(profile, 8 * (profile + 1));
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) weights[alloc_id] = 1;
  target_nested_maxima(weights, 0, target_room(0), maxima);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, SourceReport, 0, 0, maxima[alloc_id],
                  weights[alloc_id]);
    env.traffic(alloc_id, TrafficBacklog, 0);
  end
  env.commit();
  env.run_frames(6);

  target_measure_fill("overload_nested", 15, 0, lowest, measured, no_room);
  $display(
      "FIGURE overload_nested: %0.3f%% of the words left by overheads, DBRu, PLOAMu and quiet windows granted as data, lowest of %0d maps, rounds %0d, largest round quantum %0d, %s",
      lowest, measured, env.model.rounds_run(), env.model.largest_quantum(), target_no_room_text(
      no_room));
  env.check(measured >= 15, $sformatf("only %0d overloaded maps were measured", measured));
  env.check(lowest >= TargetFillPercent, $sformatf(
            "overload fill %0.3f%%, target %0.1f%%", lowest, TargetFillPercent));
  target_first_report("overload_nested");
endtask

task automatic run_target_test(string name, output bit matched);
  matched = 1;
  case (name)
    "worst_case": test_worst_case();
    "worst_rounds": test_worst_rounds();
    "overload_fill": test_overload_fill();
    "guarantee_delay": test_guarantee_delay();
    "fairness64": test_fairness64();
    "overload_mixed": test_overload_mixed();
    "fairness_mixed": test_fairness_mixed();
    "overload_nested": test_overload_nested();
    default: matched = 0;
  endcase
endtask
