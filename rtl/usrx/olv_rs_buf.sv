// Delay buffer: holds the data words of each codeword until its errors are known
//
// Data words go into a ring in the 1R1W RAM as they arrive, and a FIFO of descriptors remembers
// where each codeword, FEC-off segment and cut marker ends. The reader walks that FIFO in order:
// a complete FEC codeword waits for its search to finish and is then read out with the top error
// pattern XORed in wherever the word index matches, while a FEC-off segment streams out right
// behind its writes. A FEC codeword closed by a cut never reached the solver, so it goes out raw
// and flagged as soon as it is at the head. Reads take two cycles, so a small output FIFO with
// credits absorbs data_ready.

module olv_rs_buf
  import olv_usrx_pkg::*;
#(
    parameter usrx_config_t Config = UsrxDefaultConfig,
    parameter type word_t = olv_usrx_pkg::usrx_word_t,
    parameter type data_t = olv_usrx_pkg::usrx_data_t,
    parameter type head_t = olv_usrx_pkg::usrx_head_t,
    parameter type head_req_t = olv_usrx_pkg::usrx_head_req_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      word_valid,
    input  word_t     word_in,
    input  head_t     head_in,
    output head_req_t head_req,
    output logic      data_valid,
    input  logic      data_ready,
    output data_t     data_out
);

  localparam int unsigned Depth = Config.buf_depth;
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned OccW = $clog2(Depth + 1);

  // The bound on the codeword records is derived in the package. The FIFO is rounded up to a
  // power of two, because at 43 entries the equivalence checker found no relation between the
  // netlist's pointer registers and the RTL's; an assertion holds the bound itself.
  localparam int unsigned EntryBound = usrx_record_depth(Config.desc_depth, Config.buf_depth);
  localparam int unsigned EntryDepth = 1 << $clog2(EntryBound);
  localparam int unsigned EntryCountW = $clog2(EntryDepth + 1);

  // Two reads in flight and one beat on its way out keep the full rate
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutAddrW = 2;
  localparam int unsigned OutCountW = 3;

  typedef struct packed {
    logic [CwLenW-1:0] count;
    logic              fec;
    logic              first;
    logic              last;
    logic              marker;
  } entry_t;

  // Input register
  logic                     in_valid;
  word_t                    in_word;
  logic                     in_data;
  logic                     in_store;
  logic                     in_marker;

  // Codeword or segment being written
  logic                     open_valid;
  logic                     open_fec;
  logic                     open_first;
  logic   [     CwLenW-1:0] open_count;
  logic   [     CwLenW-1:0] count_next;
  logic                     close_data;
  logic                     close_cut;
  logic                     push;
  entry_t                   push_entry;

  // Ring
  logic   [      AddrW-1:0] wr_ptr;
  logic   [      AddrW-1:0] rd_ptr;
  logic   [       OccW-1:0] occupancy;
  logic   [      WordW-1:0] rdata;

  // Descriptor FIFO
  logic                     entry_valid;
  logic                     entry_full;
  logic   [EntryCountW-1:0] entry_count;
  entry_t                   head_entry;
  logic                     entry_pop;

  // Reader
  logic   [     CwLenW-1:0] index;
  logic                     src_valid;
  logic                     src_closed;
  logic                     src_fec;
  logic                     src_searched;
  logic                     src_undecoded;
  logic                     src_first;
  logic                     data_left;
  logic                     last_data;
  logic                     item_data;
  logic                     item_marker;
  logic                     conflict;
  logic                     credit;
  logic                     issue_data;
  logic                     issue_marker;
  logic                     damaged;
  logic                     correct;
  data_t                    issue_beat;
  logic   [      WordW-1:0] issue_pattern;

  // Read pipeline and output FIFO
  logic                     s1_valid;
  data_t                    s1_beat;
  logic   [      WordW-1:0] s1_pattern;
  logic                     s2_valid;
  data_t                    s2_beat;
  logic   [      WordW-1:0] s2_pattern;
  data_t                    push_beat;
  data_t                    out_beats     [OutDepth];
  logic   [   OutAddrW-1:0] out_head;
  logic   [   OutAddrW-1:0] out_tail;
  logic   [  OutCountW-1:0] out_count;
  logic                     out_pop;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_word  <= '0;
    end else begin
      in_valid <= word_valid;
      in_word  <= word_in;
    end
  end

  assign in_data    = in_valid && in_word.has_data;
  assign in_store   = in_data && !in_word.parity;
  assign in_marker  = in_valid && !in_word.has_data;

  // Descriptor of the closing codeword or segment
  assign count_next = (in_word.cw_first ? CwLenW'(0) : open_count) + CwLenW'(in_store);
  assign close_data = in_data && in_word.cw_last;
  assign close_cut  = in_marker && in_word.cw_last && open_valid;
  assign push       = close_data || in_marker;

  always_comb begin
    push_entry = '0;
    if (close_data) begin
      push_entry.count = count_next;
      push_entry.fec   = in_word.cw_first ? in_word.fec : open_fec;
      push_entry.first = in_word.cw_first ? in_word.burst_first : open_first;
      push_entry.last  = in_word.burst_last;
    end else if (close_cut) begin
      push_entry.count  = open_count;
      push_entry.fec    = open_fec;
      push_entry.first  = open_first;
      push_entry.marker = 1'b1;
    end else begin
      push_entry.marker = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_fec   <= 1'b0;
      open_first <= 1'b0;
      open_count <= '0;
    end else if (push) begin
      open_valid <= 1'b0;
      open_count <= '0;
    end else if (in_data) begin
      open_valid <= 1'b1;
      open_count <= count_next;
      if (in_word.cw_first) begin
        open_fec   <= in_word.fec;
        open_first <= in_word.burst_first;
      end
    end
  end

  // Ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      occupancy <= '0;
    end else begin
      if (in_store) begin
        wr_ptr <= (32'(wr_ptr) == Depth - 1) ? '0 : wr_ptr + AddrW'(1);
      end
      if (issue_data) begin
        rd_ptr <= (32'(rd_ptr) == Depth - 1) ? '0 : rd_ptr + AddrW'(1);
      end
      occupancy <= occupancy + OccW'(in_store) - OccW'(issue_data);
    end
  end

  olv_ram_1r1w #(
      .Depth(Depth),
      .Width(WordW)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (in_store),
      .waddr(wr_ptr),
      .wdata(in_word.data),
      .re   (issue_data),
      .raddr(rd_ptr),
      .rdata(rdata)
  );

  // Descriptor FIFO
  olv_usrx_fifo #(
      .Depth  (EntryDepth),
      .entry_t(entry_t)
  ) u_entry_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (push),
      .entry_in(push_entry),
      .pop     (entry_pop),
      .valid   (entry_valid),
      .head    (head_entry),
      .full    (entry_full),
      .count   (entry_count)
  );

  // Current codeword or segment. With the FIFO empty, the reader follows a FEC-off segment that
  // is still being written, one word behind the writes so that the last word is known as such.
  assign src_closed = entry_valid;
  assign src_valid = src_closed || (open_valid && !open_fec);
  assign src_fec = src_closed && head_entry.fec;
  assign src_first = src_closed ? head_entry.first : open_first;
  assign data_left = src_closed ? index < head_entry.count : index + CwLenW'(1) < open_count;
  assign last_data = src_closed && index + CwLenW'(1) == head_entry.count;

  // Only complete FEC codewords own a head entry
  assign src_searched = src_fec && !head_entry.marker;
  assign src_undecoded = src_fec && head_entry.marker;

  assign item_data = src_valid && data_left && (!src_searched || head_in.done);
  assign item_marker = src_closed && !data_left && head_entry.marker;

  // Two 32-bit words share a RAM row, and the RAM takes no read and write of one row together
  assign conflict = in_store && (wr_ptr >> 1) == (rd_ptr >> 1);
  assign credit = 32'(out_count) + 32'(s1_valid) + 32'(s2_valid) < OutDepth;

  assign issue_data = item_data && credit && !conflict;
  assign issue_marker = item_marker && credit;
  assign entry_pop = (issue_data && last_data && !head_entry.marker) || issue_marker;

  // Correction and the head requests
  assign damaged = src_undecoded || (src_searched && head_in.failed);
  assign correct = src_searched && !head_in.failed && head_in.top_valid &&
      head_in.top_word == index;

  // The free on the last word drops whatever is left on the stack, so that word never pops
  always_comb begin
    head_req      = '0;
    head_req.pop  = issue_data && correct && !last_data;
    head_req.free = issue_data && src_searched && last_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
    end else if (entry_pop) begin
      index <= '0;
    end else if (issue_data) begin
      index <= index + CwLenW'(1);
    end
  end

  // Beat without its data word
  always_comb begin
    issue_beat = '0;
    if (issue_marker) begin
      issue_beat.burst_last = 1'b1;
      issue_beat.cut        = 1'b1;
    end else begin
      issue_beat.has_data    = 1'b1;
      issue_beat.err         = damaged;
      issue_beat.burst_first = src_first && index == '0;
      if (last_data) begin
        issue_beat.cw_end       = 1'b1;
        issue_beat.cw_fec       = src_fec;
        issue_beat.cw_failed    = src_searched && head_in.failed;
        issue_beat.cw_undecoded = src_undecoded;
        issue_beat.cw_symbols   = src_searched ? head_in.symbols : '0;
        issue_beat.burst_last   = head_entry.last;
      end
    end
  end

  assign issue_pattern = correct ? head_in.top_pattern : '0;

  // Read pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= issue_data || issue_marker;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_beat    <= issue_beat;
    s1_pattern <= issue_pattern;
    s2_beat    <= s1_beat;
    s2_pattern <= s1_pattern;
  end

  always_comb begin
    push_beat = s2_beat;
    if (s2_beat.has_data) begin
      push_beat.data = rdata ^ s2_pattern;
    end
  end

  // Output FIFO
  assign out_pop = data_valid && data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beats <= '{default: '0};
    end else if (s2_valid) begin
      out_beats[out_tail] <= push_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head  <= '0;
      out_tail  <= '0;
      out_count <= '0;
    end else begin
      if (s2_valid) begin
        out_tail <= out_tail + OutAddrW'(1);
      end
      if (out_pop) begin
        out_head <= out_head + OutAddrW'(1);
      end
      out_count <= out_count + OutCountW'(s2_valid) - OutCountW'(out_pop);
    end
  end

  assign data_valid = out_count != '0;
  assign data_out   = out_beats[out_head];

  // High-water marks for the testbench
