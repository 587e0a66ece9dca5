// Surplus round control
//
// We skip the surplus rounds after a shortfall or when no room is left. Otherwise a round that an
// earlier pass left unfinished is finished first, from the resume pointer with its own quantum
// (or the minimum grant, if a commit has raised it above that), and fresh rounds from slot 0
// follow, up to four rounds in all. A fresh round is sized at its start from the room R, weight
// sum W and pending extras E that the previous sweep left, with a sequential divider giving
// max(ceil((R - E) / W), G), or G when W is 0 or E is at least R. A round counts as unfinished
// from its start until its sweep reports that it reached the last slot, so a round that the room
// stopped, or that an abandon cut short, is finished in the next pass that runs surplus rounds.

module olv_sp
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  phase_e                  phase,
    input  logic                    phase_start,
    input  logic                    abandon,
    // verilator lint_off UNUSEDSIGNAL
    input  sched_t                  sched,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    sweep_done,
    input  logic   [     WordW-1:0] room,
    input  logic   [WeightSumW-1:0] weight_sum,
    input  logic   [     WordW-1:0] pending_extras,
    input  logic                    round_stopped,
    input  logic                    shortfall,
    input  logic                    resume_valid,
    input  logic   [     SlotW-1:0] resume_slot,
    input  logic                    resume_cut,
    output logic                    round_start,
    output logic                    finishing,
    output logic                    probing,
    output logic   [     WordW-1:0] quantum,
    output logic   [     SlotW-1:0] first_slot,
    output logic                    turn_open,
    output logic                    unfinished,
    output logic                    done,
    output logic                    quantum_valid,
    output logic   [     WordW-1:0] quantum_first
);

  localparam int unsigned RoundW = 2;
  localparam int unsigned DividendW = ((WordW > WeightSumW) ? WordW : WeightSumW) + 1;
  localparam logic [RoundW-1:0] LastRound = RoundW'(Config.max_rounds - 1);

  typedef enum logic [2:0] {
    StIdle,
    StSize,
    StDivide,
    StLaunch,
    StRound
  } state_e;

  state_e                  state_q;
  logic   [    RoundW-1:0] round_q;
  logic   [     WordW-1:0] room_q;
  logic   [WeightSumW-1:0] weight_q;
  logic   [     WordW-1:0] extras_q;
  logic   [     WordW-1:0] quantum_q;
  logic                    finishing_q;
  logic                    probing_q;
  logic                    fresh_q;
  logic                    unfinished_q;
  logic   [     SlotW-1:0] resume_q;
  logic                    turn_open_q;
  logic                    done_q;
  logic                    quantum_valid_q;
  logic   [     WordW-1:0] quantum_first_q;

  logic                    pass_start;
  logic                    skip_pass;
  logic                    more_rounds;
  logic                    leave;
  logic                    div_start;
  logic                    div_busy;
  logic                    div_valid;
  logic   [     WordW-1:0] div_quotient;
  logic   [     WordW-1:0] share_room;
  logic   [ DividendW-1:0] dividend;

  assign pass_start = phase_start && phase == PhSurplus;
  assign skip_pass = shortfall || room == '0;
  assign more_rounds = round_q != LastRound && !round_stopped && weight_sum != '0 && room != '0;
  assign leave = abandon || (state_q != StIdle && phase != PhSurplus);

  // Quantum division, ceil((R - E) / W) as floor((R - E + W - 1) / W). With E at or above R
  // the quotient is 0 and the minimum grant sets the quantum.
  assign share_room = (room_q > extras_q) ? room_q - extras_q : '0;
  assign dividend = DividendW'(share_room) + DividendW'(weight_q) - DividendW'(1);
  assign div_start = state_q == StSize && weight_q != '0 && !leave;

  // The quotient fits WordW bits because it never exceeds the room
  olv_sp_div #(
      .DividendW(DividendW),
      .DivisorW (WeightSumW),
      .QuotientW(WordW)
  ) u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .cancel  (leave),
      .dividend(dividend),
      .divisor (weight_q),
      .busy    (div_busy),
      .valid   (div_valid),
      .quotient(div_quotient)
  );

  // Round sequence. The quantum register keeps the quantum of the last round launched, which is
  // the unfinished round's whenever the unfinished flag is set, because a fresh round is sized
  // only after the round before it has finished.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      round_q <= '0;
      room_q <= '0;
      weight_q <= '0;
      extras_q <= '0;
      quantum_q <= '0;
      finishing_q <= 1'b0;
      probing_q <= 1'b0;
      fresh_q <= 1'b0;
      unfinished_q <= 1'b0;
      done_q <= 1'b0;
      quantum_valid_q <= 1'b0;
      quantum_first_q <= '0;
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
                quantum_first_q <= '0;
              end else begin
                room_q <= room;
                weight_q <= weight_sum;
                extras_q <= pending_extras;
                round_q <= '0;
                fresh_q <= 1'b0;
                finishing_q <= unfinished_q;
                state_q <= unfinished_q ? StLaunch : StSize;

                // A commit may have raised the minimum grant since the round was left
                if (unfinished_q && quantum_q < sched.min_grant) begin
                  quantum_q <= sched.min_grant;
                end
              end
            end
          end
          StSize: begin
            if (weight_q == '0) begin
              quantum_q <= sched.min_grant;
              state_q   <= StLaunch;
            end else begin
              state_q <= StDivide;
            end
          end
          StDivide: begin
            if (div_valid) begin
              quantum_q <= (div_quotient > sched.min_grant) ? div_quotient : sched.min_grant;
              state_q   <= StLaunch;
            end
          end
          StLaunch: begin
            probing_q <= !finishing_q && !fresh_q;
            if (!finishing_q && !fresh_q) begin
              quantum_valid_q <= 1'b1;
              quantum_first_q <= quantum_q;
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
                room_q <= room;
                weight_q <= weight_sum;
                extras_q <= pending_extras;
                round_q <= round_q + RoundW'(1);
                finishing_q <= 1'b0;
                state_q <= StSize;
              end else begin
                done_q  <= 1'b1;
                state_q <= StIdle;
                if (!fresh_q) begin
                  quantum_valid_q <= 1'b1;
                  quantum_first_q <= '0;
                end
              end
            end
          end
          default: state_q <= StIdle;
        endcase
      end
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
  assign quantum_valid = quantum_valid_q;
  assign quantum_first = quantum_first_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned ProductW = WordW + WeightSumW + 1;
  localparam int unsigned PassRoundW = 4;
  localparam int unsigned DivCountW = 2;

  logic [PassRoundW-1:0] pass_rounds_q;
  logic [PassRoundW-1:0] pass_probes_q;
  logic [ DivCountW-1:0] round_divisions_q;
  logic                  pass_unfinished_q;
  logic [     WordW-1:0] unfinished_quantum_q;
  logic [     SlotW-1:0] unfinished_slot_q;
  logic [  ProductW-1:0] share_wide;
  logic [     WordW-1:0] finish_quantum;
  logic [  ProductW-1:0] weight_wide;
  logic [  ProductW-1:0] quantum_wide;
  logic [  ProductW-1:0] quotient_wide;

  assign share_wide = (room_q > extras_q) ? ProductW'(room_q) - ProductW'(extras_q) : '0;
  assign weight_wide = ProductW'(weight_q);
  assign finish_quantum =
      (unfinished_quantum_q > sched.min_grant) ? unfinished_quantum_q : sched.min_grant;
  assign quantum_wide = ProductW'(quantum);
  assign quotient_wide = ProductW'(div_quotient);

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

  olv_sp_rounds_config_a :
  assert property (@(posedge clk) Config.max_rounds >= 1 && Config.max_rounds <= 4);

  olv_sp_round_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> phase == PhSurplus);

  olv_sp_round_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start |-> pass_rounds_q < PassRoundW'(Config.max_rounds)
          && round_q == RoundW'(pass_rounds_q));

  // A finishing round is the first of its pass, starts at the resume pointer with the quantum
  // of the unfinished round, or the minimum grant if that is larger, and needs no division
  olv_sp_finish_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start |-> finishing == (pass_rounds_q == '0 && pass_unfinished_q));

  olv_sp_finish_saved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start && finishing |-> quantum == finish_quantum
          && first_slot == unfinished_slot_q && round_divisions_q == '0);

  olv_sp_probe_first_fresh_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start |-> probing == (!finishing && pass_rounds_q == PassRoundW'(pass_unfinished_q)));

  olv_sp_probe_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) pass_probes_q <= PassRoundW'(1));

  olv_sp_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StSize |-> room_q != '0 && (round_q == '0 || weight_q != '0));

  olv_sp_quotient_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      div_valid |-> quotient_wide * weight_wide <= share_wide + weight_wide - ProductW'(1)
          && share_wide + weight_wide - ProductW'(1) < (quotient_wide + ProductW'(1)) * weight_wide);

  olv_sp_quantum_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start && !finishing |-> quantum >= sched.min_grant
          && (weight_q == '0 ? quantum == sched.min_grant
              : quantum_wide * weight_wide >= share_wide
                && (quantum == sched.min_grant
                    || (quantum_wide - ProductW'(1)) * weight_wide < share_wide)));

  // A fresh round that reached its last slot has made an allocation to every slot it leaves in
  // the weight sum, so the round after it owes no extras
  olv_sp_extras_spent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done && state_q == StRound && !finishing_q && more_rounds |-> pending_extras == '0);

  olv_sp_one_division_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start && !finishing |-> round_divisions_q == DivCountW'(weight_q != '0));

  olv_sp_div_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);

  olv_sp_no_done_sizing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done |-> !div_busy && state_q != StSize && state_q != StDivide
          && state_q != StLaunch);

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
      done |-> pass_rounds_q <= PassRoundW'(Config.max_rounds));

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
      {state_q, round_start, finishing, probing, unfinished, done, quantum_valid, first_slot}
  ));
`endif

endmodule
