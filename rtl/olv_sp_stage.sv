// Surplus offer of one slot, before the room is known
//
// A slot is either offered a probe (first round, idle monitor-sourced T-CONT with a maximum above
// 0 whose poll age is due) or, when it still has weight, demand and maximum left, the DRR want:
// the least of its allowance (deficit plus weight times quantum), its remaining demand and its
// remaining maximum.

module olv_sp_stage
  import olv_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter olv_config_t Config = DefaultConfig
    // verilator lint_on UNUSEDPARAM
) (
    // Clock and reset of the checks only
    input  logic                  clk,
    input  logic                  rst_n,
    input  tc_conf_t              conf,
    input  logic                  eligible,
    input  tc_state_t             state,
    input  logic      [WordW-1:0] quantum,
    input  logic                  first_round,
    // verilator lint_off UNUSEDSIGNAL
    input  sched_t                sched,
    // verilator lint_on UNUSEDSIGNAL
    output sp_offer_t             offer
);

  localparam int unsigned SumW = DeficitW + 1;

  logic             probe;
  logic             drr;
  logic             demand_left;
  logic             max_left;
  logic [WordW-1:0] rem_demand;
  logic [WordW-1:0] rem_max;
  logic [WordW-1:0] rem_least;
  logic [ SumW-1:0] sum;
  logic [WordW-1:0] drr_want;
  logic [WordW-1:0] probe_want;

  // Probe or DRR
  assign probe = first_round && eligible && conf.src == SrcMonitor && state.demand == '0 &&
      conf.max_words != '0 && !state.alloc && state.poll_age >= sched.poll_interval;
  assign drr = eligible && surplus_eligible(conf, state) && !probe;

  // Remaining demand and maximum
  assign demand_left = state.demand > state.grant;
  assign max_left = conf.max_words > state.grant;
  assign rem_demand = demand_left ? state.demand - state.grant : '0;
  assign rem_max = max_left ? conf.max_words - state.grant : '0;
  assign rem_least = (rem_demand < rem_max) ? rem_demand : rem_max;

  // Allowance, kept as one multiply-add so that synthesis can merge the partial products
  assign sum = SumW'(state.deficit) + SumW'(conf.weight) * SumW'(quantum);

  // The want compares against the unsaturated sum, which keeps the saturation off its path
  assign drr_want = (sum > SumW'(rem_least)) ? rem_least : sum[WordW-1:0];
  assign probe_want = (sched.min_grant < conf.max_words) ? sched.min_grant : conf.max_words;

  always_comb begin
    offer = '0;
    offer.eligible = drr;
    offer.probe = probe;
    offer.allowance = sum[DeficitW] ? '1 : sum[DeficitW-1:0];
    offer.rem_demand = rem_demand;
    offer.rem_max = rem_max;
    if (probe) begin
      offer.want = probe_want;
    end else if (drr) begin
      offer.want = drr_want;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The checks are sampled on the parent's clock and held off in reset. Immediate checks would
  // fire at time 0 on a random start, before reset is applied.
  logic known;
  assign known = !$isunknown({offer.eligible, offer.probe});

  olv_sp_stage_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) known |-> !(offer.eligible && offer.probe));

  olv_sp_stage_probe_a :
  assert property (@(posedge clk) disable iff (!rst_n) known && offer.probe |-> offer.want != '0);

  olv_sp_stage_want_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible |-> offer.want <= offer.rem_demand && offer.want <= offer.rem_max
        && DeficitW'(offer.want) <= offer.allowance);
`endif

endmodule