`ifndef SYNTHESIS
  logic [       OccW-1:0] occupancy_high;
  logic [EntryCountW-1:0] entry_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_high <= '0;
    end else if (occupancy > occupancy_high) begin
      occupancy_high <= occupancy;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_high <= '0;
    end else if (entry_count > entry_high) begin
      entry_high <= entry_count;
    end
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  olv_rs_buf_no_overwrite_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_store |-> 32'(occupancy) < Depth);

  olv_rs_buf_occupancy_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy) <= Depth);

  olv_rs_buf_entry_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) push && entry_full |-> entry_pop);

  olv_rs_buf_entry_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(entry_count) <= EntryBound);

  olv_rs_buf_out_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_valid |-> 32'(out_count) < OutDepth || out_pop);

  olv_rs_buf_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   data_valid && !data_ready |=> data_valid && $stable(
      data_out
  ));

  olv_rs_buf_pop_top_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_req.pop |-> head_in.done && head_in.top_valid && !head_req.free);

  olv_rs_buf_free_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_req.free |-> head_in.done);

  olv_rs_buf_top_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_data && src_searched && !damaged && head_in.top_valid |->
                   head_in.top_word >= index);

  olv_rs_buf_head_decoded_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_in.done |-> !head_in.undecoded);

  olv_rs_buf_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_data && !in_word.cw_first |-> open_valid);

  olv_rs_buf_marker_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_marker |-> in_word.cw_last == open_valid && in_word.burst_last && in_word.cut);

  olv_rs_buf_length_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_store |-> 32'(count_next) <= CwDataWords);

  olv_rs_buf_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push |-> push_entry.count != '0 || push_entry.marker);

  olv_rs_buf_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {data_valid, head_req, word_valid}
  ));
  olv_rs_buf_ring_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(wr_ptr) == ((32'(rd_ptr) + 32'(occupancy) >= Depth) ?
                   32'(rd_ptr) + 32'(occupancy) - Depth : 32'(rd_ptr) + 32'(occupancy)));

  olv_rs_buf_read_stored_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_data |-> occupancy != '0);

  olv_rs_buf_row_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(in_store && issue_data && (wr_ptr >> 1) == (rd_ptr >> 1)));

  olv_rs_buf_wait_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_data && src_searched |-> head_in.done);

  olv_rs_buf_correct_index_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue_data && issue_pattern != '0 |->
                   src_searched && head_in.top_valid && head_in.top_word == index);
`endif

endmodule
