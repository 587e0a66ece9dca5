// Unit test of the surplus round control, with a behavioural sweep for whole passes

module tb;
  import olv_pkg::*;
  import sp_ref::*;

  localparam int unsigned NumTcont = 16;
  localparam int unsigned NumOnu = 4;
  localparam int unsigned FrameWords = 4000;
  localparam int unsigned MaxRounds = 4;
  localparam int unsigned RoundPasses = 3000;
  localparam int unsigned PopulationPasses = 40;
  localparam int unsigned SizePasses = 4000;
  localparam int unsigned FairFrames = 64;
  localparam int unsigned FairRun = 3 * FairFrames;
  localparam int unsigned WatchdogCycles = 5_000_000;
  localparam int unsigned WordTop = (1 << WordW) - 1;
  localparam longint unsigned WeightSumTop = (64'd1 << WeightSumW) - 1;
  localparam longint unsigned DeficitSumTop = (64'd1 << (DeficitSumW - 1)) - 1;
  localparam longint unsigned LevelWordsTop = (64'd1 << LevelWordsW) - 1;

  // A round that has not started after this many cycles is taken as lost. The specification
  // gives no bound on sizing a round, so this is a watchdog, and the latency seen is reported.
  localparam int unsigned StartWatchdog = 1000;

  localparam olv_config_t TbConfig = '{
      num_tcont: NumTcont,
      num_onu: NumOnu,
      frame_words: FrameWords,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: 8,
      max_rounds: MaxRounds,
      build: BuildSr
  };

  typedef enum int unsigned {
    PopMixed,
    PopProbe,
    PopOverload,
    PopPlain,
    PopSpread,
    PopHeld,
    PopCapped,
    PopNested
  } population_e;

  localparam int unsigned NumPopulations = 8;

  // What the assured sweep hands over, and what one round sweep leaves
  typedef struct {
    bit              shortfall;
    longint unsigned room;
    longint unsigned extras;
    longint unsigned weight;
    longint signed   deficit_sum;
    longint unsigned level_words;
    longint unsigned level_weight;
    longint unsigned level_extras;
  } sums_t;

  typedef struct {
    longint unsigned room;
    longint unsigned extras;
    longint unsigned weight;
    longint unsigned count;
    bit              stopped;
    bit              cut;
  } round_end_t;

  logic                          clk;
  logic                          rst_n;
  int unsigned                   errors;
  int unsigned                   checks;
  string                         test_name;

  // Round control
  phase_e                        phase;
  logic                          phase_start;
  logic                          abandon;
  logic                          sweep_done;
  logic        [      WordW-1:0] room;
  logic        [ WeightSumW-1:0] weight_sum;
  logic        [        SlotW:0] open_count;
  logic        [      WordW-1:0] pending_extras;
  logic        [DeficitSumW-1:0] deficit_sum;
  logic        [LevelWordsW-1:0] level_words;
  logic        [ WeightSumW-1:0] level_weight;
  logic        [      WordW-1:0] level_extras;
  logic                          round_stopped;
  logic                          shortfall;
  logic                          resume_valid;
  logic        [      SlotW-1:0] resume_slot;
  logic                          resume_cut;
  logic                          round_start;
  logic                          finishing;
  logic                          probing;
  logic        [   QuantumW-1:0] quantum;
  logic        [      SlotW-1:0] first_slot;
  logic                          turn_open;
  logic                          unfinished;
  logic                          done;
  logic        [   QuantumW-1:0] level;
  logic        [   QuantumW-1:0] level_finish;
  logic                          quantum_valid;
  logic        [   QuantumW-1:0] quantum_first;
  logic        [      WordW-1:0] sp_min_grant;

  olv_sp #(
      .Config(TbConfig)
  ) u_sp (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .phase_start   (phase_start),
      .abandon       (abandon),
      .sweep_done    (sweep_done),
      .room          (room),
      .weight_sum    (weight_sum),
      .open_count    (open_count),
      .pending_extras(pending_extras),
      .deficit_sum   (deficit_sum),
      .min_grant     (sp_min_grant),
      .level_words   (level_words),
      .level_weight  (level_weight),
      .level_extras  (level_extras),
      .round_stopped (round_stopped),
      .shortfall     (shortfall),
      .resume_valid  (resume_valid),
      .resume_slot   (resume_slot),
      .resume_cut    (resume_cut),
      .round_start   (round_start),
      .finishing     (finishing),
      .probing       (probing),
      .quantum       (quantum),
      .first_slot    (first_slot),
      .turn_open     (turn_open),
      .unfinished    (unfinished),
      .done          (done),
      .level         (level),
      .level_finish  (level_finish),
      .quantum_valid (quantum_valid),
      .quantum_first (quantum_first)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Reference state of the round control
  longint unsigned m_level;
  longint unsigned m_level_alt;
  bit              m_level_loose;
  bit              m_unfinished;
  longint unsigned m_saved;
  int unsigned     m_pointer;
  bit              m_turn_open;
  bit              round_turn_open;
  longint unsigned launch_quantum;
  int unsigned     pass_launches;

  // Events seen since the last clear
  int unsigned     seen_round_start;
  int unsigned     seen_done;
  int unsigned     seen_quantum;
  longint unsigned seen_quantum_first;
  bit              seen_finishing;
  bit              seen_probing;
  longint unsigned seen_quantum_value;
  int unsigned     pass_ticks;
  int unsigned     abandon_tick;
  bit              aborted;
  bit              pass_active;
  bit              round_running;
  longint unsigned running_quantum;

  // Figures of the run
  int unsigned     latency_worst;
  int unsigned     latency_first_worst;
  int unsigned     round_hist             [MaxRounds+2];
  int unsigned     skipped_passes;
  int unsigned     aborted_passes;
  int unsigned     abandoned_before_fresh;
  int unsigned     cut_passes;
  int unsigned     drained_passes;
  int unsigned     open_turns;
  int unsigned     held_visits;
  int unsigned     resume_moves;
  int unsigned     finishing_rounds;
  int unsigned     finishing_only;
  int unsigned     fresh_after_finishing;
  int unsigned     passed_visits;
  int unsigned     unfit_visits;
  int unsigned     kept_hits              [    NumKept];
  int unsigned     later_rounds           [  MaxRounds];
  int unsigned     rule_hits              [          4];

  function automatic longint unsigned expected_finish();
    return m_unfinished ? saturate(m_level + m_saved) : m_level;
  endfunction

  // One cycle: inputs were set before the edge, outputs are looked at after it
  task automatic tick();
    bit launch;
    @(negedge clk);
    pass_ticks++;
    if (round_start) begin
      seen_round_start++;
      seen_finishing = finishing;
      seen_probing = probing;
      seen_quantum_value = quantum;
    end
    if (done) seen_done++;
    if (quantum_valid) begin
      seen_quantum++;
      seen_quantum_first = quantum_first;
    end
    checks += 3;
    if (unfinished !== m_unfinished) begin
      errors++;
      $error("unfinished flag %b, expected %b", unfinished, m_unfinished);
    end
    if (first_slot !== SlotW'(m_pointer)) begin
      errors++;
      $error("resume pointer %0d, expected %0d", first_slot, m_pointer);
    end
    if (turn_open !== m_turn_open) begin
      errors++;
      $error("turn open %b, expected %b", turn_open, m_turn_open);
    end
    if (round_running && !round_start && quantum !== QuantumW'(running_quantum)) begin
      errors++;
      $error("quantum moved to %0d while its round ran at %0d", quantum, running_quantum);
    end

    // Level and level_finish hold still outside the surplus phase
    if (!pass_active) begin
      if (m_level_loose && level === QuantumW'(m_level_alt)) m_level = m_level_alt;
      m_level_loose = 0;
      checks += 2;
      if (level !== QuantumW'(m_level)) begin
        errors++;
        $error("level %0d, expected %0d", level, m_level);
      end
      if (level_finish !== QuantumW'(expected_finish())) begin
        errors++;
        $error("level_finish %0d, expected %0d (level %0d, unfinished %b, saved quantum %0d)",
               level_finish, expected_finish(), m_level, m_unfinished, m_saved);
      end
    end

    launch = round_start;
    phase_start = 1'b0;
    sweep_done = 1'b0;
    resume_valid = 1'b0;
    resume_cut = 1'b0;
    abandon = 1'b0;
    if (pass_active && !aborted && seen_done == 0 && pass_ticks == abandon_tick) begin
      abandon = 1'b1;
      aborted = 1;
    end

    // An abandon raised now also withdraws the round start, which then closes no turn. Whether
    // the level took the withdrawn round is a matter of one cycle, so either value is taken.
    if (launch && !abandon) begin
      round_turn_open = m_turn_open;
      m_turn_open = 0;
      m_unfinished = 1;
      m_saved = launch_quantum;
      m_level = (pass_launches == 0) ? launch_quantum : saturate(m_level + launch_quantum);
      pass_launches++;
      round_running   = 1;
      running_quantum = launch_quantum;
    end
    if (launch && abandon) begin
      m_level_alt   = (pass_launches == 0) ? launch_quantum : saturate(m_level + launch_quantum);
      m_level_loose = 1;
    end
    if (abandon) round_running = 0;
  endtask

  // Wait until a pulse counter reaches a count
  task automatic wait_for(ref int unsigned counter, input int unsigned target,
                          input int unsigned limit, input string what);
    for (int unsigned count = 0; count < limit && counter < target && !aborted; count++) tick();
    if (counter < target && !aborted) begin
      errors++;
      $error("no %s within %0d cycles", what, limit);
    end
  endtask

  function automatic void hold_sums(input sums_t sums);
    room = WordW'(sums.room);
    pending_extras = WordW'(sums.extras);
    weight_sum = WeightSumW'(sums.weight);
    open_count = (SlotW + 1)'($urandom);
    deficit_sum = DeficitSumW'(sums.deficit_sum);
    level_words = LevelWordsW'(sums.level_words);
    level_weight = WeightSumW'(sums.level_weight);
    level_extras = WordW'(sums.level_extras);
    shortfall = sums.shortfall;
  endfunction

  // Sums of a round sweep: the level sums are 0 after it
  function automatic void hold_round(input longint unsigned room_words,
                                     input longint unsigned extras, input longint unsigned weight,
                                     input longint unsigned count);
    room = WordW'(room_words);
    pending_extras = WordW'(extras);
    weight_sum = WeightSumW'(weight);
    open_count = (SlotW + 1)'(count);
    deficit_sum = '0;
    level_words = '0;
    level_weight = '0;
    level_extras = '0;
  endfunction

  // What a sweep's accumulators show while it runs
  function automatic void scramble_sums();
    room = WordW'($urandom);
    pending_extras = WordW'($urandom);
    weight_sum = WeightSumW'($urandom);
    open_count = (SlotW + 1)'($urandom);
    deficit_sum = DeficitSumW'({$urandom, $urandom});
    level_words = LevelWordsW'($urandom);
    level_weight = WeightSumW'($urandom);
    level_extras = WordW'($urandom);
  endfunction

  // The phases before the surplus part of a pass, which round control must ignore. The assured
  // sweep leaves its sums, and they hold until the surplus rounds start.
  task automatic other_phases(input sums_t sums);
    phase_e phases[3] = '{PhDrain, PhFixed, PhAssured};
    foreach (phases[index]) begin
      phase = phases[index];
      phase_start = 1'b1;
      tick();
      if (phase == PhAssured) scramble_sums();
      repeat ($urandom_range(2)) tick();
      if (phase == PhAssured) hold_sums(sums);
      sweep_done = 1'b1;
      tick();
    end
    repeat ($urandom_range(2)) tick();
    if (seen_round_start != 0 || seen_done != 0) begin
      errors++;
      $error("round control answered outside the surplus phase");
    end
  endtask

  // Population of the behavioural sweep

  bit              tc_valid        [NumTcont];
  bit              tc_monitor      [NumTcont];
  bit              tc_report       [NumTcont];
  int unsigned     tc_onu          [NumTcont];
  int unsigned     tc_weight       [NumTcont];
  int unsigned     tc_max          [NumTcont];
  int unsigned     tc_demand       [NumTcont];
  int              tc_deficit      [NumTcont];
  int              tc_deficit_start[NumTcont];
  int unsigned     tc_poll_age     [NumTcont];
  int unsigned     tc_words        [NumTcont];
  bit              tc_allocated    [NumTcont];
  int unsigned     tc_surplus      [NumTcont];
  bit              tc_competes     [NumTcont];
  int unsigned     tc_room_left    [NumTcont];
  int unsigned     tc_rank         [NumTcont];
  bit              tc_open_seen    [NumTcont];
  bit              onu_active      [  NumOnu];
  int unsigned     onu_overhead    [  NumOnu];
  bit              onu_ploam       [  NumOnu];
  bit              onu_open        [  NumOnu];
  bit              onu_counted     [  NumOnu];
  bit              onu_counted_l   [  NumOnu];

  population_e     population;
  int unsigned     min_grant;
  int unsigned     poll_interval;
  int unsigned     model_room;
  longint unsigned model_weight;
  longint unsigned model_extras;
  int unsigned     frame_prefix;
  int unsigned     frame_overhead;
  bit              model_shortfall;
  sums_t           frame_sums;
  int unsigned     cut_leaves;

  assign sp_min_grant = WordW'(min_grant);

  function automatic bit eligible(input int unsigned slot);
    return tc_valid[slot] && onu_active[tc_onu[slot]];
  endfunction

  function automatic slot_t view_of(input int unsigned slot);
    slot_t view;
    view.eligible = eligible(slot);
    view.monitor = tc_monitor[slot];
    view.weight = tc_weight[slot];
    view.demand = tc_demand[slot];
    view.maximum = tc_max[slot];
    view.words = tc_words[slot];
    view.allocated = tc_allocated[slot];
    view.poll_age = tc_poll_age[slot];
    view.deficit = tc_deficit[slot];
    view.deficit_start = tc_deficit_start[slot];
    return view;
  endfunction

  // Cost of a first allocation beyond its data words
  function automatic int unsigned extras_of(input int unsigned slot);
    int unsigned onu = tc_onu[slot];
    if (tc_allocated[slot]) return 0;
    return (tc_report[slot] ? DbruWords : 0) +
        (onu_open[onu] ? 0 : onu_overhead[onu] + (onu_ploam[onu] ? PloamWords : 0));
  endfunction

  function automatic void charge(input int unsigned slot, input int unsigned words);
    int unsigned onu = tc_onu[slot];
    if (!tc_allocated[slot] && !onu_open[onu]) begin
      frame_overhead += onu_overhead[onu] + (onu_ploam[onu] ? PloamWords : 0);
    end
    if (!tc_allocated[slot] && tc_report[slot]) frame_overhead += DbruWords;
    model_room -= words + extras_of(slot);
    tc_words[slot] += words;
    tc_allocated[slot] = 1;
    onu_open[onu] = 1;
    tc_poll_age[slot] = 0;
  endfunction

  // Extras owed by a slot, with the burst's overhead for the first slot of its ONU that is counted
  // while the burst is closed
  function automatic longint unsigned owed_extras(input int unsigned slot, input bit burst_open,
                                                  ref bit counted[NumOnu]);
    int unsigned onu = tc_onu[slot];
    longint unsigned words = 0;
    if (!tc_allocated[slot] && tc_report[slot]) words += DbruWords;
    if (!burst_open && !counted[onu]) begin
      words += onu_overhead[onu] + (onu_ploam[onu] ? PloamWords : 0);
      counted[onu] = 1;
    end
    return words;
  endfunction

  function automatic longint unsigned add_word(input longint unsigned sum,
                                               input longint unsigned words);
    return (sum + words > WordTop) ? WordTop : sum + words;
  endfunction

  function automatic void new_population(input population_e kind);
    population = kind;
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      onu_active[onu] = (kind == PopMixed) ? $urandom_range(5) != 0 : 1;
      onu_overhead[onu] = (kind == PopPlain) ?
          0 : (kind == PopSpread) ? $urandom_range(8) : $urandom_range(40);
    end
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      tc_valid[slot] = (kind == PopMixed) ? $urandom_range(7) != 0 : 1;
      tc_onu[slot]   = $urandom_range(NumOnu - 1);
      case (kind)
        PopProbe: tc_monitor[slot] = $urandom_range(1) != 0;
        PopPlain: tc_monitor[slot] = 1;
        default:  tc_monitor[slot] = $urandom_range(2) == 0;
      endcase
      tc_report[slot] = !tc_monitor[slot];
      case (kind)
        PopMixed: tc_weight[slot] = $urandom_range(3) == 0 ? 0 : $urandom_range(1, 255);
        PopProbe: tc_weight[slot] = $urandom_range(0, 3);
        PopSpread: tc_weight[slot] = $urandom_range(1, 4);
        PopCapped: tc_weight[slot] = $urandom_range(1, 3);
        PopNested, PopHeld: tc_weight[slot] = $urandom_range(1, 16);
        default: tc_weight[slot] = $urandom_range(1, 8);
      endcase
      case (kind)
        PopMixed, PopProbe: tc_max[slot] = pick_word(600);
        PopCapped: tc_max[slot] = (slot % 4 == 0) ? WordTop : $urandom_range(20, 120);

        // Maxima in four nested groups, and a few uncapped T-CONTs above them
        PopNested:
        tc_max[slot] = (slot % 5 == 4) ? WordTop : 40 * (1 << (slot % 5)) + $urandom_range(8);
        PopHeld: tc_max[slot] = (slot % 3 == 0) ? WordTop : $urandom_range(8, 60);
        default: tc_max[slot] = WordTop;
      endcase
      tc_deficit[slot]  = 0;
      tc_poll_age[slot] = slot % 8;
      tc_surplus[slot]  = 0;
    end
    case (kind)
      PopMixed:  min_grant = $urandom_range(1, 200);
      PopSpread: min_grant = $urandom_range(1, 8);
      PopHeld:   min_grant = $urandom_range(100, 300);
      default:   min_grant = 16;
    endcase
    poll_interval = (kind == PopProbe) ? $urandom_range(1, 4) : 8;
    tc_rank.shuffle();
  endfunction

  // A word near a point of interest, or an edge, or anything
  function automatic int unsigned pick_word(input int unsigned near);
    longint signed value;
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 1;
      2: return WordTop;
      3: return WordTop - 1;
      4, 5: begin
        value = longint'(near) + longint'($urandom_range(4)) - 2;
        return (value < 0) ? 0 : (value > WordTop) ? WordTop : int'(value);
      end
      6: return $urandom_range(64);
      default: return $urandom_range(WordTop);
    endcase
  endfunction

  // Everything the fixed and assured sweeps leave: grants, room, and the sums of the assured
  // sweep taken at the carried level
  function automatic void new_frame();
    int unsigned step;
    int unsigned words;
    longint unsigned finish_level;
    longint unsigned at_level;
    longint unsigned words_at_level;
    longint signed level_allowance;
    slot_t view;

    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      onu_open[onu]  = 0;
      onu_ploam[onu] = (population == PopMixed) && $urandom_range(3) == 0;
    end
    case (population)
      PopMixed: begin
        case ($urandom_range(
            19
        ))
          0: frame_prefix = FrameWords;
          1, 2: frame_prefix = $urandom_range(FrameWords);
          3, 4: frame_prefix = FrameWords - $urandom_range(1, 250);
          default: frame_prefix = 0;
        endcase
      end
      PopOverload: frame_prefix = ($urandom_range(1) != 0) ? $urandom_range(FrameWords / 2) : 0;
      default: frame_prefix = 0;
    endcase
    model_room = FrameWords - frame_prefix;
    frame_overhead = 0;
    step = $urandom_range(20, 45);
    model_shortfall = (population == PopMixed) && $urandom_range(9) == 0;

    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      tc_words[slot] = 0;
      tc_allocated[slot] = 0;
      if (tc_poll_age[slot] < 255) tc_poll_age[slot]++;
      case (population)
        PopMixed:
        tc_demand[slot] = ($urandom_range(2) == 0) ?
            0 : ($urandom_range(1) != 0) ? pick_word(300) : $urandom_range(3000);
        PopProbe: tc_demand[slot] = ($urandom_range(1) == 0) ? 0 : $urandom_range(1, 400);
        PopSpread: tc_demand[slot] = (tc_rank[slot] + 1) * step;
        default: tc_demand[slot] = WordTop;
      endcase
      if (!eligible(slot)) begin
        tc_deficit[slot] = 0;
        continue;
      end

      // Fixed and assured grants
      if (population inside {PopMixed, PopProbe, PopSpread} && $urandom_range(3) == 0) begin
        words = $urandom_range(tc_demand[slot] < tc_max[slot] ? tc_demand[slot] : tc_max[slot]);
        if (words > 200) words = $urandom_range(200);
        if (words + extras_of(slot) <= model_room) charge(slot, words);
      end
      tc_open_seen[slot] = onu_open[tc_onu[slot]];
    end

    // Sums of the assured sweep, in slot order. A slot at or past the resume pointer of an
    // unfinished round is taken at L + Q_f, except the slot whose turn is open.
    foreach (tc_deficit_start[slot]) tc_deficit_start[slot] = tc_deficit[slot];
    frame_sums = '{default: 0};
    frame_sums.shortfall = model_shortfall;
    frame_sums.room = model_room;
    finish_level = expected_finish();
    foreach (onu_counted[onu]) begin
      onu_counted[onu]   = 0;
      onu_counted_l[onu] = 0;
    end
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      view = view_of(slot);
      tc_competes[slot] = open_for_surplus(view);
      tc_room_left[slot] = 0;
      if (!tc_competes[slot]) continue;
      tc_room_left[slot] = int'(least(demand_left(view), maximum_left(view)));
      frame_sums.weight += tc_weight[slot];
      frame_sums.extras =
          add_word(frame_sums.extras, owed_extras(slot, tc_open_seen[slot], onu_counted));
      frame_sums.deficit_sum += tc_deficit[slot];
      at_level = (m_unfinished && slot >= m_pointer && !(slot == m_pointer && m_turn_open)) ?
          finish_level : m_level;
      level_allowance = allowance_at(view.deficit, view.weight, at_level);
      words_at_level = raised_candidate(view, level_allowance, min_grant);
      if (passes(view, words_at_level, min_grant)) begin
        frame_sums.level_words += level_share(view, level_allowance, words_at_level);
        frame_sums.level_extras =
            add_word(frame_sums.level_extras, owed_extras(slot, tc_open_seen[slot], onu_counted_l));
      end
      if (words_at_level < demand_left(view) && words_at_level < maximum_left(view)) begin
        frame_sums.level_weight += tc_weight[slot];
      end
    end
    model_weight = frame_sums.weight;
    model_extras = frame_sums.extras;
  endfunction

  // One surplus round over the population, at one or two cycles per slot, on the reference
  // rules of a visit. A finishing round passes over the slots below the resume pointer, which
  // still count towards the sums of the next round.
  task automatic sweep_round(input longint unsigned round_quantum, input bit probe_round,
                             input bit finish_round, output round_end_t result);
    int unsigned start;
    int unsigned extras;
    longint unsigned next_weight;
    longint unsigned next_extras;
    longint unsigned next_count;
    bit open_turn;
    bit unfit;
    bit drained;
    slot_t view;
    visit_t outcome;

    result = '{default: 0};
    drained = 0;
    start = finish_round ? m_pointer : 0;
    next_weight = 0;
    next_extras = 0;
    next_count = 0;
    foreach (onu_counted[onu]) onu_counted[onu] = 0;
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      if (aborted) break;
      if (drained) begin
        result.stopped = 1;
        break;
      end

      view  = view_of(slot);
      unfit = 0;
      if (slot < start) begin
        passed_visits++;
      end else begin
        extras = extras_of(slot);
        open_turn = finish_round && slot == start && round_turn_open;
        if (open_turn && open_for_surplus(view)) open_turns++;
        outcome = visit(
            view,
            round_quantum,
            min_grant,
            poll_interval,
            probe_round,
            open_turn,
            model_room,
            extras
        );
        if (outcome.held) held_visits++;
        kept_hits[outcome.kept]++;
        unfit = outcome.unfit;
        if (unfit) begin
          unfit_visits++;
          if (min_grant + extras > cut_leaves) cut_leaves = min_grant + extras;
        end
        if (outcome.alloc) begin
          charge(slot, outcome.data);
          if (outcome.open) tc_surplus[slot] += outcome.data;
        end
        tc_deficit[slot] = outcome.deficit;

        // Resume pointer: past a grant, onto a cut slot
        if (outcome.open && (outcome.alloc || outcome.cut)) begin
          m_pointer = outcome.cut ? slot : (slot + 1) % NumTcont;
          m_turn_open = outcome.cut;
          resume_valid = 1'b1;
          resume_slot = SlotW'(m_pointer);
          resume_cut = outcome.cut;
          resume_moves++;
        end
        result.cut = outcome.cut;

        // The rounds end the moment a whole grant brings the room to 0
        drained = outcome.open && outcome.alloc && !outcome.cut && model_room == 0;
        view = view_of(slot);
      end

      // Sums for the next round: W and n over the slots still open but one passed by for want of
      // room, E over those whose candidate on their deficit alone passes the minimum-grant test
      if (!result.cut && !unfit && open_for_surplus(view)) begin
        next_weight += view.weight;
        next_count++;
        if (owes_next_round(view, min_grant)) begin
          next_extras =
              add_word(next_extras, owed_extras(slot, onu_open[tc_onu[slot]], onu_counted));
        end
      end

      // A cut ends the rounds, which the sweep reports as a weight sum of 0
      room = WordW'(model_room);
      weight_sum = result.cut ? '0 : WeightSumW'(next_weight);
      open_count = (SlotW + 1)'(next_count);
      pending_extras = WordW'(next_extras);
      if (slot >= start) repeat ($urandom_range(1, 2)) tick();
      if (result.cut) begin
        result.stopped = 1;
        break;
      end
    end
    result.room   = model_room;
    result.weight = result.cut ? 0 : next_weight;
    result.count  = next_count;
    result.extras = next_extras;
    model_weight  = result.weight;
    model_extras  = result.extras;
  endtask

  // A round sweep made up from a plan, with moves of the resume pointer along the way
  task automatic planned_round(input round_end_t plan, input bit finish_round,
                               output round_end_t result);
    int unsigned start;
    int unsigned steps;
    int unsigned slot;

    result = plan;
    start  = finish_round ? m_pointer : 0;
    steps  = $urandom_range(1, 4);
    slot   = start;
    for (int unsigned step = 0; step < steps && !aborted; step++) begin
      scramble_sums();
      if ($urandom_range(1) != 0 && slot < NumTcont) begin
        slot = slot + $urandom_range(NumTcont - slot - 1);
        m_pointer = (slot + 1) % NumTcont;
        m_turn_open = 0;
        resume_valid = 1'b1;
        resume_slot = SlotW'(m_pointer);
        resume_cut = 1'b0;
        resume_moves++;
      end
      tick();
    end
    if (aborted) return;
    if (plan.cut) begin
      m_pointer = $urandom_range(NumTcont - 1);
      m_turn_open = 1;
      resume_valid = 1'b1;
      resume_slot = SlotW'(m_pointer);
      resume_cut = 1'b1;
      tick();
    end
  endtask

  // Made-up sweep results: room, weight sum and extras around their edges
  function automatic longint unsigned pick_room();
    case ($urandom_range(
        7
    ))
      0: return 1;
      1: return 2;
      2: return WordTop;
      3: return WordTop - $urandom_range(1, 3);
      4: return $urandom_range(1, 64);
      default: return $urandom_range(1, WordTop);
    endcase
  endfunction

  function automatic longint unsigned pick_weight(input longint unsigned room_words);
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 1;
      2: return WeightSumTop;
      3: return WeightSumTop - $urandom_range(1, 3);
      4: return room_words;
      5: return room_words + 1;
      6: return (room_words > 1) ? room_words - 1 : 1;
      7: return $urandom_range(1, 300);
      default: return $urandom_range(1, int'(WeightSumTop));
    endcase
  endfunction

  function automatic longint unsigned pick_extras(input longint unsigned room_words);
    case ($urandom_range(
        7
    ))
      0, 1: return 0;
      2: return room_words;
      3: return (room_words + 3 < WordTop) ? room_words + $urandom_range(1, 3) : WordTop;
      4: return (room_words > 0) ? $urandom_range(int'(room_words) - 1) : 0;
      5: return WordTop;
      default: return $urandom_range(WordTop);
    endcase
  endfunction

  function automatic round_end_t pick_round_end();
    round_end_t plan;
    case ($urandom_range(
        7
    ))
      0: begin
        plan.room   = 0;
        plan.weight = pick_weight(1);
      end
      1: begin
        plan.room   = pick_room();
        plan.weight = 0;
      end
      default: begin
        plan.room   = pick_room();
        plan.weight = pick_weight(plan.room);
      end
    endcase
    plan.extras = pick_extras(plan.room);
    plan.count = ($urandom_range(3) == 0) ? NumTcont : $urandom_range(NumTcont);
    plan.stopped = (plan.room == 0 || plan.weight == 0) && $urandom_range(1) != 0;
    plan.cut = plan.stopped && $urandom_range(1) != 0;
    return plan;
  endfunction

  // Sums of an assured sweep around the carried level: the level's words and extras below, at
  // or above the room, level weight 0 or not, deficits that eat the room, and extremes
  function automatic sums_t pick_sums();
    sums_t sums;
    longint unsigned need;
    sums.shortfall = $urandom_range(15) == 0;
    sums.room = ($urandom_range(15) == 0) ? 0 : pick_room();
    sums.extras = pick_extras(sums.room);
    sums.weight = ($urandom_range(9) == 0) ? 0 : pick_weight(sums.room);
    case ($urandom_range(
        5
    ))
      0: sums.deficit_sum = 0;
      1: sums.deficit_sum = DeficitSumTop - $urandom_range(3);
      2: sums.deficit_sum = 256 * longint'(sums.room) + longint'($urandom_range(300)) - 150;
      3: sums.deficit_sum = -longint'(sums.weight) * longint'($urandom_range(128));
      default: sums.deficit_sum = sums.weight * $urandom_range(255);
    endcase
    if (sums.deficit_sum > longint'(DeficitSumTop)) sums.deficit_sum = $urandom_range(1000);
    case ($urandom_range(
        5
    ))
      0: sums.level_weight = 0;
      1: sums.level_weight = 1;
      2: sums.level_weight = WeightSumTop;
      default: sums.level_weight = (sums.weight > 0) ? $urandom_range(1, int'(sums.weight)) : 0;
    endcase
    sums.level_extras = pick_extras(sums.room);
    // 256 E_L + F, in 1/256 of a word, around 256 R
    case ($urandom_range(
        7
    ))
      0: need = 256 * sums.room;
      1: need = 256 * sums.room + $urandom_range(1, 300);
      2: need = (sums.room > 2) ? 256 * sums.room - $urandom_range(1, 300) : 0;
      3: need = LevelWordsTop + 256 * WordTop;
      4: need = 256 * sums.level_extras;
      default: need = 256 * sums.level_extras + $urandom_range(512 * int'(sums.room) + 1);
    endcase
    if (need < 256 * sums.level_extras) need = 256 * sums.level_extras;
    sums.level_words = need - 256 * sums.level_extras;
    if (sums.level_words > LevelWordsTop) sums.level_words = LevelWordsTop;
    return sums;
  endfunction

  // One pass of the surplus phase with the reference beside it. A behavioural pass runs the
  // rounds on the population; otherwise every round ends as planned, and after the plan at
  // random. Returns the quantum of the first fresh round and the largest round quantum.
  task automatic surplus_pass(input bit behavioural, input sums_t sums, input round_end_t plan[$],
                              input bit may_abandon, output longint unsigned first_quantum,
                              output longint unsigned largest_quantum, output bit ran_out);
    int unsigned rounds;
    int unsigned sizing_start;
    int unsigned latency;
    longint unsigned expect_quantum;
    longint unsigned sized_first;
    first_rule_e rule;
    longint unsigned level_start;
    round_end_t outcome;
    bit pass_unfinished;
    bit finish_round;
    bit probe_round;
    bit fresh_seen;
    bit skipped;
    bit more;
    int unsigned fresh_rounds;

    seen_round_start = 0;
    cut_leaves = 0;
    seen_done = 0;
    seen_quantum = 0;
    seen_quantum_first = 0;
    first_quantum = 0;
    largest_quantum = 0;
    ran_out = 0;
    aborted = 0;
    pass_launches = 0;
    other_phases(sums);

    pass_ticks = 0;
    abandon_tick = (may_abandon && $urandom_range(29) == 0) ? $urandom_range(1, 120) : 0;
    pass_unfinished = m_unfinished;
    level_start = m_level;
    sized_first = sp_ref::first_quantum(
        m_level,
        sums.room,
        sums.extras,
        sums.weight,
        sums.deficit_sum,
        sums.level_words,
        sums.level_weight,
        sums.level_extras
    );
    rule = first_rule(m_level, sums.room, sums.level_words, sums.level_weight, sums.level_extras);
    phase = PhSurplus;
    phase_start = 1'b1;
    pass_active = 1;
    tick();

    rounds = 0;
    fresh_rounds = 0;
    fresh_seen = 0;
    skipped = sums.shortfall || sums.room == 0;
    if (skipped) begin
      skipped_passes++;
      wait_for(seen_done, 1, StartWatchdog, "done of a skipped pass");
      checks++;
      if (!aborted && (seen_round_start != 0 || seen_quantum != 1 || seen_quantum_first != 0)) begin
        errors++;
        $error("skipped pass: %0d round starts, %0d quantum reports, last %0d", seen_round_start,
               seen_quantum, seen_quantum_first);
      end
    end else begin
      more = 1;
      sizing_start = pass_ticks;
      while (more && !aborted) begin
        finish_round = rounds == 0 && pass_unfinished;
        probe_round  = !finish_round && !fresh_seen;
        if (finish_round) expect_quantum = m_saved;
        else if (probe_round) expect_quantum = sized_first;
        else
          expect_quantum = later_quantum(
              outcome.room, outcome.extras, outcome.weight, outcome.count
          );
        if (!finish_round && fresh_rounds == MaxRounds - 1 && outcome.room >= min_grant) begin
          expect_quantum = last_round_quantum(expect_quantum, min_grant);
        end
        launch_quantum = expect_quantum;
        if (expect_quantum > largest_quantum) largest_quantum = expect_quantum;
        if (finish_round) finishing_rounds++;
        if (probe_round && pass_unfinished) fresh_after_finishing++;
        if (probe_round) rule_hits[rule]++;
        if (!finish_round && fresh_rounds > 0) later_rounds[fresh_rounds]++;

        wait_for(seen_round_start, rounds + 1, StartWatchdog, "round start");
        if (aborted) break;
        latency = pass_ticks - sizing_start;
        if (latency > latency_worst) latency_worst = latency;
        if (rounds == 0 && latency > latency_first_worst) latency_first_worst = latency;
        checks++;
        if (seen_finishing != finish_round || seen_probing != probe_round ||
            seen_quantum_value != expect_quantum) begin
          errors++;
          $error("round %0d started finishing %b probing %b with quantum %0d, %s %b %b %0d %s",
                 rounds + 1, seen_finishing, seen_probing, seen_quantum_value, "expected",
                 finish_round, probe_round, expect_quantum,
                 $sformatf("(L %0d R %0d E %0d W %0d S %0d F %0d W_L %0d E_L %0d, rule %s)",
                           level_start, sums.room, sums.extras, sums.weight, sums.deficit_sum,
                           sums.level_words, sums.level_weight, sums.level_extras, rule.name()));
        end
        if (probe_round) first_quantum = expect_quantum;
        if (!finish_round) fresh_seen = 1;
        if (!finish_round) fresh_rounds++;

        // The sweep of the round, then what it leaves
        if (behavioural) begin
          sweep_round(expect_quantum, probe_round, finish_round, outcome);
        end else begin
          planned_round((plan.size() > 0) ? plan.pop_front() : pick_round_end(), finish_round,
                        outcome);
        end
        if (aborted) break;
        rounds++;
        repeat ($urandom_range(
            2
        )) begin
          scramble_sums();
          tick();
        end
        if (aborted) break;
        checks++;
        if (level !== QuantumW'(m_level)) begin
          errors++;
          $error("round %0d: level %0d, expected %0d", rounds, level, m_level);
        end
        hold_round(outcome.room, outcome.extras, outcome.weight, outcome.count);
        round_stopped = outcome.stopped;
        sweep_done = 1'b1;
        m_unfinished = outcome.stopped;
        round_running = 0;
        sizing_start = pass_ticks;
        tick();
        if (outcome.cut) cut_passes++;
        else if (outcome.stopped || outcome.room == 0) drained_passes++;
        ran_out = outcome.cut || outcome.room == 0;
        more = !outcome.stopped && outcome.room > 0 && outcome.weight > 0 &&
            fresh_rounds < MaxRounds;
      end
      if (!aborted) wait_for(seen_done, 1, StartWatchdog, "done");
      if (!aborted) begin
        if (!fresh_seen) finishing_only++;
        checks++;
        if (seen_quantum != 1 || seen_quantum_first != first_quantum) begin
          errors++;
          $error("pass: %0d quantum reports, last %0d, expected one of %0d", seen_quantum,
                 seen_quantum_first, first_quantum);
        end
      end
    end

    // Nothing more once the pass has ended, or been abandoned
    pass_active = 0;
    round_running = 0;
    phase = aborted ? PhIdle : PhPack;
    repeat (aborted ? 40 : 2) tick();
    if (aborted) begin
      aborted_passes++;
      checks += 2;
      if (seen_done != 0) begin
        errors++;
        $error("done after abandon");
      end

      // QUANTUM keeps its value when a pass that runs rounds is abandoned before its first fresh
      // round starts
      if (!skipped && !fresh_seen && seen_quantum != 0) begin
        errors++;
        $error("quantum reported as %0d by a pass abandoned before its first fresh round",
               seen_quantum_first);
      end
      if (!fresh_seen) abandoned_before_fresh++;
    end else begin
      round_hist[rounds]++;
      checks++;
      if (seen_done != 1 || seen_round_start != rounds) begin
        errors++;
        $error("pass: %0d done, %0d round starts for %0d rounds", seen_done, seen_round_start,
               rounds);
      end
    end
  endtask

  // Round control over random sums, with rounds that end as they may
  task automatic run_size();
    longint unsigned first;
    longint unsigned largest;
    bit ran_out;
    first_rule_e rule;
    round_end_t none[$];
    for (int unsigned pass = 0; pass < SizePasses; pass++) begin
      surplus_pass(0, pick_sums(), none, 1, first, largest, ran_out);
    end
    report_control("size");
    foreach (rule_hits[index]) begin
      rule = first_rule_e'(index);
      $display("size: first fresh rounds by %s: %0d", rule.name(), rule_hits[index]);
      if (rule_hits[index] == 0) begin
        errors++;
        $error("size: no first fresh round sized by %s", rule.name());
      end
    end
  endtask

  function automatic void report_control(input string label);
    $display("%s: skipped %0d, abandoned %0d (%0d before the first fresh round), %s %0d, %s %0d",
             label, skipped_passes, aborted_passes, abandoned_before_fresh, "ended by a cut",
             cut_passes, "by the room", drained_passes);
    $display("%s: finishing rounds %0d (%0d alone, %0d followed by a fresh round)", label,
             finishing_rounds, finishing_only, fresh_after_finishing);
    foreach (round_hist[count]) begin
      $display("%s: %0d rounds in %0d passes", label, count, round_hist[count]);
    end
    $display("%s: later rounds %0d, %0d, %0d, %0d; a round started at most %0d cycles after %s",
             label, later_rounds[1], later_rounds[2], later_rounds[3], later_rounds[4],
             latency_worst, "its sizing began");
    $display("%s: a pass's first round started at most %0d cycles after the pass start", label,
             latency_first_worst);
    if (skipped_passes == 0 || aborted_passes == 0 || cut_passes == 0 || drained_passes == 0 ||
        finishing_rounds == 0 || finishing_only == 0 || fresh_after_finishing == 0 ||
        round_hist[1] == 0 || round_hist[MaxRounds] == 0 || round_hist[MaxRounds+1] == 0 ||
        later_rounds[MaxRounds-1] == 0) begin
      errors++;
      $error("%s: some kind of pass never ran", label);
    end
  endfunction

  // Directed passes

  function automatic sums_t assured(
      input longint unsigned room_words, input longint unsigned extras,
      input longint unsigned weight, input longint signed deficits, input longint unsigned words,
      input longint unsigned short_weight, input longint unsigned level_extras_words);
    sums_t sums;
    sums.shortfall = 0;
    sums.room = room_words;
    sums.extras = extras;
    sums.weight = weight;
    sums.deficit_sum = deficits;
    sums.level_words = words;
    sums.level_weight = short_weight;
    sums.level_extras = level_extras_words;
    return sums;
  endfunction

  function automatic round_end_t ended(input longint unsigned room_words,
                                       input longint unsigned extras, input longint unsigned weight,
                                       input bit stopped, input bit cut);
    round_end_t plan;
    plan.room = room_words;
    plan.extras = extras;
    plan.weight = weight;
    plan.stopped = stopped;
    plan.cut = cut;
    return plan;
  endfunction

  // A directed pass: its first fresh quantum and its rounds against the numbers worked by hand
  task automatic directed(input string label, input sums_t sums, ref round_end_t plan[$],
                          input longint unsigned quantum_want, input longint unsigned level_want);
    longint unsigned first;
    longint unsigned largest;
    bit ran_out;
    surplus_pass(0, sums, plan, 0, first, largest, ran_out);
    plan.delete();
    checks += 2;
    if (first != quantum_want) begin
      errors++;
      $error("%s: the reference sized the first fresh round at %0d, worked by hand %0d", label,
             first, quantum_want);
    end
    if (m_level != level_want) begin
      errors++;
      $error("%s: the reference carried level %0d, worked by hand %0d", label, m_level, level_want);
    end
    $display("level: %s, quantum %0d, level %0d", label, first, m_level);
  endtask

  // Put the carried level at a value up to 256 (2^16 - 1) with a pass of one round sized by the
  // fallback rule: F over 256 R, W_L = 0, W = 1, E = 0 and S = 256 R - target
  task automatic set_level(input longint unsigned target);
    round_end_t plan[$];
    sums_t sums;
    plan.push_back(ended(0, 0, 0, 0, 0));
    sums = assured(WordTop, 0, 1, 256 * WordTop - target, 256 * (WordTop + 1), 0, 0);
    directed($sformatf("level set to %0d", target), sums, plan, target, target);
  endtask

  task automatic run_level();
    round_end_t plan[$];
    longint unsigned big;
    sums_t sums;

    // The worked example of the specification: the first map after reset, the step down, the
    // step up, and then a population that stays at the level. F is in 1/256 of a word. Every
    // capped slot adds 2,560 to F and keeps a deficit of 0, because its excess in every pass is
    // above half its maximum.
    plan.push_back(ended(16_992, 0, 24, 0, 0));
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("example, first map", assured(38_880, 11_264, 1024, 0, 0, 0, 0), plan, 6_904, 188_152);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("example, second map", assured(38_880, 11_264, 1024, 24 * 248, 7_081_600, 24, 11_264),
             plan, 187_656, 187_656);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("example, third map", assured(
             38_880, 11_264, 1024, 0, 2_560_000 + 24 * 187_656, 24, 11_264), plan, 187_904,
             187_904);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("example, fourth map", assured(
             38_880, 11_264, 1024, 0, 2_560_000 + 24 * 187_904, 24, 11_264), plan, 187_904,
             187_904);

    // Step up with a fraction in F, and a step up past the top of the field
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("step up", assured(1000, 10, 40, 0, 256 * 700 + 5, 3, 90), plan,
             187_904 + (256 * 210 - 5) / 3, 187_904 + (256 * 210 - 5) / 3);
    set_level(UnitMax - 1000);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("step up saturated", assured(WordTop, 0, 5, 0, 0, 1, 0), plan, UnitMax, UnitMax);

    // Signed step down, rounded up, with E_L above R, and floored at 0
    set_level(5000);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("step down", assured(100, 0, 7, 0, 256 * 101 + 6, 7, 3), plan,
             5000 - (256 * 4 + 6 + 6) / 7, 5000 - (256 * 4 + 6 + 6) / 7);
    set_level(5000);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("step down with E_L above R", assured(100, 0, 7, 0, 0, 64, 101), plan, 5000 - 256 / 64,
             5000 - 256 / 64);
    set_level(5000);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("step down floored at 0", assured(100, 0, 7, 0, LevelWordsTop, 1, WordTop), plan, 0,
             0);
    set_level(5000);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("step down to exactly 0", assured(100, 0, 70, 0, 25_600 + 320_000, 64, 0), plan, 0, 0);

    // W_L = 0 both ways: the level stays when its words fit, else the fallback
    set_level(70_000);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("W_L = 0, words fit", assured(500, 20, 9, 0, 256 * 480, 0, 20), plan, 70_000, 70_000);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("W_L = 0, words over the room", assured(500, 20, 9, 1000, 256 * 480 + 1, 0, 20), plan,
             (256 * 480 - 1000) / 9, (256 * 480 - 1000) / 9);

    // L = 0 takes the fallback even with level sums that would step
    set_level(0);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("L = 0", assured(300, 44, 5, 17, 25_600, 5, 10), plan, (256 * 256 - 17) / 5,
             (256 * 256 - 17) / 5);

    // Fallback floored at 0: E above R, and S above 256 (R - E)
    set_level(0);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("fallback with E above R", assured(300, 301, 5, 0, 0, 0, 0), plan, 0, 0);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("fallback with S above 256 (R - E)", assured(300, 100, 5, 256 * 200 + 1, 0, 0, 0),
             plan, 0, 0);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("fallback with W = 0", assured(300, 0, 0, 0, 0, 0, 0), plan, 0, 0);

    // Later rounds: floor(256 (R - E) / W), 0 when E reaches R, and the level adds up to its top
    set_level(0);
    plan.push_back(ended(1000, 10, 3, 0, 0));
    plan.push_back(ended(1000, 1000, 3, 0, 0));
    plan.push_back(ended(1000, 0, 1, 0, 0));
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("later rounds", assured(2000, 0, 7, 0, 0, 0, 0), plan, 256 * 2000 / 7,
             256 * 2000 / 7 + 256 * 990 / 3 + 0 + 256 * 1000);
    set_level(0);
    plan.push_back(ended(1000, 10, 3, 0, 0));
    plan.push_back(ended(1000, 1000, 3, 0, 0));
    plan.push_back(ended(100, 0, 50, 0, 0));
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("last round at G", assured(2000, 0, 7, 0, 0, 0, 0), plan, 256 * 2000 / 7,
             256 * 2000 / 7 + 256 * 990 / 3 + 0 + 256 * MinGrantDefault);
    set_level(0);
    plan.push_back(ended(WordTop, 0, 1, 0, 0));
    plan.push_back(ended(WordTop, 0, 1, 0, 0));
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("level saturated", assured(WordTop, 0, 1, 0, 0, 0, 0), plan, 256 * WordTop, UnitMax);

    // A pass that runs no round keeps the level, and reports a quantum of 0
    set_level(12_345);
    sums = assured(100, 0, 1, 0, 0, 0, 0);
    sums.shortfall = 1;
    directed("shortfall", sums, plan, 0, 12_345);
    directed("no room", assured(0, 0, 1, 0, 0, 0, 0), plan, 0, 12_345);

    // An unfinished round: the finishing round runs at its saved quantum and sets the level,
    // the first fresh round comes from the assured sums, and level_finish is L + Q_f
    set_level(9000);
    plan.push_back(ended(0, 0, 0, 1, 1));
    directed("round cut", assured(900, 0, 1, 256 * 900 - 9000, 0, 0, 1), plan, 9000, 9000);
    plan.push_back(ended(300, 0, 2, 0, 0));
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("finishing round, then a fresh one", assured(400, 0, 4, 0, 25_600, 4, 0), plan,
             9000 + 256 * 300 / 4, 9000 + 9000 + 256 * 300 / 4);
    big = 9000 + 9000 + 256 * 300 / 4;
    plan.push_back(ended(0, 0, 0, 1, 0));
    directed("round stopped by the room", assured(900, 0, 3, 0, 256 * 900, 3, 0), plan, big, big);
    plan.push_back(ended(0, 0, 0, 1, 1));
    directed("finishing round cut again", assured(500, 0, 3, 0, 0, 0, 0), plan, 0, big);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("finishing round alone", assured(500, 0, 3, 0, 0, 0, 0), plan, 0, big);

    // level_finish at its top
    set_level(UnitMax - 1000);
    plan.push_back(ended(0, 0, 0, 1, 1));
    directed("level_finish saturated", assured(WordTop, 0, 1, 0, 0, 1, 0), plan, UnitMax, UnitMax);
    plan.push_back(ended(0, 0, 0, 0, 0));
    directed("finishing round at the top", assured(WordTop, 0, 1, 0, 0, 1, 0), plan, 0, UnitMax);
  endtask

  // Whole passes on populations through the behavioural sweep
  task automatic run_rounds();
    longint unsigned first;
    longint unsigned largest;
    bit ran_out;
    round_end_t none[$];
    for (int unsigned pass = 0; pass < RoundPasses; pass++) begin
      if (pass % PopulationPasses == 0) begin
        new_population(population_e'((pass / PopulationPasses) % NumPopulations));
      end
      new_frame();
      surplus_pass(1, frame_sums, none, 1, first, largest, ran_out);
    end
    report_control("rounds");
    $display("rounds: %0d open turns, %0d held visits, %0d resume moves, %0d slots passed over, %s",
             open_turns, held_visits, resume_moves, passed_visits,
             $sformatf("%0d passed by for want of room", unfit_visits));
    if (open_turns == 0 || held_visits == 0 || passed_visits == 0 || unfit_visits == 0) begin
      errors++;
      $error(
          "rounds: no open turn, held visit, passed-over slot or slot passed by for want of room");
    end
    report_kept("rounds", 1);
  endtask

  // Every case of what a slot at its maximum with demand left keeps
  function automatic void report_kept(input string label, input bit required);
    kept_e kept;
    for (int unsigned index = KeptRest; index < NumKept; index++) begin
      kept = kept_e'(index);
      $display("%s: deficits kept at the maximum by %s: %0d", label, kept.name(), kept_hits[index]);
      if (required && kept_hits[index] == 0) begin
        errors++;
        $error("%s: no deficit kept at the maximum by %s", label, kept.name());
      end
    end
  endfunction

  // Surplus of every T-CONT in every window of FairFrames frames against its weighted share.
  // A frame's share of a T-CONT is its max-min fair part of the surplus given to all T-CONTs in
  // that frame, from its weight and the words its demand and maximum leave at the start of the
  // surplus rounds. One quantum of a T-CONT is the larger of its weight times the largest round
  // quantum of the window and the minimum grant. From the second frame on, every map must also
  // grant at least 99% of the words not spent on overhead, PLOAMu and DBRu words.
  task automatic run_fairness(input population_e kind, input string label, output real worst_quanta,
                              output real worst_fill);
    longint unsigned first_quantum;
    longint unsigned pass_largest;
    int unsigned weights[];
    int unsigned caps[];
    real fair[];
    bit ran_out;
    int unsigned earlier[NumTcont];
    int unsigned given[FairRun][NumTcont];
    real owed[FairRun][NumTcont];
    longint unsigned frame_quantum[FairRun];
    longint unsigned run_total;
    longint unsigned frame_total;
    longint unsigned largest_quantum;
    longint unsigned got;
    real share;
    real deviation;
    real one_quantum;
    real allowed;
    real fill;
    int unsigned cut_excused;
    int unsigned worst_slot;
    int unsigned worst_start;
    real worst_words;
    real worst_share;
    round_end_t none[$];

    new_population(kind);
    run_total = 0;
    worst_fill = 1.0;
    cut_excused = 0;
    weights = new[NumTcont];
    caps = new[NumTcont];
    for (int unsigned frame = 0; frame < FairRun; frame++) begin
      earlier = tc_surplus;
      new_frame();
      for (int unsigned slot = 0; slot < NumTcont; slot++) begin
        weights[slot] = tc_competes[slot] ? tc_weight[slot] : 0;
        caps[slot] = tc_competes[slot] ? tc_room_left[slot] : 0;
      end
      surplus_pass(1, frame_sums, none, 0, first_quantum, pass_largest, ran_out);
      frame_quantum[frame] = pass_largest;
      for (int unsigned slot = 0; slot < NumTcont; slot++) begin
        given[frame][slot] = tc_surplus[slot] - earlier[slot];
        run_total += given[frame][slot];
      end
      frame_total = 0;
      for (int unsigned slot = 0; slot < NumTcont; slot++) frame_total += given[frame][slot];
      fair_split(weights, caps, frame_total, fair);
      for (int unsigned slot = 0; slot < NumTcont; slot++) owed[frame][slot] = fair[slot];

      // Fill of the map
      // A slot passed by for want of room may leave up to G and one burst's extras. The held
      // population has G at 100 to 300 words of 4,000, so its maps that end so are checked
      // against that bound instead.
      fill = 1.0 - real'(model_room) / real'(FrameWords - frame_prefix - frame_overhead);
      if (frame > 0 && fill < 0.99 && kind == PopHeld && model_room < cut_leaves) begin
        cut_excused++;
      end else if (frame > 0 && fill < worst_fill) begin
        worst_fill = fill;
      end
      if ($test$plusargs("trace")) begin
        $display("fairness %s: frame %0d, quanta %0d first %0d, level %0d, %0d words left, %s",
                 label, frame, pass_largest, first_quantum, m_level, model_room,
                 $sformatf("fill %0.2f%%, unfinished %b", 100.0 * fill, m_unfinished));
      end
    end

    // Guard against a run that measures nothing
    if (run_total == 0) begin
      errors++;
      $error("fairness %s: no surplus given in %0d frames", label, FairRun);
    end

    worst_quanta = 0.0;
    worst_words  = 0.0;
    worst_slot   = 0;
    worst_start  = 0;
    worst_share  = 0.0;
    for (int unsigned start = 0; start + FairFrames <= FairRun; start++) begin
      largest_quantum = 0;
      for (int unsigned frame = start; frame < start + FairFrames; frame++) begin
        if (frame_quantum[frame] > largest_quantum) largest_quantum = frame_quantum[frame];
      end
      for (int unsigned slot = 0; slot < NumTcont; slot++) begin
        if (tc_weight[slot] == 0) continue;
        got   = 0;
        share = 0.0;
        for (int unsigned frame = start; frame < start + FairFrames; frame++) begin
          got += given[frame][slot];
          share += owed[frame][slot];
        end
        deviation = real'(got) - share;
        if (deviation < 0.0) deviation = -deviation;
        one_quantum = real'(tc_weight[slot]) * real'(largest_quantum) / 256.0;
        if (one_quantum < real'(min_grant)) one_quantum = real'(min_grant);
        allowed = one_quantum;
        if (deviation / allowed > worst_quanta) begin
          worst_quanta = deviation / allowed;
          worst_words  = deviation;
          worst_slot   = slot;
          worst_start  = start;
          worst_share  = share;
        end
      end
    end
    $display(
        "fairness %s: worst %0.2f of the bound, slot %0d weight %0d maximum %0d, frames %0d to %0d",
        label, worst_quanta, worst_slot, tc_weight[worst_slot], tc_max[worst_slot], worst_start,
        worst_start + FairFrames - 1);
    $display("fairness %s:   %0.1f words off a share of %0.1f; worst fill %0.2f%%, %0d %s", label,
             worst_words, worst_share, 100.0 * worst_fill, cut_excused,
             "maps left less than G and the extras of a slot passed by for want of room");
  endtask

  task automatic run_fair();
    string labels[5] = '{"overheads", "no overheads", "capped", "nested maxima", "held"};
    population_e kinds[5] = '{PopOverload, PopPlain, PopCapped, PopNested, PopHeld};
    real worst;
    real fill;
    foreach (kinds[index]) begin
      run_fairness(kinds[index], labels[index], worst, fill);
      checks += 2;
      if (worst > 1.0) begin
        errors++;
        $error("fairness %s: a T-CONT is %0.2f times its bound from its weighted share",
               labels[index], worst);
      end
      if (fill < 0.99) begin
        errors++;
        $error("fairness %s: a map granted only %0.2f%% of its room", labels[index], 100.0 * fill);
      end
    end
    report_kept("fair", 0);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    phase = PhIdle;
    phase_start = 1'b0;
    abandon = 1'b0;
    sweep_done = 1'b0;
    hold_round(0, 0, 0, 0);
    round_stopped = 1'b0;
    shortfall = 1'b0;
    resume_valid = 1'b0;
    resume_slot = '0;
    resume_cut = 1'b0;
    m_level = 0;
    m_level_alt = 0;
    m_level_loose = 0;
    m_unfinished = 0;
    m_saved = 0;
    m_pointer = 0;
    m_turn_open = 0;
    round_turn_open = 0;
    launch_quantum = 0;
    pass_active = 0;
    round_running = 0;
    latency_worst = 0;
    latency_first_worst = 0;
    skipped_passes = 0;
    aborted_passes = 0;
    abandoned_before_fresh = 0;
    cut_passes = 0;
    drained_passes = 0;
    open_turns = 0;
    held_visits = 0;
    resume_moves = 0;
    finishing_rounds = 0;
    finishing_only = 0;
    fresh_after_finishing = 0;
    passed_visits = 0;
    unfit_visits = 0;
    foreach (kept_hits[index]) kept_hits[index] = 0;
    foreach (round_hist[index]) round_hist[index] = 0;
    foreach (later_rounds[index]) later_rounds[index] = 0;
    foreach (rule_hits[index]) rule_hits[index] = 0;
    foreach (tc_rank[slot]) tc_rank[slot] = slot;
    min_grant = MinGrantDefault;
    poll_interval = PollIntervalDefault;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();

    case (test_name)
      "sp_arith": run_rounds();
      "sp_size":  run_size();
      "sp_level": run_level();
      "sp_fair":  run_fair();
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase

    // A test name that runs nothing must not pass
    if (checks == 0) begin
      errors++;
      $error("no checks ran for test %s", test_name);
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
