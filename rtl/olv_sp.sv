// Surplus round control
//
// We skip the surplus rounds after a shortfall or when no room is left. Otherwise we first size
// the first fresh round from the assured sweep's sums, by a step from the carried level L or from
// (256(R - E) - S) / W, then finish a round that an earlier pass left unfinished at its saved
// quantum, and run fresh rounds from slot 0 after it, each later one sized by 256(R - E + n) / W
// from what the round before it left, up to max_rounds fresh rounds. The last of them takes at
// least 256 * G, so that every open slot can take its smallest record. The first round of a pass
// sets L to its quantum and every later round adds its own, each as it starts.

module olv_sp
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  phase_e                   phase,
    input  logic                     phase_start,
    input  logic                     abandon,
    input  logic                     sweep_done,
    input  logic   [      WordW-1:0] room,
    input  logic   [ WeightSumW-1:0] weight_sum,
    input  logic   [        SlotW:0] open_count,
    input  logic   [      WordW-1:0] pending_extras,
    input  logic   [DeficitSumW-1:0] deficit_sum,
    input  logic   [      WordW-1:0] min_grant,
    input  logic   [LevelWordsW-1:0] level_words,
    input  logic   [ WeightSumW-1:0] level_weight,
    input  logic   [      WordW-1:0] level_extras,
    input  logic                     round_stopped,
    input  logic                     shortfall,
    input  logic                     resume_valid,
    input  logic   [      SlotW-1:0] resume_slot,
    input  logic                     resume_cut,
    output logic                     round_start,
    output logic                     finishing,
    output logic                     probing,
    output logic   [   QuantumW-1:0] quantum,
    output logic   [      SlotW-1:0] first_slot,
    output logic                     turn_open,
    output logic                     unfinished,
    output logic                     done,
    output logic   [   QuantumW-1:0] level,
    output logic   [   QuantumW-1:0] level_finish,
    output logic                     quantum_valid,
    output logic   [   QuantumW-1:0] quantum_first
);

  localparam int unsigned RoundW = $clog2(Config.max_rounds + 1);
  // Quanta carry FracW fraction bits, as rate credits do
  localparam int unsigned StepW = LevelWordsW + 2;
  localparam int unsigned DividendW = StepW - 1;
  // 256(R - E) less a signed S, with its sign
  localparam int unsigned ScaledW = DeficitSumW + 1;
  localparam logic [RoundW-1:0] LastRound = RoundW'(Config.max_rounds - 1);

  typedef enum logic [2:0] {
    StIdle,
    StSize,
    StStart,
    StDivide,
    StLoad,
    StLaunch,
    StRound
  } state_e;

  state_e                state_q;
  logic   [  RoundW-1:0] round_q;
  logic                  pass_first_q;
  logic                  first_size_q;
  logic                  step_mode_q;
  logic                  step_down_q;
  logic                  keep_level_q;
  logic                  divide_q;
  logic   [QuantumW-1:0] next_quantum_q;
  logic   [QuantumW-1:0] quantum_q;
  logic   [QuantumW-1:0] level_q;
  logic                  finishing_q;
  logic                  probing_q;
  logic                  fresh_q;
  logic                  unfinished_q;
  logic   [   SlotW-1:0] resume_q;
  logic                  turn_open_q;
  logic                  done_q;
  logic                  quantum_valid_q;
  logic                  report_fresh_q;

  logic                  pass_start;
  logic                  skip_pass;
  logic                  last_fresh;
  logic   [QuantumW-1:0] quantum_floor;
  logic   [QuantumW-1:0] load_quantum;
  logic                  more_rounds;
  logic                  leave;

  assign pass_start = phase_start && phase == PhSurplus;
  assign skip_pass = shortfall || room == '0;
  assign more_rounds = (finishing_q || round_q != LastRound) && !round_stopped &&
      weight_sum != '0 && room != '0;
  assign leave = abandon || (state_q != StIdle && phase != PhSurplus);

  // Sizing. The sums stay in the sweep's registers until the next round starts, so the sizing
  // and the division read them there: the case is decided in one cycle and registered, and the
  // divider is loaded in the next. The step operand is F + 256(E_L - R) - 1, so that its sign
  // tells the step up from the step down, its complement is the 256(R - E_L) - F that the step up
  // divides, and it is itself the F - 256(R - E_L) - 1 whose quotient plus one is the ceiling of
  // the step down.
  logic [     StepW-1:0] step;
  logic                  step_up;
  logic                  step_mode;
  logic                  keep_level;
  logic [   ScaledW-1:0] scaled;
  logic                  scaled_positive;
  logic                  divide;
  logic [ DividendW-1:0] dividend;
  logic [WeightSumW-1:0] divisor;

  assign step = StepW'(level_words) + StepW'({level_extras, FracW'(0)}) +
      ~StepW'({room, FracW'(0)});
  assign step_up = step[StepW-1];
  assign step_mode = first_size_q && level_q != '0 && level_weight != '0;
  assign keep_level = first_size_q && level_q != '0 && level_weight == '0 && step_up;

  // 256(R - E) - S for the first fresh round and 256(R - E + n) for a later one, whose S is 0. S is
  // signed, and a debt adds to the dividend. The fraction byte of S is taken apart, as a borrow
  // from the whole words, so that the adder spans whole words only.
  logic [ScaledW-FracW-1:0] scaled_words;
  logic [        FracW-1:0] scaled_fraction;
  logic [ScaledW-FracW-1:0] scaled_count;

  assign scaled_count = first_size_q ? '0 : (ScaledW - FracW)'(open_count);
  assign scaled_fraction = FracW'(0) - deficit_sum[FracW-1:0];
  assign scaled_words = (ScaledW - FracW)'(room) - (ScaledW - FracW)'(pending_extras) -
      (ScaledW - FracW)'(signed'(deficit_sum[DeficitSumW-1:FracW])) -
      (ScaledW - FracW)'(deficit_sum[FracW-1:0] != '0) + scaled_count;
  assign scaled = {scaled_words, scaled_fraction};
  assign scaled_positive = !scaled[ScaledW-1] && scaled != '0;
  assign divide = step_mode || (!keep_level && weight_sum != '0 && scaled_positive);

  always_comb begin
    if (!step_mode_q) begin
      dividend = DividendW'(scaled[ScaledW-2:0]);
    end else if (!step_down_q) begin
      dividend = {{(DividendW - QuantumW) {1'b0}}, ~step[QuantumW-1:0]};
    end else begin
      dividend = step[DividendW-1:0];
    end
  end

  assign divisor = step_mode_q ? level_weight : weight_sum;

  logic                div_start;
  logic                div_busy;
  logic                div_valid;
  logic                div_overflow;
  logic [QuantumW-1:0] div_quotient;

  assign div_start = state_q == StStart && divide_q && !leave;

  olv_sp_div #(
      .DividendW(DividendW),
      .DivisorW (WeightSumW),
      .QuotientW(QuantumW)
  ) u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .cancel  (leave),
      .dividend(dividend),
      .divisor (divisor),
      .busy    (div_busy),
      .valid   (div_valid),
      .overflow(div_overflow),
      .quotient(div_quotient)
  );

  // Quantum from the quotient. The step down takes L - q - 1 as L + ~q, which carries out exactly
  // when the ceiling q + 1 is at most L.
  logic [  QuantumW:0] level_step;
  logic [QuantumW-1:0] sized_quantum;

  assign level_step = {1'b0, level_q} + {1'b0, step_down_q ? ~div_quotient : div_quotient};

  always_comb begin
    if (!step_mode_q) begin
      sized_quantum = div_overflow ? '1 : div_quotient;
    end else if (!step_down_q) begin
      sized_quantum = level_step[QuantumW] ? '1 : level_step[QuantumW-1:0];
    end else begin
      sized_quantum = (!div_overflow && level_step[QuantumW]) ? level_step[QuantumW-1:0] : '0;
    end
  end

  // The last fresh round that the pass can run takes at least 256 * G while G words are left. The
  // first fresh round is sized by the steps alone, even where it is the last.
  assign last_fresh = !first_size_q && round_q == LastRound;
  assign quantum_floor = {min_grant, FracW'(0)};
  assign load_quantum = (last_fresh && room >= min_grant &&
      next_quantum_q[QuantumW-1:FracW] < min_grant) ? quantum_floor : next_quantum_q;

  // Round sequence. The quantum register keeps the quantum of the last round launched, which is
  // the unfinished round's whenever the unfinished flag is set, because a new quantum is loaded
  // only while no round is unfinished. The first fresh round's quantum waits in next_quantum_q
  // while a finishing round runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      round_q <= '0;
      first_size_q <= 1'b0;
      step_mode_q <= 1'b0;
      step_down_q <= 1'b0;
      keep_level_q <= 1'b0;
      divide_q <= 1'b0;
      next_quantum_q <= '0;
      quantum_q <= '0;
      finishing_q <= 1'b0;
      probing_q <= 1'b0;
      fresh_q <= 1'b0;
      unfinished_q <= 1'b0;
      done_q <= 1'b0;
      quantum_valid_q <= 1'b0;
      report_fresh_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      quantum_valid_q <= 1'b0;
      if (leave) begin
        state_q <= StIdle;
      end else begin
        case (state_q)
          StIdle: begin
            if (pass_start) begin
              if (skip_pass) begin
                done_q <= 1'b1;
                quantum_valid_q <= 1'b1;
                report_fresh_q <= 1'b0;
              end else begin
                first_size_q <= 1'b1;
                round_q <= '0;
                fresh_q <= 1'b0;
                finishing_q <= unfinished_q;
                state_q <= StSize;
              end
            end
          end
          StSize: begin
            step_mode_q <= step_mode;
            step_down_q <= !step_up;
            keep_level_q <= keep_level;
            divide_q <= divide;
            state_q <= StStart;
          end
          StStart: begin
            if (divide_q) begin
              state_q <= StDivide;
            end else begin
              next_quantum_q <= keep_level_q ? level_q : '0;
              state_q <= StLoad;
            end
          end
          StDivide: begin
            if (div_valid) begin
              next_quantum_q <= sized_quantum;
              state_q <= StLoad;
            end
          end
          StLoad: begin
            if (!finishing_q) begin
              quantum_q <= load_quantum;
            end
            state_q <= StLaunch;
          end
          StLaunch: begin
            probing_q <= !finishing_q && !fresh_q;
            if (!finishing_q && !fresh_q) begin
              quantum_valid_q <= 1'b1;
              report_fresh_q  <= 1'b1;
            end
            if (!finishing_q) begin
              fresh_q <= 1'b1;
            end
            unfinished_q <= 1'b1;
            state_q <= StRound;
          end
          StRound: begin
            if (sweep_done) begin
              unfinished_q <= round_stopped;
              if (more_rounds) begin
                if (!finishing_q) begin
                  round_q <= round_q + RoundW'(1);
                end
                finishing_q <= 1'b0;

                // The first fresh round was sized before the finishing round ran
                if (finishing_q) begin
                  state_q <= StLoad;
                end else begin
                  first_size_q <= 1'b0;
                  state_q <= StSize;
                end
              end else begin
                done_q  <= 1'b1;
                state_q <= StIdle;
                if (!fresh_q) begin
                  quantum_valid_q <= 1'b1;
                  report_fresh_q  <= 1'b0;
                end
              end
            end
          end
          default: state_q <= StIdle;
        endcase
      end
    end
  end

  // Carried level, set or raised as each round starts. The level past the resume pointer comes
  // from the same adder without a register of its own: its inputs hold still outside the rounds,
  // and the sweep engine registers it ahead of its multiplier.
  logic [  QuantumW:0] level_sum;
  logic [QuantumW-1:0] level_raised;

  assign level_sum = {1'b0, level_q} + {1'b0, quantum_q};
  assign level_raised = level_sum[QuantumW] ? '1 : level_sum[QuantumW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      pass_first_q <= 1'b0;
    end else if (pass_start) begin
      pass_first_q <= 1'b1;
    end else if (round_start) begin
      level_q <= pass_first_q ? quantum_q : level_raised;
      pass_first_q <= 1'b0;
    end
  end

  // Resume pointer and open turn, which the finishing round takes up as it starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_q <= '0;
      turn_open_q <= 1'b0;
    end else begin
      if (resume_valid) begin
        resume_q <= resume_slot;
      end
      if (resume_valid) begin
        turn_open_q <= resume_cut;
      end else if (round_start) begin
        turn_open_q <= 1'b0;
      end
    end
  end

  // An abandon in the launch cycle must not start a sweep, so the pulse is gated as well
  assign round_start = state_q == StLaunch && !leave;
  assign finishing = finishing_q;
  assign probing = (state_q == StLaunch) ? !finishing_q && !fresh_q : probing_q;
  assign quantum = quantum_q;
  assign first_slot = resume_q;
  assign turn_open = turn_open_q;
  assign unfinished = unfinished_q;
  assign done = done_q && !abandon;
  assign level = level_q;
  assign level_finish = unfinished_q ? level_raised : level_q;
  assign quantum_valid = quantum_valid_q;

  // The launched quantum stays in quantum_q through the round, so the report needs no copy
  assign quantum_first = report_fresh_q ? quantum_q : '0;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned PassRoundW = 4;
  localparam int unsigned DivCountW = 2;
  localparam longint QuantumTop = (longint'(1) << QuantumW) - 1;

  logic [ PassRoundW-1:0] pass_rounds_q;
  logic [ PassRoundW-1:0] pass_probes_q;
  logic [  DivCountW-1:0] round_divisions_q;
  logic                   pass_unfinished_q;
  logic [   QuantumW-1:0] unfinished_quantum_q;
  logic [      SlotW-1:0] unfinished_slot_q;

  // Sums as the sizing found them
  logic [      WordW-1:0] seen_room_q;
  logic [ WeightSumW-1:0] seen_weight_q;
  logic [      WordW-1:0] seen_extras_q;
  logic [DeficitSumW-1:0] seen_deficit_q;
  logic [LevelWordsW-1:0] seen_level_words_q;
  logic [ WeightSumW-1:0] seen_level_weight_q;
  logic [      WordW-1:0] seen_level_extras_q;
  logic [   QuantumW-1:0] seen_level_q;
  logic [      WordW-1:0] later_room_q;
  logic [ WeightSumW-1:0] later_weight_q;
  logic [      WordW-1:0] later_extras_q;
  logic [        SlotW:0] later_count_q;

  // The first fresh round's case and its quantum against it, by products only
  typedef enum logic [1:0] {
    CaseStepUp,
    CaseStepDown,
    CaseKeep,
    CaseFallback
  } size_case_e;

  size_case_e first_case;
  longint     first_level;
  longint     first_level_weight;
  longint     first_weight;
  longint     first_need;
  longint     first_room;
  longint     first_scaled;
  longint     later_share;
  longint     launched;
  longint     launched_step;
  longint     level_with_quantum;
  longint     level_expected;
  logic       sizing;
  logic       first_fresh_start;
  logic       later_fresh_start;

  assign first_level = longint'(seen_level_q);
  assign first_level_weight = longint'(seen_level_weight_q);
  assign first_weight = longint'(seen_weight_q);
  assign first_need = 256 * longint'(seen_level_extras_q) + longint'(seen_level_words_q);
  assign first_room = 256 * longint'(seen_room_q);
  assign first_scaled = first_room - 256 * longint'(seen_extras_q) -
      longint'(signed'(seen_deficit_q));
  assign later_share = (longint'(later_room_q) + longint'(later_count_q) > longint'(later_extras_q))
      ? 256 * (longint'(later_room_q) + longint'(later_count_q) - longint'(later_extras_q)) : 0;
  assign launched = longint'(quantum);
  assign launched_step = first_need - first_room;
  assign level_with_quantum = (longint'(level) + launched > QuantumTop) ? QuantumTop :
      longint'(level) + launched;
  assign level_expected = (pass_rounds_q == '0) ? launched : level_with_quantum;

  always_comb begin
    if (first_level > 0 && first_level_weight > 0) begin
      first_case = (first_need <= first_room) ? CaseStepUp : CaseStepDown;
    end else if (first_level > 0 && first_need <= first_room) begin
      first_case = CaseKeep;
    end else begin
      first_case = CaseFallback;
    end
  end

  // Fresh rounds started so far in the pass
  logic [PassRoundW-1:0] fresh_rounds;
  assign fresh_rounds = pass_rounds_q - PassRoundW'(pass_unfinished_q && pass_rounds_q != '0);

  assign sizing = state_q == StSize || state_q == StStart || state_q == StDivide;
  assign first_fresh_start = round_start && !finishing && pass_rounds_q == PassRoundW'(
      pass_unfinished_q);
  assign later_fresh_start = round_start && !finishing && !first_fresh_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_room_q <= '0;
      seen_weight_q <= '0;
      seen_extras_q <= '0;
      seen_deficit_q <= '0;
      seen_level_words_q <= '0;
      seen_level_weight_q <= '0;
      seen_level_extras_q <= '0;
      seen_level_q <= '0;
      later_room_q <= '0;
      later_weight_q <= '0;
      later_extras_q <= '0;
      later_count_q <= '0;
    end else begin
      if (pass_start) begin
        seen_room_q <= room;
        seen_weight_q <= weight_sum;
        seen_extras_q <= pending_extras;
        seen_deficit_q <= deficit_sum;
        seen_level_words_q <= level_words;
        seen_level_weight_q <= level_weight;
        seen_level_extras_q <= level_extras;
        seen_level_q <= level_q;
      end
      if (sweep_done && state_q == StRound) begin
        later_room_q   <= room;
        later_weight_q <= weight_sum;
        later_extras_q <= pending_extras;
        later_count_q  <= open_count;
      end
    end
  end

  // Rounds and first fresh rounds of the pass, and the round it found unfinished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_rounds_q <= '0;
      pass_probes_q <= '0;
      pass_unfinished_q <= 1'b0;
      unfinished_quantum_q <= '0;
      unfinished_slot_q <= '0;
    end else if (pass_start) begin
      pass_rounds_q <= '0;
      pass_probes_q <= '0;
      pass_unfinished_q <= unfinished_q;
      unfinished_quantum_q <= quantum_q;
      unfinished_slot_q <= resume_q;
    end else if (round_start) begin
      if (pass_rounds_q != '1) pass_rounds_q <= pass_rounds_q + PassRoundW'(1);
      if (probing && pass_probes_q != '1) pass_probes_q <= pass_probes_q + PassRoundW'(1);
    end
  end

  // Divisions started since the last round start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_divisions_q <= '0;
    end else if (round_start || pass_start) begin
      round_divisions_q <= '0;
    end else if (div_start && round_divisions_q != '1) begin
      round_divisions_q <= round_divisions_q + DivCountW'(1);
    end
  end

  // A finishing round and max_rounds fresh ones must leave every sweep of a map its own tag
  olv_sp_rounds_config_a :
  assert property (@(posedge clk)
      Config.max_rounds >= 1 && Config.max_rounds + 3 <= (1 << SweepTagW));

  olv_sp_round_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> phase == PhSurplus);

  olv_sp_round_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start |-> (finishing ? pass_rounds_q == '0
          : fresh_rounds < PassRoundW'(Config.max_rounds) && round_q == RoundW'(fresh_rounds)));

  // A finishing round is the first of its pass and starts at the resume pointer with the quantum
  // of the unfinished round, whatever the minimum grant
  olv_sp_finish_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start |-> finishing == (pass_rounds_q == '0 && pass_unfinished_q));

  olv_sp_finish_saved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start && finishing |-> quantum == unfinished_quantum_q
          && first_slot == unfinished_slot_q && round_divisions_q <= DivCountW'(1));

  olv_sp_probe_first_fresh_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start |-> probing == first_fresh_start);

  olv_sp_probe_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) pass_probes_q <= PassRoundW'(1));

  olv_sp_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StSize |-> first_size_q || (room != '0 && weight_sum != '0));

  // The sizing and the division read the sweep's sums after the cycle they were found in
  olv_sp_sums_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sizing && first_size_q |-> room == seen_room_q && weight_sum == seen_weight_q
          && pending_extras == seen_extras_q && deficit_sum == seen_deficit_q
          && level_words == seen_level_words_q && level_weight == seen_level_weight_q
          && level_extras == seen_level_extras_q);

  olv_sp_later_sums_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sizing && !first_size_q |-> room == later_room_q && weight_sum == later_weight_q
          && pending_extras == later_extras_q && open_count == later_count_q && deficit_sum == '0);

  olv_sp_round_sums_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done && state_q == StRound |-> deficit_sum == '0 && level_words == '0
          && level_weight == '0 && level_extras == '0);

  // First fresh round: step up, step down floored at 0, L kept, or the division from zero
  olv_sp_step_up_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_fresh_start && first_case == CaseStepUp |-> launched >= first_level
          && (launched == QuantumTop
              ? (QuantumTop - first_level) * first_level_weight <= -launched_step
              : (launched - first_level) * first_level_weight <= -launched_step
                && -launched_step < (launched - first_level + 1) * first_level_weight));

  olv_sp_step_down_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_fresh_start && first_case == CaseStepDown |-> launched < first_level
          && (launched == 0
              ? launched_step > (first_level - 1) * first_level_weight
              : (first_level - launched - 1) * first_level_weight < launched_step
                && launched_step <= (first_level - launched) * first_level_weight));

  olv_sp_keep_level_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_fresh_start && first_case == CaseKeep |-> launched == first_level);

  olv_sp_fallback_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_fresh_start && first_case == CaseFallback |->
          (first_weight == 0 || first_scaled <= 0) ? launched == 0
          : launched * first_weight <= first_scaled
            && first_scaled < (launched + 1) * first_weight);

  // A later fresh round takes the quotient, or 256 * G in the last one when that is more
  longint later_floor;
  assign later_floor = (32'(fresh_rounds) + 1 == Config.max_rounds && later_room_q >= min_grant) ?
      256 * longint'(min_grant) : 0;

  olv_sp_later_quantum_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      later_fresh_start |-> launched >= later_floor
          && later_share < (launched + 1) * longint'(later_weight_q)
          && (launched == later_floor || launched * longint'(later_weight_q) <= later_share)
          || launched == QuantumTop && launched * longint'(later_weight_q) <= later_share);

  // One division at most before each round, none between a finishing round and the first fresh
  // round, which was sized ahead of it
  olv_sp_one_division_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start |-> round_divisions_q <= DivCountW'(1)
          && (!first_fresh_start || !pass_unfinished_q || round_divisions_q == '0));

  olv_sp_div_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);

  olv_sp_no_done_sizing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done |-> !div_busy && !sizing && state_q != StLoad && state_q != StLaunch);

  // Carried level: set by the first round of a pass, raised by every later one, held otherwise
  olv_sp_level_set_a :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |=> longint'(level) == $past(
      level_expected
  ));

  olv_sp_level_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) !round_start |=> $stable(level));

  olv_sp_level_finish_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      longint'(level_finish) == (unfinished ? level_with_quantum : longint'(level)));

  // Outside the rounds the level past the resume pointer holds still
  olv_sp_level_finish_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StIdle && $past(
      state_q == StIdle
  ) |-> $stable(
      level_finish
  ));

  // A round that the room stopped leaves no room or no weight, so it is the last of its pass
  olv_sp_stop_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done && state_q == StRound && round_stopped |-> room == '0 || weight_sum == '0);

  olv_sp_unfinished_round_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StRound |-> unfinished_q);

  olv_sp_one_report_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      quantum_valid |-> pass_probes_q <= PassRoundW'(1));

  olv_sp_done_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && round_start));

  olv_sp_done_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> fresh_rounds <= PassRoundW'(Config.max_rounds));

  olv_sp_resume_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      resume_valid |-> 32'(resume_slot) < Config.num_tcont);

  olv_sp_resume_follow_a :
  assert property (@(posedge clk) disable iff (!rst_n) resume_valid |=> first_slot == $past(
      resume_slot
  ));

  // An open turn belongs to a cut, which always leaves its round unfinished
  olv_sp_turn_unfinished_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_open && state_q == StIdle |-> unfinished);

  olv_sp_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        state_q,
        round_start,
        finishing,
        probing,
        unfinished,
        done,
        quantum_valid,
        first_slot,
        level,
        level_finish
      }
  ));
`endif

endmodule
