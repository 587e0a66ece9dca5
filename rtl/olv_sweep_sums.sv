// Sums of a sweep for the surplus round control
//
// Every slot written by the assured sweep or a round comes here once its state write is granted.
// The first stage works out whether the slot stays open for surplus and its candidate at the next
// quantum: at the carried level in the assured sweep, and at the quantum just used after a round.
// The second stage adds the slot to the weight sum, the deficit sum and the level sums, and counts
// the extras the next round will spend on it, each ONU's burst overhead once per sweep.

module olv_sweep_sums
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    input logic clk,
    input logic rst_n,

    // Sweep control
    input sweep_mode_e             mode,
    input logic                    start,
    input logic                    round_cut,
    input logic        [WordW-1:0] min_grant,

    // Visits, one per written slot
    input logic                     visit_valid,
    input logic      [    OnuW-1:0] visit_onu,
    // Only the weight, source and maximum of the configuration are summed
    // verilator lint_off UNUSEDSIGNAL
    input tc_conf_t                 visit_conf,
    input tc_state_t                visit_state,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     visit_eligible,
    input logic                     visit_again,
    input logic      [     WordW:0] visit_extras,
    input logic      [DeficitW-1:0] visit_product,

    // Burst-open bits, for the checks only
    // verilator lint_off UNUSEDSIGNAL
    input logic [Config.num_onu-1:0] open_vec,
    // verilator lint_on UNUSEDSIGNAL

    // Sums of the sweep
    output logic [ WeightSumW-1:0] weight_sum,
    output logic [      WordW-1:0] pending_extras,
    output logic [DeficitSumW-1:0] deficit_sum,
    output logic [LevelWordsW-1:0] level_words,
    output logic [ WeightSumW-1:0] level_weight,
    output logic [      WordW-1:0] level_extras,
    output logic                   busy
);

  localparam int unsigned NumOnus = Config.num_onu;
  localparam int unsigned OnuIndexW = (NumOnus > 1) ? $clog2(NumOnus) : 1;
  localparam int unsigned ExtrasW = WordW + 1;
  localparam int unsigned AllowW = DeficitW + 1;

  // Slot as written
  typedef struct packed {
    logic                assured;
    logic                eligible;
    logic                again;
    logic [WeightW-1:0]  weight;
    logic                report;
    logic [WordW-1:0]    max_words;
    logic [WordW-1:0]    demand;
    logic [WordW-1:0]    grant;
    logic                alloc;
    logic [DeficitW-1:0] deficit;
    logic [DeficitW-1:0] weighted;
    logic [ExtrasW-1:0]  extras;
    logic [OnuW-1:0]     onu;
  } written_t;

  // Slot with its candidate tested
  typedef struct packed {
    logic               assured;
    logic               joins;
    logic               pass;
    logic               below;
    logic [WordW-1:0]   words;
    logic [WeightW-1:0] weight;
    logic [ExtrasW-1:0] extras;
    logic               dbru;
    logic [OnuW-1:0]    onu;
  } tested_t;

  written_t                   written_q;
  logic                       written_valid;
  tested_t                    tested_d;
  tested_t                    tested_q;
  logic                       tested_valid;

  // Candidate at the next quantum
  logic     [     AllowW-1:0] allow_sum;
  logic     [      WordW-1:0] whole_words;
  logic     [      WordW-1:0] rem_demand;
  logic     [      WordW-1:0] rem_max;
  logic     [      WordW-1:0] rem_least;
  logic     [      WordW-1:0] need;
  logic                       take_all;

  // Sums
  logic     [ WeightSumW-1:0] weight_total;
  logic     [DeficitSumW-1:0] deficit_total;
  logic     [LevelWordsW-1:0] level_total;
  logic     [ WeightSumW-1:0] level_weight_total;
  logic     [      WordW-1:0] extras_total;
  logic     [      WordW-1:0] level_extras_total;
  logic     [    NumOnus-1:0] counted;
  logic     [    NumOnus-1:0] counted_level;
  logic                       extras_count;
  logic                       level_count;
  logic     [    ExtrasW-1:0] extras_step;
  logic     [    ExtrasW-1:0] level_extras_step;

  function automatic logic [OnuIndexW-1:0] onu_index(input logic [OnuW-1:0] onu);
    return onu[OnuIndexW-1:0];
  endfunction

  // First stage: the written slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= visit_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (visit_valid) begin
      written_q.assured   <= (mode == SweepAssured);
      written_q.eligible  <= visit_eligible;
      written_q.again     <= visit_again;
      written_q.weight    <= visit_conf.weight;
      written_q.report    <= (visit_conf.src == SrcReport);
      written_q.max_words <= visit_conf.max_words;
      written_q.demand    <= visit_state.demand;
      written_q.grant     <= visit_state.grant;
      written_q.alloc     <= visit_state.alloc;
      written_q.deficit   <= visit_state.deficit;
      written_q.weighted  <= visit_product;
      written_q.extras    <= visit_extras;
      written_q.onu       <= visit_onu;
    end
  end

  // The candidate of the allowance d + w * q, with d the deficit as written, and the
  // minimum-grant test on the record, as a visit would make them
  assign allow_sum = AllowW'(written_q.deficit) + AllowW'(written_q.weighted);
  assign whole_words = allow_sum[DeficitW] ? '1 : allow_sum[DeficitW-1:FracW];
  assign rem_demand = (written_q.demand > written_q.grant) ? written_q.demand - written_q.grant :
      '0;
  assign rem_max = (written_q.max_words > written_q.grant) ?
      written_q.max_words - written_q.grant : '0;
  assign rem_least = (rem_demand < rem_max) ? rem_demand : rem_max;
  assign need = (min_grant > written_q.grant) ? min_grant - written_q.grant : '0;
  assign take_all = whole_words >= rem_least;

  // A slot joins when it is open for surplus after its visit
  always_comb begin
    tested_d = '0;
    tested_d.assured = written_q.assured;
    tested_d.joins = written_q.assured ? (written_q.eligible && written_q.weight != '0 &&
                                         rem_least != '0) : written_q.again;
    tested_d.words = take_all ? rem_least : whole_words;
    tested_d.pass = take_all ? (rem_least != '0) : (whole_words != '0 && whole_words >= need);
    tested_d.below = !take_all;
    tested_d.weight = written_q.weight;
    tested_d.onu = written_q.onu;

    // A slot with an allocation owes no extras
    if (!written_q.alloc) begin
      tested_d.extras = written_q.extras;
      tested_d.dbru   = written_q.report;
    end
  end

  // Weight and deficit sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_total  <= '0;
      deficit_total <= '0;
    end else if (start) begin
      weight_total  <= '0;
      deficit_total <= '0;
    end else if (written_valid && tested_d.joins) begin
      weight_total <= weight_total + WeightSumW'(written_q.weight);
      if (written_q.assured) begin
        deficit_total <= deficit_total + DeficitSumW'(written_q.deficit);
      end
    end
  end

  // Second stage: the candidate's sums and the extras
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tested_valid <= 1'b0;
    end else begin
      tested_valid <= written_valid && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (written_valid) begin
      tested_q <= tested_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_total        <= '0;
      level_weight_total <= '0;
    end else if (start) begin
      level_total        <= '0;
      level_weight_total <= '0;
    end else if (tested_valid && tested_q.joins && tested_q.assured) begin
      if (tested_q.pass) begin
        level_total <= level_total + LevelWordsW'(tested_q.words);
      end
      if (tested_q.below) begin
        level_weight_total <= level_weight_total + WeightSumW'(tested_q.weight);
      end
    end
  end

  // Pending extras. The assured sweep counts every joining slot for E and the ones whose
  // candidate passes for E_L. After a round E counts only the ones whose candidate passes. The
  // flags are looked up and set in this stage, which holds one slot at a time, so a slot of the
  // same ONU right behind always sees them.
  assign extras_count = tested_valid && tested_q.joins && (tested_q.assured || tested_q.pass);
  assign level_count = tested_valid && tested_q.joins && tested_q.assured && tested_q.pass;
  assign extras_step = counted[onu_index(tested_q.onu)] ? ExtrasW'(tested_q.dbru) : tested_q.extras;
  assign level_extras_step = counted_level[onu_index(
      tested_q.onu
  )] ? ExtrasW'(tested_q.dbru) : tested_q.extras;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted            <= '0;
      counted_level      <= '0;
      extras_total       <= '0;
      level_extras_total <= '0;
    end else if (start) begin
      counted            <= '0;
      counted_level      <= '0;
      extras_total       <= '0;
      level_extras_total <= '0;
    end else begin
      if (extras_count) begin
        counted[onu_index(tested_q.onu)] <= 1'b1;
        extras_total <= sat_word(32'(extras_total) + 32'(extras_step));
      end
      if (level_count) begin
        counted_level[onu_index(tested_q.onu)] <= 1'b1;
        level_extras_total <= sat_word(32'(level_extras_total) + 32'(level_extras_step));
      end
    end
  end

  // A cut round reports no weight, so that no further round runs
  assign weight_sum = round_cut ? '0 : weight_total;
  assign pending_extras = extras_total;
  assign deficit_sum = deficit_total;
  assign level_words = level_total;
  assign level_weight = level_weight_total;
  assign level_extras = level_extras_total;

  assign busy = written_valid || tested_valid;

  // Assertions
`ifndef SYNTHESIS
  logic [NumOnus-1:0] level_overhead;
  logic [  WordW-1:0] extras_before;
  logic [  WordW-1:0] level_extras_before;
  logic               overhead_step;

  assign overhead_step = level_count && (level_extras_step > ExtrasW'(tested_q.dbru));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_overhead      <= '0;
      extras_before       <= '0;
      level_extras_before <= '0;
    end else begin
      extras_before       <= extras_total;
      level_extras_before <= level_extras_total;
      if (start) begin
        level_overhead <= '0;
      end else if (overhead_step) begin
        level_overhead[onu_index(tested_q.onu)] <= 1'b1;
      end
    end
  end

  // An allocated slot has opened its burst, so it owes no extras
  olv_sweep_sums_alloc_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_valid && written_q.alloc |-> open_vec[onu_index(
      written_q.onu
  )]);

  olv_sweep_sums_extras_rise_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      start
  ) |-> extras_total >= extras_before && level_extras_total >= level_extras_before);

  // E_L takes an ONU's burst overhead once per sweep
  olv_sweep_sums_level_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) overhead_step |-> !level_overhead[onu_index(
      tested_q.onu
  )]);

  // The sums take only slots that stay open for surplus, and the level sums only in the assured
  // sweep
  olv_sweep_sums_open_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_valid && tested_d.joins |-> written_q.weight != '0 && rem_least != '0);

  olv_sweep_sums_level_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      start
  ) && (level_total != $past(
      level_total
  ) || level_weight_total != $past(
      level_weight_total
  ) || level_extras_total != $past(
      level_extras_total
  )) |-> $past(
      tested_valid && tested_q.joins && tested_q.assured
  ));

  olv_sweep_sums_round_level_a :
  assert property (@(posedge clk) disable iff (!rst_n) mode == SweepSurplus && !$past(
      start
  ) |-> deficit_total == '0 && level_total == '0 && level_weight_total == '0 &&
      level_extras_total == '0);

  // The candidate passes whole or at the minimum grant on the record, and W_L takes only the
  // slots that level L leaves short
  olv_sweep_sums_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_valid && tested_d.pass |-> tested_d.words <= rem_least
          && (tested_d.words == rem_least || 32'(written_q.grant) + 32'(tested_d.words)
              >= 32'(min_grant)));

  olv_sweep_sums_short_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_valid && tested_d.below |-> tested_d.words < rem_least);
`endif

endmodule
