// Sums of a sweep for the surplus round control
//
// The slot in the sweep's write-back stage is worked out here while its writes wait: whether it
// stays open for surplus, and its candidate after the raise to the smallest record: at the carried
// level in the assured sweep, and on its deficit alone after a round, since only a slot that passes
// at any quantum has its extras set aside for the next one. The flags that count an ONU's burst
// overhead into E and E_L once per sweep live in the ONU word, so the slot's ONU write leaves them
// there, and a short history of the last flags written covers the slots whose ONU read went out
// before those writes. Once the state write is granted the slot is registered and added to the
// weight sum, its count, the signed deficit sum, the level sums and the extras.

module olv_sweep_sums
  import olv_pkg::*;
#(
    parameter olv_config_t Config       = DefaultConfig,
    parameter int unsigned CountHistory = 4
) (
    input logic clk,
    input logic rst_n,

    // Sweep control
    input sweep_mode_e             mode,
    input logic                    start,
    input logic                    round_cut,
    input logic        [WordW-1:0] min_grant,

    // Slot in the write-back stage; it is taken when its state write is granted and leaves once
    // its ONU write is granted too
    input logic                     visit_take,
    input logic                     visit_leave,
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

    // Counted flags of the slot's ONU word as it was read, and whether the slot writes them back
    input  logic visit_counted,
    input  logic visit_counted_level,
    input  logic visit_mark,
    output logic mark_counted,
    output logic mark_counted_level,

    // Burst-open bits, for the checks only
    // verilator lint_off UNUSEDSIGNAL
    input logic [Config.num_onu-1:0] open_vec,
    // verilator lint_on UNUSEDSIGNAL

    // Sums of the sweep
    output logic [ WeightSumW-1:0] weight_sum,
    output logic [        SlotW:0] open_count,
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
  // Signed deficit plus unsigned product
  localparam int unsigned AllowW = DeficitW + 2;

  // Slot with its candidate tested
  typedef struct packed {
    logic                assured;
    logic                joins;
    logic                pass;
    logic                below;
    logic [QuantumW-1:0] level_amount;
    logic [WeightW-1:0]  weight;
    logic [DeficitW-1:0] deficit;
    logic [ExtrasW-1:0]  extras;
    logic                dbru;
    logic                counted;
    logic                counted_level;
    logic [OnuW-1:0]     onu;
  } tested_t;

  // Counted flags written by a recent slot
  typedef struct packed {
    logic            valid;
    logic [OnuW-1:0] onu;
    logic            level;
  } count_entry_t;

  tested_t                         tested_d;
  tested_t                         tested_q;
  logic                            tested_valid;

  // Candidate at the next quantum
  logic         [      AllowW-1:0] allow_sum;
  logic                            allow_negative;
  logic                            allow_over;
  logic         [       WordW-1:0] whole_words;
  logic         [         WordW:0] half_words;
  logic         [       WordW-1:0] rem_demand;
  logic         [       WordW-1:0] rem_max;
  logic         [       WordW-1:0] rem_least;
  logic         [       WordW-1:0] need;
  record_test_t                    record_tested;
  logic         [       WordW-1:0] least;
  logic                            least_whole;
  logic                            take_all;
  logic                            reach_least;
  logic                            half_least;
  logic                            raise;

  // Counted flags
  count_entry_t [CountHistory-1:0] recent;
  logic                            recent_counted;
  logic                            recent_level;
  logic                            count_now;
  logic                            count_level_now;

  // Sums
  logic         [  WeightSumW-1:0] weight_total;
  logic         [         SlotW:0] count_total;
  logic         [ DeficitSumW-1:0] deficit_total;
  logic         [ LevelWordsW-1:0] level_total;
  logic         [  WeightSumW-1:0] level_weight_total;
  logic         [       WordW-1:0] extras_total;
  logic         [       WordW-1:0] level_extras_total;
  logic                            extras_count;
  logic                            level_count;
  logic         [     ExtrasW-1:0] extras_step;
  logic         [     ExtrasW-1:0] level_extras_step;

  function automatic logic [OnuIndexW-1:0] onu_index(input logic [OnuW-1:0] onu);
    return onu[OnuIndexW-1:0];
  endfunction

  // The candidate of the allowance d + w * L in the assured sweep, or of the deficit d as written
  // after a round, and the minimum-grant test on the record, as a visit would make them. Above
  // the allowance saturates, and a negative one has no candidate.
  assign allow_sum = AllowW'(signed'(visit_state.deficit)) +
      ((mode == SweepAssured) ? AllowW'(visit_product) : '0);
  assign allow_negative = allow_sum[AllowW-1];
  assign allow_over = !allow_negative && (allow_sum[AllowW-2:QuantumW] != '0);
  assign whole_words = allow_sum[QuantumW-1:FracW];
  assign half_words = allow_sum[QuantumW-1:FracW-1];
  assign rem_demand = (visit_state.demand > visit_state.grant) ?
      visit_state.demand - visit_state.grant : '0;
  assign rem_max = (visit_conf.max_words > visit_state.grant) ?
      visit_conf.max_words - visit_state.grant : '0;
  assign rem_least = (rem_demand < rem_max) ? rem_demand : rem_max;
  assign need = (min_grant > visit_state.grant) ? min_grant - visit_state.grant : '0;

  // The same minimum-grant test and raise as a visit makes
  assign record_tested = record_test(
      allow_negative, allow_over, whole_words, half_words, need, rem_least
  );
  assign least = record_tested.least;
  assign least_whole = record_tested.least_whole;
  assign take_all = record_tested.take_all;
  assign reach_least = record_tested.reach_least;
  assign half_least = record_tested.half_least;
  assign raise = half_least && !reach_least;

  // Flags of the ONU before this slot: the word as read, or a write that the read missed
  always_comb begin
    recent_counted = 1'b0;
    recent_level   = 1'b0;
    for (int index = 0; index < CountHistory; index++) begin
      if (recent[index].valid && (recent[index].onu == visit_onu)) begin
        recent_counted = 1'b1;
        recent_level   = recent_level || recent[index].level;
      end
    end
  end

  // A slot joins when it is open for surplus after its visit
  always_comb begin
    tested_d = '0;
    tested_d.assured = (mode == SweepAssured);
    tested_d.joins = tested_d.assured ? (visit_eligible && visit_conf.weight != '0 &&
                                         rem_least != '0) : visit_again;
    // F takes the allowance, or the record when that is more, up to the whole remainder
    if (take_all) begin
      tested_d.level_amount = {rem_least, FracW'(0)};
    end else if (raise) begin
      tested_d.level_amount = {least, FracW'(0)};
    end else begin
      tested_d.level_amount = allow_sum[QuantumW-1:0];
    end
    tested_d.pass = half_least;
    tested_d.below = !take_all && !(raise && least_whole);
    tested_d.weight = visit_conf.weight;
    tested_d.deficit = visit_state.deficit;
    tested_d.counted = visit_counted || recent_counted;
    tested_d.counted_level = visit_counted_level || recent_level;
    tested_d.onu = visit_onu;

    // A slot with an allocation owes no extras
    if (!visit_state.alloc) begin
      tested_d.extras = ExtrasW'(visit_extras);
      tested_d.dbru   = (visit_conf.src == SrcReport);
    end
  end

  // The assured sweep counts every joining slot for E and the ones whose candidate passes for
  // E_L. After a round E counts only the ones whose candidate passes.
  assign count_now = tested_d.joins && (tested_d.assured || tested_d.pass);
  assign count_level_now = tested_d.joins && tested_d.assured && tested_d.pass;
  assign mark_counted = tested_d.counted || count_now;
  assign mark_counted_level = tested_d.counted_level || count_level_now;

  // Every flag write takes an entry, so that the flags stay off the shift enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent <= '0;
    end else if (start) begin
      recent <= '0;
    end else if (visit_leave && visit_mark) begin
      recent <= {
        recent[CountHistory-2:0],
        count_entry_t'{valid: mark_counted, onu: visit_onu, level: mark_counted_level}
      };
    end
  end

  // Registered slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tested_valid <= 1'b0;
    end else begin
      tested_valid <= visit_take && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (visit_take) begin
      tested_q <= tested_d;
    end
  end

  // Sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_total       <= '0;
      count_total        <= '0;
      deficit_total      <= '0;
      level_total        <= '0;
      level_weight_total <= '0;
    end else if (start) begin
      weight_total       <= '0;
      count_total        <= '0;
      deficit_total      <= '0;
      level_total        <= '0;
      level_weight_total <= '0;
    end else if (tested_valid && tested_q.joins) begin
      weight_total <= weight_total + WeightSumW'(tested_q.weight);
      count_total  <= count_total + (SlotW + 1)'(1);
      if (tested_q.assured) begin
        deficit_total <= deficit_total + DeficitSumW'(signed'(tested_q.deficit));
        if (tested_q.pass) begin
          level_total <= level_total + LevelWordsW'(tested_q.level_amount);
        end
        if (tested_q.below) begin
          level_weight_total <= level_weight_total + WeightSumW'(tested_q.weight);
        end
      end
    end
  end

  // Pending extras, each ONU's burst overhead once per sweep
  assign extras_count = tested_valid && tested_q.joins && (tested_q.assured || tested_q.pass);
  assign level_count = tested_valid && tested_q.joins && tested_q.assured && tested_q.pass;
  assign extras_step = tested_q.counted ? ExtrasW'(tested_q.dbru) : tested_q.extras;
  assign level_extras_step = tested_q.counted_level ? ExtrasW'(tested_q.dbru) : tested_q.extras;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extras_total       <= '0;
      level_extras_total <= '0;
    end else if (start) begin
      extras_total       <= '0;
      level_extras_total <= '0;
    end else begin
      if (extras_count) begin
        extras_total <= sat_word(32'(extras_total) + 32'(extras_step));
      end
      if (level_count) begin
        level_extras_total <= sat_word(32'(level_extras_total) + 32'(level_extras_step));
      end
    end
  end

  // A cut round reports no weight, so that no further round runs
  assign weight_sum = round_cut ? '0 : weight_total;
  assign open_count = count_total;
  assign pending_extras = extras_total;
  assign deficit_sum = deficit_total;
  assign level_words = level_total;
  assign level_weight = level_weight_total;
  assign level_extras = level_extras_total;

  assign busy = tested_valid;

  // Assertions
`ifndef SYNTHESIS
  logic [NumOnus-1:0] level_overhead;
  logic [NumOnus-1:0] counted_check;
  logic [NumOnus-1:0] counted_level_check;
  logic [  WordW-1:0] extras_before;
  logic [  WordW-1:0] level_extras_before;
  logic               overhead_step;

  assign overhead_step = level_count && (level_extras_step > ExtrasW'(tested_q.dbru));

  // Flag vectors of the ONUs counted in this sweep, kept apart from the ONU words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_overhead      <= '0;
      counted_check       <= '0;
      counted_level_check <= '0;
      extras_before       <= '0;
      level_extras_before <= '0;
    end else begin
      extras_before       <= extras_total;
      level_extras_before <= level_extras_total;
      if (start) begin
        level_overhead      <= '0;
        counted_check       <= '0;
        counted_level_check <= '0;
      end else begin
        if (overhead_step) level_overhead[onu_index(tested_q.onu)] <= 1'b1;
        if (extras_count) counted_check[onu_index(tested_q.onu)] <= 1'b1;
        if (level_count) counted_level_check[onu_index(tested_q.onu)] <= 1'b1;
      end
    end
  end

  // The flags read from the ONU word and the recent writes add the same extras as the vectors
  olv_sweep_sums_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      extras_count |-> extras_step == (counted_check[onu_index(
      tested_q.onu
  )] ? ExtrasW'(tested_q.dbru) : tested_q.extras));

  olv_sweep_sums_counted_level_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_count |-> level_extras_step == (counted_level_check[onu_index(
      tested_q.onu
  )] ? ExtrasW'(tested_q.dbru) : tested_q.extras));

  // An allocated slot has opened its burst, so it owes no extras
  olv_sweep_sums_alloc_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_take && visit_state.alloc |-> open_vec[onu_index(
      visit_onu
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
      visit_take && tested_d.joins |-> visit_conf.weight != '0 && rem_least != '0);

  // Every slot in W counts once in n, and a sweep sees each slot once
  olv_sweep_sums_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count_total) <= Config.num_tcont && 32'(count_total) <= 32'(weight_total));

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

  // Candidate after the raise, and the split compares against the smallest record taken whole
  logic [WordW-1:0] candidate;
  assign candidate = take_all ? rem_least : raise ? least : allow_negative ? '0 : whole_words;

  olv_sweep_sums_least_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_take && rem_least != '0 |->
          reach_least == (!allow_negative && (allow_over || whole_words >= least))
          && half_least == (!allow_negative && (allow_over || half_words >= (WordW + 1)'(least)))
          && least != '0
          && least_whole == (least == rem_least));

  // The candidate passes whole or at the minimum grant on the record, F takes at most the whole
  // remainder, and W_L takes only the slots that level L leaves short
  olv_sweep_sums_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_take && tested_d.pass && rem_least != '0 |->
          tested_d.level_amount <= {rem_least, FracW'(0)}
          && tested_d.level_amount >= {candidate, FracW'(0)} && candidate != '0
          && (candidate == rem_least || 32'(visit_state.grant) + 32'(candidate) >= 32'(min_grant)));

  // A held candidate's allowance is below half its smallest record
  olv_sweep_sums_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_take && !tested_d.pass && rem_least != '0 |->
          2 * longint'(signed'(visit_state.deficit)) + ((mode == SweepAssured) ?
          2 * longint'(visit_product) : 0) < 256 * longint'(least));

  olv_sweep_sums_short_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_take && tested_d.below && rem_least != '0 |-> candidate < rem_least
          && (!tested_d.pass || tested_d.level_amount < {rem_least, FracW'(0)}));

  // A slot that joins E leaves its ONU counted, and E_L only within E
  olv_sweep_sums_mark_a :
  assert property (@(posedge clk) disable iff (!rst_n) visit_take && count_now |-> mark_counted);

  olv_sweep_sums_mark_level_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_take && mark_counted_level |-> mark_counted);
`endif

endmodule
