// Surplus offer of one slot, before the room is known
//
// A slot is either offered a probe (first fresh round, idle monitor-sourced T-CONT with a maximum
// above 0 whose poll age is due) or, when it is open for surplus, its allowance: the deficit plus
// the weighted quantum, both in 1/256 of a word. The deficit is signed, so the allowance of a slot
// in debt can be negative. An eligible slot of some weight that its demand or maximum has stopped
// is offered its allowance too, since one stopped at its maximum with demand left can keep
// gathering its quanta. The sweep engine multiplies weight and quantum as the entry lands, so that
// the multiplier and this add sit in different cycles.

module olv_sp_stage
  import olv_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter olv_config_t Config = DefaultConfig
    // verilator lint_on UNUSEDPARAM
) (
    // Clock, reset and slot valid of the checks only
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     valid,
    input  tc_conf_t                 conf,
    input  logic                     eligible,
    input  tc_state_t                state,
    input  logic      [DeficitW-1:0] weighted,
    input  logic                     turn,
    input  logic                     first_round,
    // verilator lint_off UNUSEDSIGNAL
    input  sched_t                   sched,
    // verilator lint_on UNUSEDSIGNAL
    output sp_offer_t                offer
);

  // Signed deficit plus unsigned product
  localparam int unsigned SumW = DeficitW + 2;

  logic             probe;
  logic             drr;
  logic             keep;
  logic             demand_left;
  logic             max_left;
  logic [WordW-1:0] rem_demand;
  logic [WordW-1:0] rem_max;
  logic [ SumW-1:0] sum;
  logic             sum_over;
  logic [WordW-1:0] probe_words;

  // Probe or DRR
  assign probe = first_round && eligible && conf.src == SrcMonitor && state.demand == '0 &&
      conf.max_words != '0 && !state.alloc && state.poll_age >= sched.poll_interval;
  assign drr = eligible && surplus_eligible(conf, state) && !probe;
  assign keep = eligible && (conf.weight != '0) && !drr && !probe;

  // Remaining demand and maximum
  assign demand_left = state.demand > state.grant;
  assign max_left = conf.max_words > state.grant;
  assign rem_demand = demand_left ? state.demand - state.grant : '0;
  assign rem_max = max_left ? conf.max_words - state.grant : '0;

  // Allowance, saturated above only. An open turn already had its quantum in the round that cut
  // it.
  assign sum = SumW'(signed'(state.deficit)) + (turn ? '0 : SumW'(weighted));
  assign sum_over = !sum[SumW-1] && (sum[SumW-2:DeficitW-1] != '0);
  assign probe_words = (sched.min_grant < conf.max_words) ? sched.min_grant : conf.max_words;

  always_comb begin
    offer = '0;
    offer.eligible = drr;
    offer.probe = probe;
    offer.keep = keep;
    if (drr || keep) begin
      offer.allowance = sum_over ? DeficitTop : sum[DeficitW-1:0];
    end
    if (drr) begin
      offer.rem_least = (rem_demand < rem_max) ? rem_demand : rem_max;
      offer.need = (sched.min_grant > state.grant) ? sched.min_grant - state.grant : '0;
      offer.stop_at_max = rem_max < rem_demand;
    end
    if (keep) begin
      offer.stop_at_max = !max_left && demand_left;
    end
    if (probe) begin
      offer.probe_words = probe_words;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The checks are sampled on the parent's clock and held off in reset. Immediate checks would
  // fire at time 0 on a random start, before reset is applied.
  logic known;
  assign known = !$isunknown({offer.eligible, offer.probe});

  olv_sp_stage_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) known |-> $onehot0(
      {offer.eligible, offer.probe, offer.keep}
  ));

  // A whole grant that stops the slot at its maximum leaves demand behind
  olv_sp_stage_stop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.stop_at_max |-> (offer.eligible || offer.keep) && rem_demand > rem_max);

  olv_sp_stage_probe_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.probe |-> offer.probe_words != '0);

  // An open slot has demand and maximum left
  olv_sp_stage_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible |-> offer.rem_least != '0 && offer.rem_least <= rem_demand
        && offer.rem_least <= rem_max);

  // The allowance is the deficit plus the weighted quantum, or the deficit alone on an open turn,
  // saturated at the top of its range. The weighted input holds the slot's own product only while
  // a slot is valid and is left over from an earlier slot, or unknown, between slots.
  longint full_sum;
  assign full_sum = longint'(signed'(state.deficit)) + longint'(weighted);

  olv_sp_stage_allowance_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && valid && (offer.eligible || offer.keep) |->
        (turn ? offer.allowance == state.deficit
            : full_sum > longint'(DeficitTop) ? offer.allowance == DeficitTop
            : longint'(signed'(offer.allowance)) == full_sum));
`endif

endmodule
