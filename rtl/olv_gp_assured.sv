// Hint and assured grant of one slot in the assured sweep
//
// The want half consumes the hint stored for the map being built (its frame, Alloc-ID and the
// slot's hint enable are checked as the entry is read), raises the demand by it and works out the
// assured want from the credit, the demand and the maximum, all without the room.
// The fit half cuts the registered want to the room left after the allocation's extras.
// A hint that is valid but not used counts as dropped, and so does a stale one left in the lane
// by a pass that was cut short; both are cleared.

module olv_gp_assured
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    // Clock and reset of the checks only
    input logic clk,
    input logic rst_n,

    // Hint and want
    // verilator lint_off UNUSEDSIGNAL
    input  tc_conf_t              conf,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  eligible,
    input  tc_state_t             state,
    input  logic                  hint_valid,
    input  logic                  hint_match,
    input  logic      [WordW-1:0] hint_words,
    output tc_state_t             state_o,
    output logic      [WordW-1:0] words,
    output logic                  hint_clear,
    output logic                  hint_drop,

    // Fit against the room
    input  logic  [WordW-1:0] fit_words,
    input  room_t             room,
    output logic  [WordW-1:0] grant,
    output logic              alloc,
    output logic              shortfall
);

  localparam int unsigned CreditW = RateW + 1;
  localparam int unsigned WholeW = CreditW - FracW;
  localparam bit HasHints = (Config.build == BuildCo);

  logic [CreditW-1:0] credit;
  logic [ WholeW-1:0] whole;
  logic [  WordW-1:0] credit_words;
  logic               hint_stored;
  logic               hint_use;
  logic [  WordW-1:0] demand_left;
  logic [  WordW-1:0] hint_left;
  logic [  WordW-1:0] max_left;
  logic [  WordW-1:0] want_demand;
  logic [  WordW-1:0] want_limit;

  // Hint
  assign hint_stored = HasHints && hint_valid;
  assign hint_use = hint_stored && hint_match && eligible;
  assign hint_clear = hint_stored;
  assign hint_drop = hint_stored && !hint_use;

  // Credit
  assign credit = CreditW'(conf.assured_rate) + CreditW'(state.assured_frac);
  assign whole = credit[CreditW-1:FracW];
  assign credit_words = sat_word(32'(whole));

  // Demand and maximum left, the hint taken in parallel with the stored demand
  assign demand_left = (state.demand > state.grant) ? state.demand - state.grant : '0;
  assign hint_left = (hint_words > state.grant) ? hint_words - state.grant : '0;
  assign max_left = (conf.max_words > state.grant) ? conf.max_words - state.grant : '0;
  assign want_demand = (hint_use && (hint_left > demand_left)) ? hint_left : demand_left;
  assign want_limit = (credit_words < max_left) ? credit_words : max_left;
  assign words = !eligible ? '0 : (want_demand < want_limit) ? want_demand : want_limit;

  always_comb begin
    state_o = state;
    if (hint_use && (hint_words > state.demand)) begin
      state_o.demand = hint_words;
    end
    if (eligible) begin
      state_o.assured_frac = credit[FracW-1:0];
    end else begin
      state_o.fixed_frac   = '0;
      state_o.assured_frac = '0;
      state_o.deficit      = '0;
    end
  end

  // Fit
  assign grant = !room.room_ok ? '0 : (fit_words < room.avail) ? fit_words : room.avail;
  assign alloc = (grant != '0);
  assign shortfall = (fit_words != '0) && (grant < fit_words);

  // Assertions
`ifndef SYNTHESIS
  // The checks are sampled on the parent's clock and held off in reset. Immediate checks would
  // fire at time 0 on a random start, before reset is applied.
  olv_gp_assured_hint_consumed_a :
  assert property (@(posedge clk) disable iff (!rst_n) hint_use |-> hint_clear && !hint_drop);

  olv_gp_assured_fit_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc |-> grant <= room.avail && grant <= fit_words);
`endif

endmodule
