// Chien search and Forney values of the RS(248,216) decoder, with a ring of error stacks
//
// We test eight degree positions a cycle (two words, highest word index first), so a full
// codeword takes 31 cycles and the next key is taken in its last cycle. Undecoded codewords skip
// the search and are done as soon as they take their stack. A root's error value
// costs a table inverse and one general multiply, the four bytes of a word are merged into one
// pattern, and the pattern is pushed onto the codeword's own stack, whose top always sits in entry
// 0. The buffer reads the oldest codeword's stack through head_out, pops while it passes the
// words and frees the stack at the end.

module olv_rs_chien
  import olv_usrx_pkg::*;
  import olv_gf_pkg::*;
#(
    parameter usrx_config_t Config = UsrxDefaultConfig,
    parameter type key_t = usrx_key_t,
    parameter type head_t = usrx_head_t,
    parameter type head_req_t = usrx_head_req_t
) (
    input logic clk,
    // The assertions sample the reset on the clock
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Key from the solver
    input  logic key_valid,
    output logic key_ready,
    input  key_t key_in,

    // Oldest codeword, to the buffer
    output head_t     head_out,
    input  head_req_t head_req
);

  localparam int unsigned Positions = 2 * SymbolsPerWord;
  localparam int unsigned StackDepth = CorrT;
  localparam int unsigned RingDepth = (Config.ring_depth > 0) ? Config.ring_depth : 1;
  localparam int unsigned SlotW = (RingDepth > 1) ? $clog2(RingDepth) : 1;
  localparam int unsigned UsedW = $clog2(RingDepth + 1);
  localparam int unsigned EntryCountW = $clog2(StackDepth + 1);
  localparam int unsigned DegreeW = $clog2(LambdaTerms);
  localparam int unsigned RootCountW = $clog2(Positions + 1);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(RingDepth - 1);
  localparam logic [CwLenW-1:0] TwoWords = CwLenW'(2);

  typedef struct packed {
    logic [WordIdxW-1:0] word;
    logic [WordW-1:0]    pattern;
  } entry_t;

  // Ring bookkeeping
  logic               key_take;
  logic               search_take;
  logic               search_free;
  logic [  SlotW-1:0] head_slot;
  logic [  SlotW-1:0] tail_slot;
  logic [  UsedW-1:0] used;
  logic               ring_full;

  // Search stage
  logic               search_valid;
  logic               search_first;
  logic               search_last;
  logic [  SlotW-1:0] search_slot;
  logic [ CwLenW-1:0] search_words_left;
  logic               search_reject;
  logic [DegreeW-1:0] search_degree;
  gf8_t               lambda_reg        [LambdaTerms];
  gf8_t               omega_reg         [ OmegaTerms];
  logic               key_lambda_zero;
  logic               key_reject;
  logic [DegreeW-1:0] key_degree;

  assign ring_full = (used == UsedW'(RingDepth));
  assign search_free = !search_valid || search_last;
  assign key_ready = !ring_full && search_free;
  assign key_take = key_valid && key_ready;
  assign search_take = key_take && !key_in.undecoded;

  // Degree of lambda
  always_comb begin
    key_lambda_zero = 1'b1;
    key_degree = '0;
    for (int i = 0; i < LambdaTerms; i++) begin
      if (key_in.lambda[i] != '0) begin
        key_lambda_zero = 1'b0;
        key_degree = DegreeW'(i);
      end
    end
  end

  // A zero locator, or one whose degree is not the recursion length, fails without a search
  assign key_reject = key_lambda_zero || key_in.length != CwLenW'(key_degree);

  // Search control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid      <= 1'b0;
      search_first      <= 1'b0;
      search_last       <= 1'b0;
      search_slot       <= '0;
      search_words_left <= '0;
      search_reject     <= 1'b0;
      search_degree     <= '0;
    end else if (search_take) begin
      search_valid      <= 1'b1;
      search_first      <= 1'b1;
      search_last       <= key_reject || key_in.words <= TwoWords;
      search_slot       <= tail_slot;
      search_words_left <= key_in.words;
      search_reject     <= key_reject;
      search_degree     <= key_degree;
    end else if (search_valid) begin
      search_valid      <= !search_last;
      search_first      <= 1'b0;
      search_last       <= search_words_left <= CwLenW'(4);
      search_words_left <= search_words_left - TwoWords;
    end
  end

  // Term registers
  // The omega registers also carry the X^-32 factor of the error value, stepping by alpha^-8(32+i)
  // instead of alpha^-8i. This saves a second general multiply per position.
  for (genvar i = 0; i < LambdaTerms; i++) begin : g_lambda_step
    localparam gf8_t Step = gf8_alpha_pow(-int'(Positions) * i);

    always_ff @(posedge clk) begin
      if (search_take) begin
        lambda_reg[i] <= key_in.lambda[i];
      end else if (search_valid) begin
        lambda_reg[i] <= gf8_mul(lambda_reg[i], Step);
      end
    end
  end

  for (genvar i = 0; i < OmegaTerms; i++) begin : g_omega_step
    localparam gf8_t Step = gf8_alpha_pow(-int'(Positions) * (int'(NumSyn) + i));

    always_ff @(posedge clk) begin
      if (search_take) begin
        omega_reg[i] <= key_in.omega[i];
      end else if (search_valid) begin
        omega_reg[i] <= gf8_mul(omega_reg[i], Step);
      end
    end
  end

  // Evaluation at eight positions
  gf8_t                 lambda_term [Positions] [LambdaTerms];
  gf8_t                 omega_term  [Positions] [ OmegaTerms];
  gf8_t                 lambda_even [Positions];
  gf8_t                 lambda_odd  [Positions];
  gf8_t                 omega_sum   [Positions];
  logic                 search_live;
  logic [Positions-1:0] in_range;
  logic [Positions-1:0] root;

  assign search_live = search_valid && !search_reject;

  for (genvar j = 0; j < Positions; j++) begin : g_position
    for (genvar i = 0; i < LambdaTerms; i++) begin : g_lambda_twist
      localparam gf8_t Twist = gf8_alpha_pow(-i * j);
      assign lambda_term[j][i] = gf8_mul(lambda_reg[i], Twist);
    end

    for (genvar i = 0; i < OmegaTerms; i++) begin : g_omega_twist
      localparam gf8_t Twist = gf8_alpha_pow(-(int'(NumSyn) + i) * j);
      assign omega_term[j][i] = gf8_mul(omega_reg[i], Twist);
    end

    always_comb begin
      lambda_even[j] = '0;
      lambda_odd[j]  = '0;
      for (int i = 0; i < LambdaTerms; i++) begin
        if (i % 2 == 0) begin
          lambda_even[j] ^= lambda_term[j][i];
        end else begin
          lambda_odd[j] ^= lambda_term[j][i];
        end
      end
      omega_sum[j] = '0;
      for (int i = 0; i < OmegaTerms; i++) begin
        omega_sum[j] ^= omega_term[j][i];
      end
    end

    // The first four positions are the higher word of the pair
    if (j < SymbolsPerWord) begin : g_high
      assign in_range[j] = search_words_left >= CwLenW'(1);
    end else begin : g_low
      assign in_range[j] = search_words_left >= CwLenW'(2);
    end

    assign root[j] = search_live && in_range[j] && lambda_even[j] == lambda_odd[j];
  end

  // Evaluation stage
  logic                 eval_valid;
  logic                 eval_first;
  logic                 eval_last;
  logic [    SlotW-1:0] eval_slot;
  logic [   CwLenW-1:0] eval_words_left;
  logic                 eval_reject;
  logic [  DegreeW-1:0] eval_degree;
  logic [Positions-1:0] eval_root;
  gf8_t                 eval_odd        [Positions];
  gf8_t                 eval_omega      [Positions];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid      <= 1'b0;
      eval_first      <= 1'b0;
      eval_last       <= 1'b0;
      eval_slot       <= '0;
      eval_words_left <= '0;
      eval_reject     <= 1'b0;
      eval_degree     <= '0;
      eval_root       <= '0;
    end else begin
      eval_valid      <= search_valid;
      eval_first      <= search_first;
      eval_last       <= search_last;
      eval_slot       <= search_slot;
      eval_words_left <= search_words_left;
      eval_reject     <= search_reject;
      eval_degree     <= search_degree;
      eval_root       <= root;
    end
  end

  always_ff @(posedge clk) begin
    eval_odd   <= lambda_odd;
    eval_omega <= omega_sum;
  end

  // Error values
  logic                 merge_valid;
  logic                 merge_first;
  logic                 merge_last;
  logic [    SlotW-1:0] merge_slot;
  logic [   CwLenW-1:0] merge_words_left;
  logic                 merge_reject;
  logic [  DegreeW-1:0] merge_degree;
  logic [Positions-1:0] merge_root;
  logic [Positions-1:0] merge_odd_zero;
  gf8_t                 merge_value      [Positions];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid      <= 1'b0;
      merge_first      <= 1'b0;
      merge_last       <= 1'b0;
      merge_slot       <= '0;
      merge_words_left <= '0;
      merge_reject     <= 1'b0;
      merge_degree     <= '0;
      merge_root       <= '0;
      merge_odd_zero   <= '0;
    end else begin
      merge_valid      <= eval_valid;
      merge_first      <= eval_first;
      merge_last       <= eval_last;
      merge_slot       <= eval_slot;
      merge_words_left <= eval_words_left;
      merge_reject     <= eval_reject;
      merge_degree     <= eval_degree;
      merge_root       <= eval_root;
      for (int j = 0; j < Positions; j++) begin
        merge_odd_zero[j] <= eval_root[j] && eval_odd[j] == '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < Positions; j++) begin
      merge_value[j] <= gf8_mul(eval_omega[j], gf8_inv(eval_odd[j]));
    end
  end

  // Merge into word entries
  entry_t                   high_entry;
  entry_t                   low_entry;
  logic                     high_hit;
  logic                     low_hit;
  logic   [ RootCountW-1:0] cycle_roots;
  logic   [  SymCountW-1:0] root_count;
  logic   [  SymCountW-1:0] roots_total;
  logic                     odd_zero_seen;
  logic                     odd_zero_total;
  logic   [EntryCountW-1:0] pushed;
  logic                     finish;
  logic                     cw_failed;

  always_comb begin
    high_entry.word = WordIdxW'(merge_words_left - CwLenW'(1));
    low_entry.word = WordIdxW'(merge_words_left - CwLenW'(2));
    high_entry.pattern = '0;
    low_entry.pattern = '0;
    for (int k = 0; k < SymbolsPerWord; k++) begin
      if (merge_root[k]) begin
        high_entry.pattern[k*SymW+:SymW] = merge_value[k];
      end
      if (merge_root[SymbolsPerWord+k]) begin
        low_entry.pattern[k*SymW+:SymW] = merge_value[SymbolsPerWord+k];
      end
    end
    high_hit = merge_valid && merge_root[SymbolsPerWord-1:0] != '0;
    low_hit = merge_valid && merge_root[Positions-1:SymbolsPerWord] != '0;
    pushed = EntryCountW'(high_hit) + EntryCountW'(low_hit);

    cycle_roots = '0;
    for (int j = 0; j < Positions; j++) begin
      cycle_roots += RootCountW'(merge_root[j]);
    end
  end

  // Roots and failure of the codeword
  // A non-zero lambda has at most 16 roots, so the count cannot wrap.
  assign roots_total = (merge_first ? '0 : root_count) + SymCountW'(cycle_roots);
  assign odd_zero_total = (!merge_first && odd_zero_seen) || merge_odd_zero != '0;
  assign finish = merge_valid && merge_last;
  assign cw_failed = merge_reject || odd_zero_total || roots_total != SymCountW'(merge_degree);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_count    <= '0;
      odd_zero_seen <= 1'b0;
    end else if (merge_valid) begin
      root_count    <= roots_total;
      odd_zero_seen <= odd_zero_total;
    end
  end

  // Stack ring
  logic   [RingDepth-1:0]                  slot_done;
  logic   [RingDepth-1:0]                  slot_failed;
  logic   [RingDepth-1:0]                  slot_undecoded;
  logic   [RingDepth-1:0][  SymCountW-1:0] slot_symbols;
  logic   [RingDepth-1:0][EntryCountW-1:0] slot_count;
  entry_t [RingDepth-1:0][ StackDepth-1:0] slot_entry;

  for (genvar s = 0; s < RingDepth; s++) begin : g_slot
    logic push;
    logic pop;
    logic free;
    logic close;
    logic enter_done;

    assign push = merge_valid && merge_slot == SlotW'(s) && (high_hit || low_hit);
    assign pop = head_req.pop && head_slot == SlotW'(s);
    assign free = head_req.free && head_slot == SlotW'(s);
    assign close = finish && merge_slot == SlotW'(s);
    assign enter_done = key_take && key_in.undecoded && tail_slot == SlotW'(s);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_done[s]      <= 1'b0;
        slot_failed[s]    <= 1'b0;
        slot_undecoded[s] <= 1'b0;
        slot_symbols[s]   <= '0;
        slot_count[s]     <= '0;
      end else if (free) begin
        slot_done[s]      <= 1'b0;
        slot_failed[s]    <= 1'b0;
        slot_undecoded[s] <= 1'b0;
        slot_symbols[s]   <= '0;
        slot_count[s]     <= '0;
      end else if (enter_done) begin
        slot_done[s]      <= 1'b1;
        slot_undecoded[s] <= 1'b1;
      end else begin
        if (close) begin
          slot_done[s]    <= 1'b1;
          slot_failed[s]  <= cw_failed;
          slot_symbols[s] <= cw_failed ? '0 : roots_total;
        end

        if (close && cw_failed) begin
          slot_count[s] <= '0;
        end else if (push) begin
          slot_count[s] <= slot_count[s] + pushed;
        end else if (pop) begin
          slot_count[s] <= slot_count[s] - 1'b1;
        end
      end
    end

    // The lower word is pushed last, so it lands on top
    always_ff @(posedge clk) begin
      if (push) begin
        if (high_hit && low_hit) begin
          slot_entry[s][0] <= low_entry;
          slot_entry[s][1] <= high_entry;
          for (int k = 2; k < StackDepth; k++) begin
            slot_entry[s][k] <= slot_entry[s][k-2];
          end
        end else begin
          slot_entry[s][0] <= high_hit ? high_entry : low_entry;
          for (int k = 1; k < StackDepth; k++) begin
            slot_entry[s][k] <= slot_entry[s][k-1];
          end
        end
      end else if (pop) begin
        for (int k = 0; k < StackDepth - 1; k++) begin
          slot_entry[s][k] <= slot_entry[s][k+1];
        end
      end
    end
  end

  // Ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_slot <= '0;
      tail_slot <= '0;
      used      <= '0;
    end else begin
      if (head_req.free) begin
        head_slot <= (head_slot == LastSlot) ? '0 : head_slot + 1'b1;
      end
      if (key_take) begin
        tail_slot <= (tail_slot == LastSlot) ? '0 : tail_slot + 1'b1;
      end
      used <= used + UsedW'(key_take) - UsedW'(head_req.free);
    end
  end

  // Head of the ring
  // The top entry reads as zero without top_valid, because the stack registers are not reset and
  // an empty stack still holds whatever was last pushed onto it.
  logic head_top_valid;

  assign head_top_valid = slot_done[head_slot] && slot_count[head_slot] != '0;

  always_comb begin
    head_out = '0;
    head_out.done = slot_done[head_slot];
    head_out.failed = slot_failed[head_slot];
    head_out.undecoded = slot_undecoded[head_slot];
    head_out.symbols = slot_symbols[head_slot];
    head_out.top_valid = head_top_valid;
    if (head_top_valid) begin
      head_out.top_word = slot_entry[head_slot][0].word;
      head_out.top_pattern = slot_entry[head_slot][0].pattern;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic  [EntryCountW:0] stack_fill;
  logic                  head_held;
  head_t                 head_prev;
  logic                  key_waiting;
  key_t                  key_prev;

  assign stack_fill = {1'b0, slot_count[merge_slot]} + {1'b0, pushed};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_held   <= 1'b0;
      head_prev   <= '0;
      key_waiting <= 1'b0;
      key_prev    <= '0;
    end else begin
      head_held   <= head_out.done && !head_req.pop && !head_req.free;
      head_prev   <= head_out;
      key_waiting <= key_valid && !key_ready;
      key_prev    <= key_in;
    end
  end

  for (genvar s = 0; s < RingDepth; s++) begin : g_slot_check
    olv_chien_stack_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) slot_count[s] <= EntryCountW'(StackDepth));
  end

  olv_chien_stack_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid |-> stack_fill <= (EntryCountW + 1)'(StackDepth));

  olv_chien_search_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> !slot_done[merge_slot]);

  olv_chien_ring_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) used <= UsedW'(RingDepth));

  olv_chien_slot_clean_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_take |-> !slot_done[tail_slot] && slot_count[tail_slot] == '0);

  olv_chien_ring_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) key_take |-> !ring_full);

  olv_chien_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_req.pop |-> head_out.done && head_out.top_valid);

  olv_chien_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_req.free |-> head_out.done);

  olv_chien_head_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_held |-> head_out === head_prev);

  olv_chien_key_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_waiting |-> key_valid && key_in === key_prev);
`endif

endmodule
