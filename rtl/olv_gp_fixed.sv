// Fixed grant and poll of one slot in the fixed sweep
//
// The credit half runs a pipeline stage ahead of the room step: it adds the rate to the kept
// fraction, keeps the new fraction and decides whether the slot wants a fixed grant or a poll.
// The fit half sees only the registered offer and the room context, so the room loop through
// olv_sweep_charge stays short. A fixed grant is all or nothing; a poll that does not fit is
// skipped without a shortfall.

module olv_gp_fixed
  import olv_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter olv_config_t Config = DefaultConfig
    // verilator lint_on UNUSEDPARAM
) (
    // Clock and reset of the checks only
    input logic clk,
    input logic rst_n,

    // Credit and poll
    // verilator lint_off UNUSEDSIGNAL
    input  tc_conf_t              conf,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  eligible,
    input  tc_state_t             state,
    // verilator lint_off UNUSEDSIGNAL
    input  sched_t                sched,
    // verilator lint_on UNUSEDSIGNAL
    output tc_state_t             state_o,
    output logic      [WordW-1:0] words,
    output logic                  request,

    // Fit against the room
    input  logic  [WordW-1:0] fit_words,
    input  logic              fit_request,
    input  room_t             room,
    output logic              alloc,
    output logic              shortfall
);

  localparam int unsigned CreditW = RateW + 1;
  localparam int unsigned WholeW = CreditW - FracW;
  localparam logic [AgeW-1:0] ReportAgePoll = AgeW'(2);

  logic [CreditW-1:0] credit;
  logic [ WholeW-1:0] whole;
  logic               poll_due;
  logic               poll;

  // Credit
  assign credit = CreditW'(conf.fixed_rate) + CreditW'(state.fixed_frac);
  assign whole = credit[CreditW-1:FracW];
  assign words = eligible ? sat_word(32'(whole)) : '0;

  // Poll
  assign poll_due = (state.poll_age >= sched.poll_interval) ||
      ((state.demand != '0) && (state.rpt_age >= ReportAgePoll));
  assign poll = eligible && (conf.src == SrcReport) && (words == '0) && poll_due;
  assign request = (words != '0) || poll;

  // An ineligible slot keeps no fraction and no deficit
  always_comb begin
    state_o = state;
    if (eligible) begin
      state_o.fixed_frac = credit[FracW-1:0];
    end else begin
      state_o.fixed_frac   = '0;
      state_o.assured_frac = '0;
      state_o.deficit      = '0;
    end
  end

  // Fit
  assign alloc = fit_request && room.room_ok && (room.avail >= fit_words);
  assign shortfall = (fit_words != '0) && !alloc;

  // Assertions
`ifndef SYNTHESIS
  // The checks are sampled on the parent's clock and held off in reset. Immediate checks would
  // fire at time 0 on a random start, before reset is applied.
  olv_gp_fixed_request_eligible_a :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> eligible);

  olv_gp_fixed_fit_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> room.avail >= fit_words);
`endif

endmodule
