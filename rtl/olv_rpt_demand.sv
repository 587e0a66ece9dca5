// Demand update of one slot in the fixed sweep
//
// Shifts the grant history by the outcome of the map just ended, consumes the slot's status
// record from the previous frame, and ages the demand when no record was applied. Purely
// combinational: the report and monitor results are computed for both record ages and for every
// source at once, and the age and source only select among them, to keep the path within a cycle.

module olv_rpt_demand
  import olv_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter olv_config_t Config = DefaultConfig
    // verilator lint_on UNUSEDPARAM
) (
    // Clock and reset of the checks only
    input  logic                  clk,
    input  logic                  rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input  tc_conf_t              conf,
    // verilator lint_on UNUSEDSIGNAL
    input  tc_state_t             state,
    input  stat_rec_t             rec,
    input  pass_ctx_t             ctx,
    input  logic      [WordW-1:0] min_grant,
    output tc_state_t             state_o,
    output logic                  rec_clear,
    output logic                  drop_unprov,
    output logic                  drop_not_report,
    output logic                  drop_late
);

  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam logic [PollW-1:0] PollMax = '1;
  localparam logic [WordW-1:0] WordMax = '1;

  // Data words of the map just ended, as sent
  logic [WordW-1:0] sent;

  always_comb begin
    case (ctx.last_map)
      MapNormal:   sent = state.grant;
      MapFallback: sent = state.grant_fixed;
      default:     sent = '0;
    endcase
  end

  // Record checks
  logic [TagW-1:0] record_age;
  logic            owner;
  logic            age_one;
  logic            age_two;
  logic            usable;
  logic            src_report;
  logic            src_monitor;

  assign record_age = ctx.frame - rec.frame;
  assign owner = conf.valid && (conf.alloc_id == rec.alloc_id);
  assign age_one = (record_age == TagW'(1));
  assign age_two = (record_age == TagW'(2));
  assign usable = rec.valid && owner && (age_one || age_two);
  assign src_report = (conf.src == SrcReport);
  assign src_monitor = (conf.src == SrcMonitor);

  // Report: buffer occupancy less the words sent since the report, floored at 0
  logic [  WordW:0] report_one_diff;
  logic [WordW+1:0] report_two_diff;
  logic [WordW-1:0] report_demand;

  assign report_one_diff = {1'b0, rec.bufocc} - {1'b0, sent};
  assign report_two_diff = {2'b0, rec.bufocc} - {2'b0, sent} - {2'b0, state.hist0};

  always_comb begin
    if (age_one) begin
      report_demand = report_one_diff[WordW] ? '0 : report_one_diff[WordW-1:0];
    end else begin
      report_demand = report_two_diff[WordW+1] ? '0 : report_two_diff[WordW-1:0];
    end
  end

  // Monitor: compare the word count with what was sent in the record's own frame
  logic [WordW-1:0] monitor_one_demand;
  logic [WordW-1:0] monitor_two_demand;
  logic [WordW-1:0] monitor_demand;
  logic             monitor_sent;

  assign monitor_one_demand = monitor_estimate(state.hist0, rec.words, min_grant);
  assign monitor_two_demand = monitor_estimate(state.hist1, rec.words, min_grant);
  assign monitor_demand = age_one ? monitor_one_demand : monitor_two_demand;
  assign monitor_sent = age_one ? (state.hist0 != '0) : (state.hist1 != '0);

  // Aging when no record applies
  logic [  WordW:0] report_left;
  logic [ AgeW-1:0] age_next;
  logic [WordW-1:0] aged_demand;
  logic             applied;
  logic [WordW-1:0] demand_next;

  assign report_left = {1'b0, state.demand} - {1'b0, sent};
  assign age_next = (state.rpt_age == AgeMax) ? AgeMax : state.rpt_age + AgeW'(1);

  always_comb begin
    if (32'(age_next) > MaxAge) begin
      aged_demand = '0;
    end else if (src_report) begin
      aged_demand = report_left[WordW] ? '0 : report_left[WordW-1:0];
    end else begin
      aged_demand = state.demand;
    end
  end

  assign applied = usable && ((src_report && rec.dbru) || (src_monitor && monitor_sent));

  always_comb begin
    if (!conf.valid || !(src_report || src_monitor)) begin
      demand_next = '0;
    end else if (applied) begin
      demand_next = src_report ? report_demand : monitor_demand;
    end else begin
      demand_next = aged_demand;
    end
  end

  // Next state; this map's grant fields start from zero
  always_comb begin
    state_o             = state;
    state_o.demand      = demand_next;
    state_o.rpt_age     = applied ? '0 : age_next;
    state_o.poll_age    = (state.poll_age == PollMax) ? PollMax : state.poll_age + PollW'(1);
    state_o.hist0       = sent;
    state_o.hist1       = state.hist0;
    state_o.hist2       = state.hist1;
    state_o.grant       = '0;
    state_o.grant_fixed = '0;
    state_o.alloc       = 1'b0;
    state_o.alloc_fixed = 1'b0;
    state_o.next        = '0;
  end

  assign rec_clear = rec.valid;
  assign drop_unprov = rec.valid && !owner;
  assign drop_late = rec.valid && owner && !(age_one || age_two);
  assign drop_not_report = usable && rec.dbru && !src_report;

  // g + max(g / 2, G), saturated, when the count reached g; the count otherwise
  function automatic logic [WordW-1:0] monitor_estimate(input logic [WordW-1:0] granted,
                                                        input logic [WordW-1:0] words,
                                                        input logic [WordW-1:0] floor_words);
    logic [WordW-1:0] half;
    logic [  WordW:0] with_half;
    logic [  WordW:0] with_floor;
    logic [  WordW:0] boosted;
    half = granted >> 1;
    with_half = {1'b0, granted} + {1'b0, half};
    with_floor = {1'b0, granted} + {1'b0, floor_words};
    boosted = (half >= floor_words) ? with_half : with_floor;
    if (words < granted) return words;
    return boosted[WordW] ? WordMax : boosted[WordW-1:0];
  endfunction

  // Assertions
`ifndef SYNTHESIS
  // The checks are sampled on the parent's clock and held off in reset, because immediate checks
  // would fire at time 0 on a random start. Inputs are also X until the sweep's first read
  // returns after reset, so the checks wait for known inputs as well.
  localparam int unsigned DropKinds = 3;

  logic                 known;
  logic [DropKinds-1:0] drops;
  assign known = !$isunknown({conf, state, rec, ctx, min_grant});
  assign drops = {drop_unprov, drop_late, drop_not_report};

  olv_rpt_demand_one_drop_a :
  assert property (@(posedge clk) disable iff (!rst_n) known |-> $onehot0(drops));

  olv_rpt_demand_record_fate_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known |-> !rec.valid || usable || drop_unprov || drop_late);

  olv_rpt_demand_idle_source_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known |-> conf.valid && (src_report || src_monitor) || state_o.demand == '0);

  olv_rpt_demand_age_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known |-> 32'(state_o.rpt_age) <= MaxAge || state_o.demand == '0);
`endif

endmodule
