// Unit test of the surplus rounds and their per-slot steps

module tb;
  import olv_pkg::*;
  import sp_ref::*;

  localparam int unsigned NumTcont = 16;
  localparam int unsigned NumOnu = 4;
  localparam int unsigned FrameWords = 4000;
  localparam int unsigned MaxRounds = 4;
  localparam int unsigned ArithCases = 100000;
  localparam int unsigned RoundPasses = 3000;
  localparam int unsigned PopulationPasses = 40;
  localparam int unsigned FairFrames = 64;
  localparam int unsigned FairRun = 3 * FairFrames;
  localparam int unsigned StartTimeout = 40;
  localparam int unsigned WordMax = (1 << WordW) - 1;
  localparam int unsigned DeficitTop = (1 << DeficitW) - 1;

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
    PopLadder,
    PopCapped
  } population_e;

  localparam int unsigned NumPopulations = 7;
  localparam int unsigned WatchdogCycles = 5_000_000;
  localparam int unsigned SizePasses = 4000;
  localparam int unsigned SizeLatencyMax = WordW + 3;
  localparam int unsigned WeightSumMax = (1 << WeightSumW) - 1;
  localparam int unsigned LadderSlots = 8;

  logic                       clk;
  logic                       rst_n;
  int unsigned                errors;
  int unsigned                checks;
  string                      test_name;

  // Per-slot steps

  tc_conf_t                   a_conf;
  logic                       a_eligible;
  tc_state_t                  a_state;
  logic        [   WordW-1:0] a_quantum;
  logic                       a_first;
  sched_t                     a_sched;
  sp_offer_t                  a_offer;
  logic        [DeficitW-1:0] a_deficit;
  room_t                      a_room;
  sp_grant_t                  a_grant;

  olv_sp_stage #(
      .Config(TbConfig)
  ) u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .conf       (a_conf),
      .eligible   (a_eligible),
      .state      (a_state),
      .quantum    (a_quantum),
      .first_round(a_first),
      .sched      (a_sched),
      .offer      (a_offer)
  );

  olv_sp_grant #(
      .Config(TbConfig)
  ) u_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .offer    (a_offer),
      .deficit  (a_deficit),
      .room     (a_room),
      .min_grant(a_sched.min_grant),
      .grant    (a_grant)
  );

  // A word near a point of interest, or an edge, or anything
  function automatic int unsigned pick_word(input int unsigned near);
    longint signed value;
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 1;
      2: return WordMax;
      3: return WordMax - 1;
      4, 5: begin
        value = longint'(near) + longint'($urandom_range(4)) - 2;
        return (value < 0) ? 0 : (value > WordMax) ? WordMax : int'(value);
      end
      6: return $urandom_range(64);
      default: return $urandom_range(WordMax);
    endcase
  endfunction

  function automatic int unsigned pick_deficit();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return DeficitTop;
      2: return DeficitTop - $urandom_range(70000);
      3: return $urandom_range(500);
      default: return $urandom_range(DeficitTop);
    endcase
  endfunction

  // A demand or maximum placed around the words already granted
  function automatic int unsigned beyond(input int unsigned words, input int unsigned minimum);
    longint unsigned value;
    case ($urandom_range(
        11
    ))
      0: value = (words > 0) ? words - $urandom_range(1, words < 20 ? words : 20) : 0;
      1: value = words;
      2: value = longint'(words) + 1;
      3: value = longint'(words) + minimum - 1;
      4: value = longint'(words) + minimum;
      5: value = longint'(words) + minimum + 1;
      6: value = WordMax;
      7, 8: value = longint'(words) + $urandom_range(100);
      default: value = longint'(words) + $urandom_range(WordMax);
    endcase
    return (value > WordMax) ? WordMax : int'(value);
  endfunction

  task automatic arith_case(input int unsigned index, inout int unsigned hits[string]);
    int unsigned minimum;
    int unsigned room_words;
    int unsigned extras;
    int unsigned picked;
    int unsigned drr_quantum;
    bit open_turn;
    slot_t slot;
    visit_t expect_visit;

    minimum = ($urandom_range(3) == 0) ? pick_word(16) : 16;
    if (minimum == 0) minimum = 1;
    a_sched.min_grant = WordW'(minimum);
    a_sched.poll_interval = PollW'($urandom_range(1, 255));
    a_sched.deadline = CycleW'(DeadlineDefault);

    a_conf = '0;
    a_conf.valid = $urandom_range(1) != 0;
    a_conf.alloc_id = AllocW'($urandom);
    a_conf.src = src_e'($urandom_range(2));
    case ($urandom_range(
        9
    ))
      0: a_conf.weight = '0;
      1: a_conf.weight = '1;
      2: a_conf.weight = WeightW'(1);
      default: a_conf.weight = WeightW'($urandom_range(1, 255));
    endcase
    a_eligible = $urandom_range(9) != 0;

    a_state = '0;
    a_state.grant = WordW'(pick_word(minimum));
    a_state.demand = WordW'(($urandom_range(5) == 0) ? 0 : beyond(a_state.grant, minimum));
    a_conf.max_words = WordW'(beyond(a_state.grant, minimum));
    a_state.alloc = $urandom_range(1) != 0;
    a_state.poll_age = PollW'(($urandom_range(1) == 0) ?
                              a_sched.poll_interval - 1 + $urandom_range(2) : $urandom_range(255));
    a_state.deficit = DeficitW'(pick_deficit());
    a_state.rpt_age = AgeW'($urandom);
    a_state.hist0 = WordW'($urandom);
    a_state.next = SlotW'($urandom);
    a_deficit = a_state.deficit;

    // The round quantum is never below the minimum grant
    case ($urandom_range(
        4
    ))
      0: drr_quantum = minimum;
      1: drr_quantum = WordMax;
      default: begin
        picked = pick_word(minimum);
        drr_quantum = (picked > minimum) ? picked : minimum;
      end
    endcase
    a_first   = $urandom_range(1) != 0;

    // Open turn of a slot cut in the last pass, often with a deficit below the minimum grant
    open_turn = 0;
    if ($urandom_range(3) == 0) begin
      open_turn = 1;
      a_first   = 1'b1;
      case ($urandom_range(
          3
      ))
        0: a_state.deficit = DeficitW'($urandom_range(1, minimum));
        1: a_state.deficit = '0;
        default: ;
      endcase
      a_deficit = a_state.deficit;
    end

    // The sweep serves an open turn that is owed at least G by passing a quantum of 0
    a_quantum = (open_turn && a_state.deficit != '0 && a_state.deficit >= minimum) ?
        '0 : WordW'(drr_quantum);

    // Lean towards idle monitor-sourced slots, which the rest rarely makes
    if ($urandom_range(7) == 0) begin
      a_first = 1'b1;
      a_eligible = 1'b1;
      a_conf.src = SrcMonitor;
      a_state.demand = '0;
      a_state.alloc = 1'b0;
      if ($urandom_range(3) == 0) a_conf.max_words = '0;
    end

    room_words = pick_word(a_state.demand - a_state.grant);
    extras = ($urandom_range(2) == 0) ?
        0 : ($urandom_range(1) != 0) ? $urandom_range(60) : pick_word(room_words);
    a_room.room_ok = room_words >= extras;
    a_room.avail = a_room.room_ok ? WordW'(room_words - extras) : WordW'($urandom);

    #1;

    slot.eligible = a_eligible;
    slot.monitor = a_conf.src == SrcMonitor;
    slot.weight = a_conf.weight;
    slot.demand = a_state.demand;
    slot.maximum = a_conf.max_words;
    slot.words = a_state.grant;
    slot.allocated = a_state.alloc;
    slot.poll_age = a_state.poll_age;
    slot.deficit = a_state.deficit;
    expect_visit = visit(slot, drr_quantum, minimum, a_sched.poll_interval, a_first, open_turn,
                         room_words, extras);

    checks++;
    if (a_offer.probe !== expect_visit.probe || a_offer.eligible !== expect_visit.drr ||
        a_grant.alloc !== expect_visit.alloc || a_grant.data !== WordW'(expect_visit.data) ||
        a_grant.deficit !== DeficitW'(expect_visit.deficit) ||
        a_grant.again !== expect_visit.joins || a_grant.cut !== expect_visit.cut) begin
      errors++;
      $error("case %0d: got probe %b drr %b alloc %b data %0d deficit %0d again %b cut %b, %s %p",
             index, a_offer.probe, a_offer.eligible, a_grant.alloc, a_grant.data, a_grant.deficit,
             a_grant.again, a_grant.cut, "expected", expect_visit);
      $display("  eligible %b src %s w %0d D %0d x %0d M %0d alloc %b age %0d/%0d def %0d",
               a_eligible, a_conf.src.name(), a_conf.weight, a_state.demand, a_state.grant,
               a_conf.max_words, a_state.alloc, a_state.poll_age, a_sched.poll_interval,
               a_state.deficit);
      $display("  Q %0d G %0d first %b open %b R %0d extras %0d", drr_quantum, minimum, a_first,
               open_turn, room_words, extras);
    end

    // Kinds of case seen, so that a quiet run is not an empty one
    if (expect_visit.probe) hits[expect_visit.alloc?"probe made" : "probe refused"]++;
    if (a_first && a_eligible && slot.monitor && slot.demand == 0 && !slot.allocated &&
        slot.poll_age >= a_sched.poll_interval && slot.maximum == 0)
      hits["no probe at maximum 0"]++;
    if (expect_visit.drr) begin
      if (longint'(slot.deficit) + longint'(slot.weight) * longint'(a_quantum) > DeficitTop)
        hits["allowance saturated"]++;
      if (!expect_visit.cut && expect_visit.joins) hits["drr allowance used"]++;
      if (!expect_visit.cut && !expect_visit.joins) hits["drr remainder met"]++;
      if (expect_visit.alloc && expect_visit.data < minimum) hits["drr met below minimum"]++;
      if (expect_visit.cut && expect_visit.alloc) hits["drr cut to room"]++;
      if (expect_visit.cut && !expect_visit.alloc && room_words >= extras)
        hits["drr cut below minimum"]++;
      if (expect_visit.cut && room_words < extras) hits["drr cut by extras"]++;
      if (expect_visit.joins) hits["drr joins"]++;
      if (open_turn && slot.deficit > 0 && slot.deficit >= minimum) begin
        hits["open turn"]++;
        if (expect_visit.cut) hits["open turn cut"]++;
      end
      if (open_turn && slot.deficit > 0 && slot.deficit < minimum) hits["open turn below G"]++;
      if (open_turn && slot.deficit == 0) hits["open turn without deficit"]++;
    end
    if (!expect_visit.probe && !expect_visit.drr) hits["idle"]++;
  endtask

  task automatic run_arith();
    int unsigned hits[string];
    string kinds[] = '{
        "probe made",
        "probe refused",
        "no probe at maximum 0",
        "allowance saturated",
        "drr allowance used",
        "drr remainder met",
        "drr met below minimum",
        "drr cut to room",
        "drr cut below minimum",
        "drr cut by extras",
        "drr joins",
        "open turn",
        "open turn cut",
        "open turn without deficit",
        "open turn below G",
        "idle"
    };
    for (int unsigned index = 0; index < ArithCases; index++) begin
      arith_case(index, hits);
    end
    foreach (kinds[index]) begin
      $display("arith: %s %0d", kinds[index], hits.exists(kinds[index]) ? hits[kinds[index]] : 0);
      if (!hits.exists(kinds[index])) begin
        errors++;
        $error("arith: no case of kind %s", kinds[index]);
      end
    end
  endtask

  // Round control

  phase_e                  phase;
  logic                    phase_start;
  logic                    abandon;
  sched_t                  sched;
  logic                    sweep_done;
  logic   [     WordW-1:0] room;
  logic   [WeightSumW-1:0] weight_sum;
  logic   [     WordW-1:0] pending_extras;
  logic                    round_stopped;
  logic                    shortfall;
  logic                    resume_valid;
  logic   [     SlotW-1:0] resume_slot;
  logic                    resume_cut;
  logic                    round_start;
  logic                    finishing;
  logic                    probing;
  logic   [     WordW-1:0] quantum;
  logic   [     SlotW-1:0] first_slot;
  logic                    turn_open;
  logic                    unfinished;
  logic                    done;
  logic                    quantum_valid;
  logic   [     WordW-1:0] quantum_first;

  olv_sp #(
      .Config(TbConfig)
  ) u_sp (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .phase_start   (phase_start),
      .abandon       (abandon),
      .sched         (sched),
      .sweep_done    (sweep_done),
      .room          (room),
      .weight_sum    (weight_sum),
      .pending_extras(pending_extras),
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

  // Per-slot steps as the sweep uses them
  tc_conf_t              s_conf;
  logic                  s_eligible;
  tc_state_t             s_state;
  logic      [WordW-1:0] s_quantum;
  logic                  s_first;
  sp_offer_t             s_offer;
  room_t                 s_room;
  sp_grant_t             s_grant;

  olv_sp_stage #(
      .Config(TbConfig)
  ) u_sweep_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .conf       (s_conf),
      .eligible   (s_eligible),
      .state      (s_state),
      .quantum    (s_quantum),
      .first_round(s_first),
      .sched      (sched),
      .offer      (s_offer)
  );

  olv_sp_grant #(
      .Config(TbConfig)
  ) u_sweep_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .offer    (s_offer),
      .deficit  (s_state.deficit),
      .room     (s_room),
      .min_grant(sched.min_grant),
      .grant    (s_grant)
  );

  // Population and per-slot state of the behavioural sweep
  bit          tc_valid              [   NumTcont];
  bit          tc_monitor            [   NumTcont];
  bit          tc_report             [   NumTcont];
  int unsigned tc_onu                [   NumTcont];
  int unsigned tc_weight             [   NumTcont];
  int unsigned tc_max                [   NumTcont];
  int unsigned tc_demand             [   NumTcont];
  int unsigned tc_deficit            [   NumTcont];
  int unsigned tc_poll_age           [   NumTcont];
  int unsigned tc_words              [   NumTcont];
  bit          tc_allocated          [   NumTcont];
  int unsigned tc_surplus            [   NumTcont];
  bit          tc_competes           [   NumTcont];
  int unsigned tc_room_left          [   NumTcont];
  int unsigned tc_rank               [   NumTcont];
  bit          onu_active            [     NumOnu];
  int unsigned onu_overhead          [     NumOnu];
  bit          onu_ploam             [     NumOnu];
  bit          onu_open              [     NumOnu];
  bit          onu_counted           [     NumOnu];
  bit          tc_open_seen          [   NumTcont];

  population_e population;
  int unsigned min_grant;
  int unsigned model_room;
  int unsigned model_weight;
  int unsigned model_extras;
  int unsigned pass_weight;
  int unsigned model_pointer;
  bit          model_turn_open;
  bit          round_turn_open;
  bit          model_unfinished;
  int unsigned model_saved_quantum;
  int unsigned launch_quantum;
  bit          model_shortfall;

  // Events seen since the last clear
  int unsigned seen_round_start;
  int unsigned seen_done;
  int unsigned seen_quantum;
  int unsigned seen_quantum_first;
  bit          seen_finishing;
  bit          seen_probing;
  int unsigned seen_quantum_value;
  int unsigned pass_ticks;
  int unsigned abandon_tick;
  bit          aborted;
  bit          pass_active;

  int unsigned quantum_log           [          $];
  int unsigned round_hist            [MaxRounds+1];
  int unsigned skipped_passes;
  int unsigned roomless_passes;
  int unsigned aborted_passes;
  int unsigned resume_moves;
  int unsigned cut_passes;
  int unsigned drained_passes;
  int unsigned sweep_visits;
  int unsigned open_turns;
  int unsigned open_served;
  int unsigned later_quantum_moves;
  int unsigned size_latency_worst;
  int unsigned size_latency_zero;
  int unsigned later_rounds          [  MaxRounds];
  int unsigned finishing_rounds;
  int unsigned finishing_turns;
  int unsigned finishing_only;
  int unsigned fresh_after_finishing;
  int unsigned passed_visits;
  int unsigned stopped_at_room;
  int unsigned abandoned_unfinished;
  int unsigned extras_rounds;
  int unsigned extras_over_rounds;
  int unsigned extras_passed;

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
    if (unfinished !== model_unfinished) begin
      errors++;
      $error("unfinished flag %b, expected %b", unfinished, model_unfinished);
    end
    if (first_slot !== SlotW'(model_pointer)) begin
      errors++;
      $error("resume pointer %0d, expected %0d", first_slot, model_pointer);
    end
    if (turn_open !== model_turn_open) begin
      errors++;
      $error("turn open %b, expected %b", turn_open, model_turn_open);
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

    // An abandon raised now also withdraws the round start, which then closes no turn. A round
    // is unfinished from its start until its sweep reports that it reached the last slot.
    if (launch && !abandon) begin
      round_turn_open = model_turn_open;
      model_turn_open = 0;
      model_unfinished = 1;
      model_saved_quantum = launch_quantum;
    end
  endtask

  function automatic bit eligible(input int unsigned slot);
    return tc_valid[slot] && onu_active[tc_onu[slot]];
  endfunction

  function automatic int unsigned extras_of(input int unsigned slot);
    int unsigned onu = tc_onu[slot];
    if (tc_allocated[slot]) return 0;
    return (tc_report[slot] ? DbruWords : 0) +
        (onu_open[onu] ? 0 : onu_overhead[onu] + (onu_ploam[onu] ? PloamWords : 0));
  endfunction

  // The per-slot steps on one visit, against the reference result
  task automatic check_visit(input int unsigned slot, input slot_t view, input bit first_round,
                             input bit open_turn, input int unsigned extras, input visit_t result);
    s_conf = '0;
    s_conf.valid = tc_valid[slot];
    s_conf.onu = OnuW'(tc_onu[slot]);
    s_conf.src = tc_monitor[slot] ? SrcMonitor : SrcReport;
    s_conf.max_words = WordW'(view.maximum);
    s_conf.weight = WeightW'(view.weight);
    s_eligible = view.eligible;
    s_state = '0;
    s_state.demand = WordW'(view.demand);
    s_state.grant = WordW'(view.words);
    s_state.alloc = view.allocated;
    s_state.poll_age = PollW'(view.poll_age);
    s_state.deficit = DeficitW'(view.deficit);
    s_first = first_round;
    s_quantum = (open_turn && view.deficit > 0 && view.deficit >= min_grant) ? '0 : quantum;
    s_room.room_ok = model_room >= extras;
    s_room.avail = s_room.room_ok ? WordW'(model_room - extras) : '0;
    #1;
    sweep_visits++;
    checks++;
    if (s_offer.probe !== result.probe || s_offer.eligible !== result.drr ||
        s_grant.alloc !== result.alloc || s_grant.data !== WordW'(result.data) ||
        s_grant.deficit !== DeficitW'(result.deficit) || s_grant.again !== result.joins ||
        s_grant.cut !== result.cut) begin
      errors++;
      $error("sweep slot %0d: got probe %b drr %b alloc %b data %0d deficit %0d cut %b, %s %p",
             slot, s_offer.probe, s_offer.eligible, s_grant.alloc, s_grant.data, s_grant.deficit,
             s_grant.cut, "expected", result);
    end

    // Idle between visits, as the sweep is, since the quantum and minimum grant move on
    s_eligible = 1'b0;
    s_first = 1'b0;
    s_quantum = '0;
  endtask

  // Charge one allocation to the room
  function automatic void charge(input int unsigned slot, input int unsigned words);
    model_room -= words + extras_of(slot);
    tc_words[slot] += words;
    tc_allocated[slot] = 1;
    onu_open[tc_onu[slot]] = 1;
    tc_poll_age[slot] = 0;
  endfunction

  // Pending extras of a slot as it joins the weight sum, with the open bit of its burst at that
  // point of the sweep. The slot owes its DBRu word until its first allocation, and the first slot
  // of a closed burst to join owes the burst's overhead and PLOAMu words.
  function automatic int unsigned join_extras(input int unsigned slot, input bit burst_open);
    int unsigned onu = tc_onu[slot];
    int unsigned words = 0;
    if (!tc_allocated[slot] && tc_report[slot]) words += DbruWords;
    if (!burst_open && !onu_counted[onu]) begin
      words += onu_overhead[onu] + (onu_ploam[onu] ? PloamWords : 0);
      onu_counted[onu] = 1;
    end
    model_extras = (model_extras + words > WordMax) ? WordMax : model_extras + words;
    return words;
  endfunction

  function automatic void clear_extras();
    model_extras = 0;
    foreach (onu_counted[onu]) onu_counted[onu] = 0;
  endfunction

  // The ladder meets one tier per round. With weight sums of 64, 16, 4 and 1, the T-CONTs that
  // go on past a round take about a quarter of the room in it, so four rounds fit without a cut.
  function automatic int unsigned ladder_round(input int unsigned rank);
    return (rank < 4) ? 1 : (rank < 6) ? 2 : (rank < 7) ? 3 : (rank < LadderSlots) ? 4 : 0;
  endfunction

  function automatic int unsigned ladder_weight(input int unsigned rank);
    case (ladder_round(
        rank
    ))
      1: return 12;
      2: return 6;
      3: return 3;
      4: return 1;
      default: return 0;
    endcase
  endfunction

  // Demands of the ladder: a slot takes its whole allowance in every round before its own and a
  // little more in its own. Every ladder slot is report-sourced and allocated in round 1, so the
  // room of each round, and from it the quantum, follows from the demands of the rounds before.
  function automatic void ladder_demands();
    int unsigned tail_words[NumTcont];
    bit onu_used[NumOnu];
    int unsigned room_left;
    int unsigned tier_weight;
    int unsigned spent;
    int unsigned quantum_of_round;

    // Overheads and DBRu, all charged in round 1
    spent = 0;
    foreach (onu_used[onu]) onu_used[onu] = 0;
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      tail_words[slot] = $urandom_range(1, 20);
      tc_demand[slot]  = 0;
      if (ladder_round(tc_rank[slot]) == 0) continue;
      spent += DbruWords;
      if (!onu_used[tc_onu[slot]]) spent += onu_overhead[tc_onu[slot]];
      onu_used[tc_onu[slot]] = 1;
    end

    // Round 1 leaves the extras out of its quantum, and every round after it owes none
    room_left = model_room;
    for (int unsigned round_index = 1; round_index <= 4; round_index++) begin
      tier_weight = 0;
      for (int unsigned slot = 0; slot < NumTcont; slot++) begin
        if (ladder_round(tc_rank[slot]) >= round_index) tier_weight += tc_weight[slot];
      end
      quantum_of_round =
          round_quantum(room_left, (round_index == 1) ? spent : 0, tier_weight, min_grant);
      for (int unsigned slot = 0; slot < NumTcont; slot++) begin
        if (ladder_round(tc_rank[slot]) == round_index) begin
          tc_demand[slot] += tail_words[slot];
          spent += tail_words[slot];
        end else if (ladder_round(tc_rank[slot]) > round_index) begin
          tc_demand[slot] += tc_weight[slot] * quantum_of_round;
          spent += tc_weight[slot] * quantum_of_round;
        end
      end
      room_left -= spent;
      spent = 0;
    end
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      if (ladder_round(tc_rank[slot]) == 4 && $urandom_range(3) == 0) tc_demand[slot] = WordMax;
    end
  endfunction

  function automatic void new_population(input population_e kind);
    population = kind;
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      onu_active[onu] = (kind == PopMixed) ? $urandom_range(5) != 0 : 1;
      onu_overhead[onu] = (kind == PopPlain) ?
          0 : (kind == PopSpread || kind == PopLadder) ? $urandom_range(8) : $urandom_range(40);
    end
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      tc_valid[slot] = (kind == PopMixed) ? $urandom_range(7) != 0 : 1;
      tc_onu[slot]   = $urandom_range(NumOnu - 1);
      case (kind)
        PopProbe:  tc_monitor[slot] = $urandom_range(1) != 0;
        PopPlain:  tc_monitor[slot] = 1;
        PopLadder: tc_monitor[slot] = 0;
        default:   tc_monitor[slot] = $urandom_range(2) == 0;
      endcase
      tc_report[slot] = !tc_monitor[slot];
      case (kind)
        PopMixed:  tc_weight[slot] = $urandom_range(3) == 0 ? 0 : $urandom_range(1, 255);
        PopProbe:  tc_weight[slot] = $urandom_range(0, 3);
        PopSpread: tc_weight[slot] = $urandom_range(1, 4);
        PopLadder: tc_weight[slot] = 0;
        PopCapped: tc_weight[slot] = $urandom_range(1, 3);
        default:   tc_weight[slot] = $urandom_range(1, 8);
      endcase
      case (kind)
        PopMixed, PopProbe: tc_max[slot] = pick_word(600);
        PopCapped: tc_max[slot] = (slot % 4 == 0) ? WordMax : $urandom_range(20, 120);
        default: tc_max[slot] = WordMax;
      endcase
      tc_deficit[slot]  = 0;
      tc_poll_age[slot] = slot % 8;
      tc_surplus[slot]  = 0;
    end
    min_grant = (kind == PopMixed) ? $urandom_range(1, 200) :
        (kind == PopSpread || kind == PopLadder) ? $urandom_range(1, 8) : 16;
    sched.min_grant = WordW'(min_grant);
    sched.poll_interval = PollW'((kind == PopProbe) ? $urandom_range(1, 4) : 8);

    // Demands in steps, so that every round some slots are met and the others go on
    tc_rank.shuffle();
    if (kind == PopLadder) begin
      for (int unsigned slot = 0; slot < NumTcont; slot++) begin
        if (ladder_round(tc_rank[slot]) != 0) tc_weight[slot] = ladder_weight(tc_rank[slot]);
      end
    end
  endfunction

  // Everything the sweeps before the surplus phase leave behind
  function automatic void new_frame();
    int unsigned prefix;
    int unsigned step;
    int unsigned words;

    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      onu_open[onu]  = 0;
      onu_ploam[onu] = (population == PopMixed) && $urandom_range(3) == 0;
    end
    case (population)
      PopMixed: begin
        case ($urandom_range(
            19
        ))
          0: prefix = FrameWords;
          1, 2: prefix = $urandom_range(FrameWords);
          3, 4: prefix = FrameWords - $urandom_range(1, 250);
          default: prefix = 0;
        endcase
      end
      PopOverload: prefix = ($urandom_range(1) != 0) ? $urandom_range(FrameWords / 2) : 0;
      default: prefix = 0;
    endcase
    model_room = FrameWords - prefix;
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
        PopLadder: tc_demand[slot] = 0;
        default: tc_demand[slot] = WordMax;
      endcase
      if (!eligible(slot)) begin
        tc_deficit[slot] = 0;
        continue;
      end

      // Fixed and assured grants
      if (population != PopPlain && population != PopLadder && $urandom_range(3) == 0) begin
        words = $urandom_range(tc_demand[slot] < tc_max[slot] ? tc_demand[slot] : tc_max[slot]);
        if (words > 200) words = $urandom_range(200);
        if (words + extras_of(slot) <= model_room) charge(slot, words);
      end
      tc_open_seen[slot] = onu_open[tc_onu[slot]];
    end

    if (population == PopLadder) ladder_demands();

    // Weight sum and pending extras of the assured sweep, in slot order
    model_weight = 0;
    clear_extras();
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      tc_competes[slot] = eligible(slot) && tc_weight[slot] > 0 &&
          tc_demand[slot] > tc_words[slot] && tc_max[slot] > tc_words[slot];
      tc_room_left[slot] = 0;
      if (tc_competes[slot]) begin
        model_weight += tc_weight[slot];
        void'(join_extras(slot, tc_open_seen[slot]));
        tc_room_left[slot] =
            ((tc_demand[slot] < tc_max[slot]) ? tc_demand[slot] : tc_max[slot]) - tc_words[slot];
      end
    end
    pass_weight = model_weight;
  endfunction

  // One surplus round over the population, at one or two cycles per slot. Every visit is also
  // put to a second copy of the per-slot steps, and the model moves on with the reference result.
  // A finishing round passes over the slots below the resume pointer, which still count towards
  // the weight sum of the next round.
  task automatic sweep_round(input int unsigned round_quantum, input bit probe_round,
                             input bit finish_round, output bit cut, output bit stopped);
    int unsigned start;
    int unsigned extras;
    int unsigned next_weight;
    bit open_turn;
    slot_t view;
    visit_t result;

    cut = 0;
    stopped = 0;
    start = finish_round ? model_pointer : 0;
    next_weight = 0;
    weight_sum = '0;
    clear_extras();
    pending_extras = '0;
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      if (aborted) break;
      if (model_room == 0) begin
        stopped = 1;
        stopped_at_room++;
        break;
      end

      if (slot < start) begin
        passed_visits++;
        if (eligible(
                slot
            ) && tc_weight[slot] > 0 && tc_demand[slot] > tc_words[slot] &&
                tc_max[slot] > tc_words[slot]) begin
          next_weight += tc_weight[slot];
          if (join_extras(slot, onu_open[tc_onu[slot]]) > 0) extras_passed++;
        end
        continue;
      end

      extras = extras_of(slot);
      view.eligible = eligible(slot);
      view.monitor = tc_monitor[slot];
      view.weight = tc_weight[slot];
      view.demand = tc_demand[slot];
      view.maximum = tc_max[slot];
      view.words = tc_words[slot];
      view.allocated = tc_allocated[slot];
      view.poll_age = tc_poll_age[slot];
      view.deficit = tc_deficit[slot];

      // Only the slot at the resume pointer in a finishing round can find its turn open
      open_turn = finish_round && slot == start && round_turn_open;
      if (open_turn) begin
        open_turns++;
        if (view.deficit > 0 && view.deficit >= min_grant) begin
          open_served++;
          finishing_turns++;
        end
      end
      result = visit(
          view,
          round_quantum,
          min_grant,
          sched.poll_interval,
          probe_round,
          open_turn,
          model_room,
          extras
      );
      check_visit(slot, view, probe_round, open_turn, extras, result);

      if (result.alloc) begin
        charge(slot, result.data);
        if (result.drr) tc_surplus[slot] += result.data;
      end
      tc_deficit[slot] = result.deficit;
      if (result.joins) begin
        next_weight += tc_weight[slot];
        void'(join_extras(slot, onu_open[tc_onu[slot]]));
      end

      // Resume pointer: past a whole grant, onto a cut slot
      if (result.drr) begin
        model_pointer = result.cut ? slot : (slot + 1) % NumTcont;
        model_turn_open = result.cut;
        resume_valid = 1'b1;
        resume_slot = SlotW'(model_pointer);
        resume_cut = result.cut;
        resume_moves++;
      end
      cut = result.cut;

      // A cut ends the rounds, which the sweep reports as a weight sum of 0
      room = WordW'(model_room);
      weight_sum = cut ? '0 : WeightSumW'(next_weight);
      pending_extras = WordW'(model_extras);
      repeat ($urandom_range(1, 2)) tick();
      if (cut) begin
        stopped = 1;
        break;
      end
    end
    model_weight = next_weight;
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

  task automatic surplus_pass(input bit may_abandon, output int unsigned first_quantum,
                              output int unsigned largest_quantum, output bit ran_out);
    int unsigned rounds;
    int unsigned expect_quantum;
    bit pass_unfinished;
    bit finish_round;
    bit probe_round;
    bit fresh_seen;
    bit more;
    bit cut;
    bit stopped;

    new_frame();
    first_quantum = 0;
    largest_quantum = 0;
    ran_out = 0;
    pass_ticks = 0;
    aborted = 0;
    abandon_tick = (may_abandon && $urandom_range(29) == 0) ? $urandom_range(1, 90) : 0;
    seen_round_start = 0;
    seen_done = 0;
    seen_quantum = 0;
    pass_unfinished = model_unfinished;

    // A finishing round starts straight from the pass start, with no sizing, at the quantum of
    // the round it finishes or at the minimum grant if that has been raised above it
    launch_quantum = (model_saved_quantum > min_grant) ? model_saved_quantum : min_grant;
    room = WordW'(model_room);
    weight_sum = WeightSumW'(model_weight);
    pending_extras = WordW'(model_extras);
    shortfall = model_shortfall;
    phase = PhSurplus;
    phase_start = 1'b1;
    pass_active = 1;
    tick();

    rounds = 0;
    fresh_seen = 0;
    if (model_shortfall || model_room == 0) begin
      skipped_passes++;
      if (model_room == 0) roomless_passes++;
      wait_for(seen_done, 1, 3, "done of a skipped pass");
      checks++;
      if (seen_quantum != 1 || seen_quantum_first != 0) begin
        errors++;
        $error("skipped pass reported %0d quanta, last %0d", seen_quantum, seen_quantum_first);
      end
    end else begin
      more = 1;
      while (more && !aborted) begin
        // A finishing round keeps its quantum, and every fresh round is sized from the room and
        // weight sum driven at its start
        finish_round = rounds == 0 && pass_unfinished;
        probe_round = !finish_round && !fresh_seen;
        expect_quantum = finish_round ? launch_quantum :
            round_quantum(model_room, model_extras, model_weight, min_grant);
        if (!finish_round && model_extras > 0) extras_rounds++;
        if (!finish_round && model_extras >= model_room && model_weight > 0) extras_over_rounds++;
        launch_quantum = expect_quantum;
        if (expect_quantum > largest_quantum) largest_quantum = expect_quantum;
        if (!finish_round && fresh_seen && expect_quantum != first_quantum) later_quantum_moves++;
        if (rounds > 0) later_rounds[rounds]++;
        if (finish_round) finishing_rounds++;
        if (!finish_round && pass_unfinished && !fresh_seen) fresh_after_finishing++;
        wait_for(seen_round_start, rounds + 1, StartTimeout, "round start");
        if (aborted) break;
        checks++;
        if (seen_finishing != finish_round || seen_probing != probe_round ||
            seen_quantum_value != expect_quantum) begin
          errors++;
          $error("round %0d started %s %b %s %b with quantum %0d, expected %b %b %0d %s",
                 rounds + 1, "finishing", seen_finishing, "probing", seen_probing,
                 seen_quantum_value, finish_round, probe_round, expect_quantum,
                 $sformatf("(R %0d E %0d W %0d)", model_room, model_extras, model_weight));
        end
        if (probe_round) begin
          first_quantum = expect_quantum;
          quantum_log.push_back(expect_quantum);
          wait_for(seen_quantum, 1, 2, "first fresh quantum report");
          checks++;
          if (seen_quantum_first != expect_quantum) begin
            errors++;
            $error("first fresh quantum reported as %0d, expected %0d", seen_quantum_first,
                   expect_quantum);
          end
        end
        if (!finish_round) fresh_seen = 1;
        sweep_round(expect_quantum, probe_round, finish_round, cut, stopped);
        if (aborted) break;
        rounds++;
        repeat ($urandom_range(3)) tick();
        if (aborted) break;
        room = WordW'(model_room);
        weight_sum = cut ? '0 : WeightSumW'(model_weight);
        pending_extras = WordW'(model_extras);
        round_stopped = stopped;
        model_unfinished = stopped;
        sweep_done = 1'b1;
        tick();
        ran_out = cut || model_room == 0;
        more = !stopped && model_room > 0 && rounds < MaxRounds && model_weight > 0;
      end
      if (!aborted && cut) cut_passes++;
      if (!aborted && !cut && model_room == 0) drained_passes++;
      if (!aborted) wait_for(seen_done, 1, 3, "done");
      if (!aborted && !fresh_seen) begin
        finishing_only++;
        checks++;
        if (seen_quantum != 1 || seen_quantum_first != 0) begin
          errors++;
          $error("pass of a finishing round alone reported %0d quanta, last %0d", seen_quantum,
                 seen_quantum_first);
        end
      end
    end

    // Nothing more once the pass has ended, or been abandoned
    pass_active = 0;
    phase = aborted ? PhIdle : PhPack;
    repeat (aborted ? StartTimeout : 2) tick();
    if (aborted) begin
      aborted_passes++;
      if (model_unfinished) abandoned_unfinished++;
      checks++;
      if (seen_done != 0) begin
        errors++;
        $error("done after abandon");
      end
    end else begin
      round_hist[rounds]++;
      checks++;
      if (seen_done != 1 || seen_round_start != rounds || seen_quantum != 1) begin
        errors++;
        $error("pass: %0d done, %0d round starts for %0d rounds, %0d quantum reports", seen_done,
               seen_round_start, rounds, seen_quantum);
      end
    end
  endtask

  // Round sizing on its own. The room and weight sum of every round are driven at its start, and
  // moved to other values while it is sized, which the latched copies must hide.
  function automatic int unsigned pick_room();
    case ($urandom_range(
        7
    ))
      0: return 1;
      1: return 2;
      2: return WordMax;
      3: return WordMax - $urandom_range(1, 3);
      4: return $urandom_range(1, 64);
      default: return $urandom_range(1, WordMax);
    endcase
  endfunction

  function automatic int unsigned pick_weight(input int unsigned room_words, input bit first);
    case ($urandom_range(
        9
    ))
      0: return first ? 0 : 1;
      1: return 1;
      2: return WeightSumMax;
      3: return WeightSumMax - $urandom_range(1, 3);
      4: return room_words;
      5: return room_words + 1;
      6: return (room_words > 1) ? room_words - 1 : 1;
      7: return $urandom_range(1, 300);
      default: return $urandom_range(1, WeightSumMax);
    endcase
  endfunction

  // Pending extras around the room: none, below it, equal to it, above it, or anything
  function automatic int unsigned pick_extras(input int unsigned room_words);
    case ($urandom_range(
        7
    ))
      0, 1: return 0;
      2: return room_words;
      3: return (room_words + 3 < WordMax) ? room_words + $urandom_range(1, 3) : WordMax;
      4: return (room_words > 0) ? $urandom_range(room_words - 1) : 0;
      5: return WordMax;
      default: return $urandom_range(WordMax);
    endcase
  endfunction

  function automatic int unsigned pick_min_grant();
    case ($urandom_range(
        5
    ))
      0: return 1;
      1: return WordMax;
      2: return $urandom_range(1, 64);
      3: return $urandom_range(1000, 20000);
      default: return $urandom_range(1, WordMax);
    endcase
  endfunction

  // Wait for a fresh round start and check its kind and quantum against the reference
  task automatic size_round(input int unsigned round_index, input bit probe,
                            input int unsigned room_words, input int unsigned extras,
                            input int unsigned weight, input int unsigned abandon_at,
                            inout int unsigned hits[string]);
    int unsigned expect_quantum;
    int unsigned latency;
    int unsigned starts;
    longint unsigned share;
    longint unsigned left;

    expect_quantum = round_quantum(room_words, extras, weight, min_grant);
    launch_quantum = expect_quantum;
    starts = seen_round_start;
    if (weight == 0) hits["W = 0"]++;
    else begin
      left  = (extras < room_words) ? room_words - extras : 0;
      share = (left + weight - 1) / weight;
      if (share < min_grant) hits["G above ceil((R - E) / W)"]++;
      if (share > min_grant) hits["ceil((R - E) / W) above G"]++;
      if (share == min_grant) hits["ceil((R - E) / W) equal to G"]++;
      if (extras > room_words) hits["E above R"]++;
      if (extras == room_words) hits["E = R"]++;
      if (extras > 0 && extras < room_words) hits["E below R"]++;
      if (extras > 0 && extras < room_words && share > min_grant)
        hits["E below R, share above G"]++;
      if (extras == 0) hits["E = 0"]++;
    end
    if (room_words == 1) hits["R = 1"]++;
    if (room_words == WordMax) hits["R at its maximum"]++;
    if (weight == WeightSumMax) hits["W at its maximum"]++;
    if (weight == room_words) hits["W = R"]++;
    if (round_index > 0) hits[$sformatf("round %0d sized", round_index+1)]++;

    // Inputs that are no longer valid while the round is sized
    room = WordW'($urandom);
    weight_sum = WeightSumW'($urandom);
    pending_extras = WordW'($urandom);

    for (latency = 1; latency <= StartTimeout; latency++) begin
      if (latency == abandon_at) begin
        abandon = 1'b1;
        aborted = 1;
        hits[(weight==0||latency>2)?"abandon while sizing" : "abandon at a division start"]++;
      end
      tick();
      if (aborted || seen_round_start != starts) break;
    end
    if (aborted) return;

    checks++;
    if (seen_round_start != starts + 1 || seen_finishing || seen_probing != probe ||
        seen_quantum_value != expect_quantum) begin
      errors++;
      $error("size: round %0d started %s %b %s %b with quantum %0d, expected %0d %s",
             round_index + 1, "finishing", seen_finishing, "probing", seen_probing,
             seen_quantum_value, expect_quantum, $sformatf("(R %0d E %0d W %0d G %0d)", room_words,
                                                           extras, weight, min_grant));
    end
    checks++;
    if (latency > SizeLatencyMax) begin
      errors++;
      $error("size: round %0d started %0d cycles after its sizing began", round_index, latency);
    end
    if (weight != 0 && latency > size_latency_worst) size_latency_worst = latency;
    if (weight == 0 && latency > size_latency_zero) size_latency_zero = latency;

    if (probe) begin
      wait_for(seen_quantum, 1, 2, "first fresh quantum report");
      checks++;
      if (seen_quantum != 1 || seen_quantum_first != expect_quantum) begin
        errors++;
        $error("size: first fresh quantum reported %0d times as %0d, expected %0d", seen_quantum,
               seen_quantum_first, expect_quantum);
      end
    end
  endtask

  task automatic size_pass(input bit quick, inout int unsigned hits[string]);
    int unsigned room_words;
    int unsigned extras;
    int unsigned weight;
    int unsigned abandon_round;
    int unsigned abandon_at;
    int unsigned rounds;
    int unsigned saved;
    int unsigned kept;
    bit pass_unfinished;
    bit stopped;
    bit more;

    min_grant = pick_min_grant();
    sched.min_grant = WordW'(min_grant);
    seen_round_start = 0;
    seen_done = 0;
    seen_quantum = 0;
    pass_ticks = 0;
    aborted = 0;
    abandon_tick = 0;
    abandon_round = $urandom_range(MaxRounds - 1);
    abandon_at = ($urandom_range(5) == 0) ? $urandom_range(1, SizeLatencyMax) : 0;

    room_words = ($urandom_range(15) == 0) ? 0 : pick_room();
    extras = pick_extras(room_words);
    weight = pick_weight(room_words, 1);
    shortfall = $urandom_range(15) == 0;
    room = WordW'(room_words);
    weight_sum = WeightSumW'(weight);
    pending_extras = WordW'(extras);
    pass_unfinished = model_unfinished;
    kept = model_saved_quantum;
    saved = (kept > min_grant) ? kept : min_grant;
    launch_quantum = saved;
    phase = PhSurplus;
    phase_start = 1'b1;
    pass_active = 1;
    tick();

    rounds = 0;
    if (shortfall || room_words == 0) begin
      hits[shortfall?"skipped for a shortfall" : "skipped for no room"]++;
      if (pass_unfinished) hits["skipped with a round unfinished"]++;
      wait_for(seen_done, 1, 3, "done of a skipped pass");
      checks++;
      if (seen_round_start != 0 || seen_quantum != 1 || seen_quantum_first != 0) begin
        errors++;
        $error("size: skipped pass started %0d rounds, reported %0d quanta, last %0d",
               seen_round_start, seen_quantum, seen_quantum_first);
      end
    end else begin
      more = 1;
      while (more) begin
        if (rounds == 0 && pass_unfinished) begin
          // The finishing round starts in the cycle after the pass start, with no division
          hits["finishing round"]++;
          if (kept < min_grant) hits["finishing round at a raised minimum grant"]++;
          checks++;
          if (seen_round_start != 1 || !seen_finishing || seen_probing ||
              seen_quantum_value != saved || seen_quantum != 0) begin
            errors++;
            $error("size: finishing round: %0d starts, finishing %b probing %b quantum %0d %s %0d",
                   seen_round_start, seen_finishing, seen_probing, seen_quantum_value, "expected",
                   saved);
          end
        end else begin
          if (pass_unfinished && rounds == 1) begin
            hits["fresh round after a finishing round"]++;
            if (extras > 0) hits["fresh round after a finishing round owing extras"]++;
          end
          size_round(rounds, rounds == (pass_unfinished ? 1 : 0), room_words, extras, weight,
                     (rounds == abandon_round) ? abandon_at : 0, hits);
          if (aborted) break;
        end
        rounds++;

        // The sweep of the round, then the room and weight sum it leaves. A sweep takes at least
        // a cycle, so its done never meets the round start.
        repeat ($urandom_range(1, 4)) tick();
        case ($urandom_range(
            7
        ))
          0: begin
            room_words = 0;
            weight = pick_weight(1, 0);
          end
          1: begin
            room_words = pick_room();
            weight = 0;
          end
          default: begin
            room_words = pick_room();
            weight = pick_weight(room_words, 0);
          end
        endcase
        more = rounds < MaxRounds && room_words != 0 && weight != 0;

        // A fresh round that reached its last slot has allocated to every slot it leaves in W,
        // so only a finishing round, or a round that ends the pass, leaves extras owed
        extras = (!more || (pass_unfinished && rounds == 1)) ? pick_extras(room_words) : 0;

        // A round that the room stopped leaves no room, or no weight after a cut
        stopped = !more && (room_words == 0 || weight == 0) && $urandom_range(1) != 0;
        if (stopped) hits["round stopped"]++;
        if (!more) begin
          if (rounds == MaxRounds) hits["ended after the last round"]++;
          else if (room_words == 0) hits["ended with no room"]++;
          else hits["ended with W = 0"]++;
        end
        room = WordW'(room_words);
        weight_sum = WeightSumW'(weight);
        pending_extras = WordW'(extras);
        round_stopped = stopped;
        model_unfinished = stopped;
        sweep_done = 1'b1;
        tick();
      end
      if (!aborted) begin
        wait_for(seen_done, 1, 3, "done");
        checks++;
        if (seen_done != 1 || seen_round_start != rounds || seen_quantum != 1) begin
          errors++;
          $error("size: %0d done, %0d round starts for %0d rounds, %0d quantum reports", seen_done,
                 seen_round_start, rounds, seen_quantum);
        end
        if (pass_unfinished && rounds == 1) begin
          hits["finishing round alone"]++;
          checks++;
          if (seen_quantum_first != 0) begin
            errors++;
            $error("size: a pass with no fresh round reported quantum %0d", seen_quantum_first);
          end
        end
      end
    end

    // After an abandon the phase moves on at once, and sometimes the next pass follows closely
    pass_active = 0;
    phase = aborted ? PhIdle : PhPack;
    repeat (quick ? $urandom_range(1, 2) : SizeLatencyMax + 2) tick();
    if (aborted) begin
      checks++;
      if (seen_done != 0 || seen_round_start != rounds) begin
        errors++;
        $error("size: %0d done and %0d round starts after an abandon in round %0d", seen_done,
               seen_round_start - rounds, rounds + 1);
      end
      if (quick) hits["quick restart after an abandon"]++;
    end
  endtask

  task automatic run_size();
    int unsigned hits[string];
    string kinds[] = '{
        "W = 0",
        "G above ceil((R - E) / W)",
        "ceil((R - E) / W) above G",
        "ceil((R - E) / W) equal to G",
        "E = 0",
        "E below R",
        "E below R, share above G",
        "E = R",
        "E above R",
        "fresh round after a finishing round owing extras",
        "R = 1",
        "R at its maximum",
        "W at its maximum",
        "W = R",
        "round 2 sized",
        "round 3 sized",
        "round 4 sized",
        "abandon while sizing",
        "abandon at a division start",
        "quick restart after an abandon",
        "skipped for a shortfall",
        "skipped for no room",
        "ended after the last round",
        "ended with no room",
        "ended with W = 0",
        "round stopped",
        "finishing round",
        "finishing round at a raised minimum grant",
        "finishing round alone",
        "fresh round after a finishing round",
        "skipped with a round unfinished"
    };
    bit quick;
    quick = 0;
    for (int unsigned pass = 0; pass < SizePasses; pass++) begin
      if (!quick) begin
        seen_round_start = 0;
        seen_done = 0;
        other_phases();
      end
      size_pass(quick, hits);
      quick = aborted && $urandom_range(1) != 0;
    end
    foreach (kinds[index]) begin
      $display("size: %s %0d", kinds[index], hits.exists(kinds[index]) ? hits[kinds[index]] : 0);
      if (!hits.exists(kinds[index])) begin
        errors++;
        $error("size: no case of kind %s", kinds[index]);
      end
    end
    $display("size: a round starts %0d cycles after its sizing begins, %0d when W = 0",
             size_latency_worst, size_latency_zero);
  endtask

  // The phases around a pass, which round control must ignore
  task automatic other_phases();
    phase_e phases[3] = '{PhDrain, PhFixed, PhAssured};
    foreach (phases[index]) begin
      phase = phases[index];
      phase_start = 1'b1;
      tick();
      repeat ($urandom_range(2)) tick();
      sweep_done = 1'b1;
      tick();
    end
    if (seen_round_start != 0 || seen_done != 0) begin
      errors++;
      $error("round control answered outside the surplus phase");
    end
  endtask

  task automatic run_rounds();
    int unsigned first_quantum;
    int unsigned largest_quantum;
    bit ran_out;
    for (int unsigned pass = 0; pass < RoundPasses; pass++) begin
      if (pass % PopulationPasses == 0) begin
        new_population(population_e'((pass / PopulationPasses) % NumPopulations));
      end
      seen_round_start = 0;
      seen_done = 0;
      other_phases();
      surplus_pass(1, first_quantum, largest_quantum, ran_out);
    end
    $display("rounds: passes %0d, skipped %0d (%0d with no room), abandoned %0d", RoundPasses,
             skipped_passes, roomless_passes, aborted_passes);
    $display("rounds: ended by a cut %0d, by room 0 %0d, resume moves %0d, slot visits %0d",
             cut_passes, drained_passes, resume_moves, sweep_visits);
    $display("rounds: open turns %0d, %0d of them owed words", open_turns, open_served);
    $display("rounds: finishing rounds %0d (%0d alone in their pass, %0d followed by fresh %s",
             finishing_rounds, finishing_only, fresh_after_finishing, "rounds)");
    $display("rounds: %0d slots passed over, %0d rounds stopped by room 0, %0d %s", passed_visits,
             stopped_at_room, abandoned_unfinished, "abandoned passes left a round unfinished");
    $display("rounds: %0d fresh rounds owing extras, %0d with E at or above R, %0d %s",
             extras_rounds, extras_over_rounds, extras_passed, "passed-over slots owing extras");
    if (extras_rounds == 0 || extras_over_rounds == 0 || extras_passed == 0) begin
      errors++;
      $error("rounds: pending extras never reached some case");
    end
    if (finishing_rounds == 0 || finishing_only == 0 || fresh_after_finishing == 0 ||
        passed_visits == 0 || stopped_at_room == 0 || finishing_turns == 0 ||
        abandoned_unfinished == 0) begin
      errors++;
      $error("rounds: some kind of finishing round never ran");
    end
    foreach (round_hist[count])
      $display("rounds: %0d rounds in %0d passes", count, round_hist[count]);
    $display("rounds: later rounds sized %0d, %0d, %0d times, %0d %s", later_rounds[1],
             later_rounds[2], later_rounds[3], later_quantum_moves,
             "fresh ones off the first fresh quantum");
    if (later_rounds[1] == 0 || later_rounds[2] == 0 || later_rounds[3] == 0 ||
        later_quantum_moves == 0) begin
      errors++;
      $error("rounds: some later round was never sized");
    end
    if (skipped_passes == 0 || roomless_passes == 0 || aborted_passes == 0 || resume_moves == 0 ||
        cut_passes == 0 || drained_passes == 0 || open_served == 0 || round_hist[1] == 0 ||
        round_hist[MaxRounds] == 0) begin
      errors++;
      $error("rounds: some kind of pass never ran");
    end
  endtask

  // Surplus of every T-CONT in every window of FairFrames frames against its weighted share.
  // A frame's share of a T-CONT is its max-min fair part of the surplus given to all T-CONTs in
  // that frame, from its weight and the words its demand and maximum leave at the start of the
  // surplus rounds, or 0 when it is not in the W of round 1. Shares and grants are summed over
  // the window, and their difference is compared with one quantum of the T-CONT: its weight times
  // the largest round quantum of the window.
  task automatic run_fairness(input population_e kind, input string label,
                              output real worst_quanta);
    int unsigned first_quantum;
    int unsigned pass_largest;
    int unsigned weights[];
    int unsigned caps[];
    real fair[];
    int unsigned later_before;
    bit ran_out;
    int unsigned earlier[NumTcont];
    int unsigned given[FairRun][NumTcont];
    real owed[FairRun][NumTcont];
    int unsigned frame_quantum[FairRun];
    longint unsigned frame_total;
    longint unsigned run_total;
    int unsigned largest_quantum;
    longint unsigned got;
    real share;
    real deviation;
    int unsigned served_before;
    int unsigned worst_slot;
    int unsigned worst_start;
    int unsigned worst_quantum;
    real worst_words;
    real worst_share;
    longint unsigned worst_got;

    new_population(kind);
    run_total = 0;
    served_before = open_served;
    later_before = later_rounds[1];
    weights = new[NumTcont];
    caps = new[NumTcont];
    for (int unsigned frame = 0; frame < FairRun; frame++) begin
      earlier = tc_surplus;
      surplus_pass(0, first_quantum, pass_largest, ran_out);
      if (!ran_out) begin
        errors++;
        $error("fairness %s: frame %0d was not overloaded", label, frame);
      end
      frame_quantum[frame] = pass_largest;
      frame_total = 0;
      for (int unsigned slot = 0; slot < NumTcont; slot++) begin
        given[frame][slot] = tc_surplus[slot] - earlier[slot];
        frame_total += given[frame][slot];
        weights[slot] = tc_competes[slot] ? tc_weight[slot] : 0;
        caps[slot] = tc_competes[slot] ? tc_room_left[slot] : 0;
      end
      fair_split(weights, caps, frame_total, fair);
      for (int unsigned slot = 0; slot < NumTcont; slot++) begin
        owed[frame][slot] = fair[slot];
      end
    end

    // Guard against a run that measures nothing
    foreach (given[frame, slot]) run_total += given[frame][slot];
    if (run_total == 0) begin
      errors++;
      $error("fairness %s: no surplus given in %0d frames", label, FairRun);
    end

    worst_quanta = 0.0;
    worst_words = 0.0;
    worst_slot = 0;
    worst_start = 0;
    worst_quantum = 0;
    worst_share = 0.0;
    worst_got = 0;
    for (int unsigned start = 0; start + FairFrames <= FairRun; start++) begin
      largest_quantum = 0;
      for (int unsigned frame = start; frame < start + FairFrames; frame++) begin
        if (frame_quantum[frame] > largest_quantum) largest_quantum = frame_quantum[frame];
      end
      if (largest_quantum == 0) begin
        errors++;
        $error("fairness %s: no surplus round in frames %0d to %0d", label, start,
               start + FairFrames - 1);
        continue;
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
        if (deviation / (real'(tc_weight[slot]) * largest_quantum) > worst_quanta) begin
          worst_quanta = deviation / (real'(tc_weight[slot]) * largest_quantum);
          worst_words = deviation;
          worst_slot = slot;
          worst_start = start;
          worst_quantum = largest_quantum;
          worst_share = share;
          worst_got = got;
        end
      end
    end
    $display("fairness %s: %0d frames, windows of %0d, %0d open turns owed words, %0d %s", label,
             FairRun, FairFrames, open_served - served_before, later_rounds[1] - later_before,
             "second rounds");
    if (kind == PopCapped && later_rounds[1] == later_before) begin
      errors++;
      $error("fairness %s: no second round ran", label);
    end
    checks++;
    if (open_served == served_before) begin
      errors++;
      $error("fairness %s: no open turn was served", label);
    end
    $display("fairness %s: worst %0.2f quanta, slot %0d weight %0d, frames %0d to %0d: %0d %s",
             label, worst_quanta, worst_slot, tc_weight[worst_slot], worst_start,
             worst_start + FairFrames - 1, worst_got, "words");
    $display("fairness %s:   against a share of %0.1f, %0.1f words off, quantum %0d", label,
             worst_share, worst_words, worst_quantum);
  endtask

  task automatic run_fair();
    string labels[4] = '{"overheads", "no overheads", "overheads again", "capped"};
    population_e kinds[4] = '{PopOverload, PopPlain, PopOverload, PopCapped};
    real worst;
    foreach (kinds[index]) begin
      run_fairness(kinds[index], labels[index], worst);
      checks++;
      if (worst > 1.0) begin
        errors++;
        $error("fairness %s: a T-CONT is %0.2f quanta from its weighted share", labels[index],
               worst);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    errors = 0;
    checks = 0;
    later_quantum_moves = 0;
    foreach (later_rounds[index]) later_rounds[index] = 0;
    size_latency_worst = 0;
    size_latency_zero = 0;
    rst_n = 1'b0;
    phase = PhIdle;
    phase_start = 1'b0;
    abandon = 1'b0;
    sched = '{
        min_grant: WordW'(MinGrantDefault),
        poll_interval: PollW'(PollIntervalDefault),
        deadline: CycleW'(DeadlineDefault)
    };
    sweep_done = 1'b0;
    room = '0;
    weight_sum = '0;
    round_stopped = 1'b0;
    shortfall = 1'b0;
    resume_valid = 1'b0;
    resume_slot = '0;
    resume_cut = 1'b0;
    s_conf = '0;
    s_eligible = 1'b0;
    s_state = '0;
    s_first = 1'b0;
    s_quantum = '0;
    s_room = '0;
    model_pointer = 0;
    model_turn_open = 0;
    round_turn_open = 0;
    model_unfinished = 0;
    model_saved_quantum = 0;
    launch_quantum = 0;
    finishing_rounds = 0;
    finishing_turns = 0;
    finishing_only = 0;
    fresh_after_finishing = 0;
    passed_visits = 0;
    stopped_at_room = 0;
    abandoned_unfinished = 0;
    extras_rounds = 0;
    extras_over_rounds = 0;
    extras_passed = 0;
    pending_extras = '0;
    open_turns = 0;
    open_served = 0;
    pass_active = 0;
    skipped_passes = 0;
    roomless_passes = 0;
    aborted_passes = 0;
    resume_moves = 0;
    foreach (tc_rank[slot]) tc_rank[slot] = slot;
    cut_passes = 0;
    drained_passes = 0;
    sweep_visits = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();

    if (test_name == "all" || test_name == "sp_arith") begin
      run_arith();
      run_rounds();
    end
    if (test_name == "all" || test_name == "sp_size") begin
      run_size();
    end
    if (test_name == "all" || test_name == "sp_fair") begin
      run_fair();
    end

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
