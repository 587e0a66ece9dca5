// Surplus round control
//
// At the start of the surplus phase we either skip the rounds (shortfall or no room) or take the
// weight sum W left by the assured sweep and size the quantum as the larger of ceil(F / W) and
// the minimum grant, with a sequential divider. Every round of the pass uses that one quantum.
// Sizing it from the frame rather than the room left, and keeping it for the later rounds, keeps
// every visit worth the same, which the fairness bound relies on. Each round is a sweep from the
// resume pointer, and when it ends the new room and weight sum decide whether another one runs (a round cut short by the room comes back with a weight sum of 0). The sweep
// moves the resume pointer past every whole surplus grant and onto a cut slot, whose turn stays
// open so that the next pass serves its deficit before adding a quantum.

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
    input  logic                    shortfall,
    input  logic                    resume_valid,
    input  logic   [     SlotW-1:0] resume_slot,
    input  logic                    resume_cut,
    output logic                    round_start,
    output logic   [           1:0] round,
    output logic   [     WordW-1:0] quantum,
    output logic   [     SlotW-1:0] first_slot,
    output logic                    turn_open,
    output logic                    done,
    output logic                    quantum_valid,
    output logic   [     WordW-1:0] quantum_first
);

  localparam int unsigned RoundW = 2;
  localparam int unsigned DividendW = WeightSumW + 1;
  localparam logic [RoundW-1:0] LastRound = RoundW'(Config.max_rounds - 1);
  localparam logic [WordW-1:0] FrameWords = WordW'(Config.frame_words);

  typedef enum logic [2:0] {
    StIdle,
    StSize,
    StDivide,
    StLaunch,
    StRound
  } state_e;

  state_e                  state_q;
  logic   [    RoundW-1:0] round_q;
  logic   [WeightSumW-1:0] weight_q;
  logic   [     WordW-1:0] quantum_q;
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
  logic   [ DividendW-1:0] dividend;

  assign pass_start = phase_start && phase == PhSurplus;
  assign skip_pass = shortfall || room == '0;
  assign more_rounds = round_q != LastRound && weight_sum != '0 && room != '0;
  assign leave = abandon || (state_q != StIdle && phase != PhSurplus);

  // Quantum division, ceil(F / W) as floor((F + W - 1) / W)
  assign dividend = DividendW'(FrameWords) + DividendW'(weight_q) - DividendW'(1);
  assign div_start = state_q == StSize && weight_q != '0;

  olv_sp_div #(
      .DividendW(DividendW),
      .DivisorW (WeightSumW),
      .QuotientW(WordW)
  ) u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .dividend(dividend),
      .divisor (weight_q),
      .busy    (div_busy),
      .valid   (div_valid),
      .quotient(div_quotient)
  );

  // Round sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      round_q <= '0;
      weight_q <= '0;
      quantum_q <= '0;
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
                weight_q <= weight_sum;
                round_q  <= '0;
                state_q  <= StSize;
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
            if (round_q == '0) begin
              quantum_valid_q <= 1'b1;
              quantum_first_q <= quantum_q;
            end
            state_q <= StRound;
          end
          StRound: begin
            if (sweep_done) begin
              if (more_rounds) begin
                round_q <= round_q + RoundW'(1);
                state_q <= StLaunch;
              end else begin
                done_q  <= 1'b1;
                state_q <= StIdle;
              end
            end
          end
          default: state_q <= StIdle;
        endcase
      end
    end
  end

  // Resume pointer and open turn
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
  assign round = round_q;
  assign quantum = quantum_q;
  assign first_slot = resume_q;
  assign turn_open = turn_open_q;
  assign done = done_q && !abandon;
  assign quantum_valid = quantum_valid_q;
  assign quantum_first = quantum_first_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned ProductW = WordW + WeightSumW + 1;
  localparam int unsigned PassRoundW = 4;

  logic [PassRoundW-1:0] pass_rounds_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_rounds_q <= '0;
    end else if (pass_start) begin
      pass_rounds_q <= '0;
    end else if (round_start && pass_rounds_q != '1) begin
      pass_rounds_q <= pass_rounds_q + PassRoundW'(1);
    end
  end

  olv_sp_rounds_config_a :
  assert property (@(posedge clk) Config.max_rounds >= 1 && Config.max_rounds <= 4);

  olv_sp_round_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) round_start |-> phase == PhSurplus);

  olv_sp_round_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start |-> pass_rounds_q < PassRoundW'(Config.max_rounds)
          && round == RoundW'(pass_rounds_q));

  olv_sp_quotient_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      div_valid |-> ProductW'(div_quotient) * ProductW'(weight_q)
          <= ProductW'(FrameWords) + ProductW'(weight_q) - ProductW'(1)
          && ProductW'(FrameWords) + ProductW'(weight_q) - ProductW'(1)
          < (ProductW'(div_quotient) + ProductW'(1)) * ProductW'(weight_q));

  olv_sp_quantum_floor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_start |-> quantum >= sched.min_grant
          && (weight_q == '0 || ProductW'(quantum) * ProductW'(weight_q) >= ProductW'(FrameWords)));

  olv_sp_div_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);

  olv_sp_one_report_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      quantum_valid |-> pass_rounds_q <= PassRoundW'(1));

  olv_sp_done_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && round_start));

  olv_sp_resume_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      resume_valid |-> 32'(resume_slot) < Config.num_tcont);

  olv_sp_resume_follow_a :
  assert property (@(posedge clk) disable iff (!rst_n) resume_valid |=> first_slot == $past(
      resume_slot
  ));

  olv_sp_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {state_q, round_start, done, quantum_valid, first_slot}
  ));
`endif

endmodule
