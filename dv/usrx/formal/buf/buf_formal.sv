// Formal harness of the delay buffer at 16 words, fed a legal word stream and a model of the head

module buf_formal
  import olv_usrx_pkg::*;
#(
    parameter  bit          SpaceChecks = 1'b0,
    parameter  bit          HeadChecks  = 1'b0,
    parameter  bit          OrderChecks = 1'b0,
    parameter  bit          Covers      = 1'b0,
    localparam int unsigned StackMax    = 3,
    localparam int unsigned StackCountW = 2,
    localparam int unsigned ItemW       = 8
) (
    input logic clk,

    // Word stream choices
    input logic             send,
    input logic             send_fec,
    input logic             send_end,
    input logic             send_burst_end,
    input logic             send_cut,
    input logic [WordW-1:0] send_data,

    // Parser stall
    input logic stall,

    // Search results of the oldest codeword
    input logic                                 search_done,
    input logic                                 search_failed,
    input logic [  SymCountW-1:0]               search_symbols,
    input logic [StackCountW-1:0]               search_count,
    input logic [   StackMax-1:0][WordIdxW-1:0] search_words,
    input logic [   StackMax-1:0][   WordW-1:0] search_patterns,

    // Item to follow through the buffer, taken during reset
    input logic [ItemW-1:0] watch_choice
);

  localparam usrx_config_t Config = '{
      num_onu: 4,
      desc_depth: 4,
      burst_depth: 2,
      token_depth: 2,
      ploam_depth: 1,
      buf_depth: 16,
      ring_depth: 2,
      counter_w: 8
  };
  localparam int unsigned Depth = Config.buf_depth;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned OccW = $clog2(Depth + 1);
  localparam int unsigned EntryDepth = usrx_record_depth(Config.desc_depth, Config.buf_depth);
  localparam int unsigned OutDepth = 4;

  // Rates scaled to the small buffer. A FEC codeword has 4 data words instead of 54 (1 to 4 for
  // the last one of a burst), its search is done 1 to 16 cycles after its last word, and the
  // parser stalls at most 2 cycles per burst. Starts keep the line's 6 cycles without data after
  // the burst before.
  localparam int unsigned FecDataMax = 4;
  localparam int unsigned LatencyMin = 1;
  localparam int unsigned LatencyMax = 16;
  localparam int unsigned AgeW = 5;
  localparam int unsigned StallMax = 2;
  localparam int unsigned GapMin = 6;

  // Codewords between their last word and their free
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueW = 4;

  // Reset in the first cycle
  logic [1:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = age != 2'd0;

  // Delay buffer
  logic           word_valid;
  usrx_word_t     word;
  usrx_head_t     head;
  usrx_head_req_t head_req;
  logic           data_valid;
  logic           data_ready;
  usrx_data_t     data;

  olv_rs_buf #(
      .Config    (Config),
      .word_t    (usrx_word_t),
      .data_t    (usrx_data_t),
      .head_t    (usrx_head_t),
      .head_req_t(usrx_head_req_t)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(word_valid),
      .word_in   (word),
      .head_in   (head),
      .head_req  (head_req),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data_out  (data)
  );

  // Word stream generator
  logic              in_burst;
  logic              burst_fec;
  logic              cw_open;
  logic              in_parity;
  logic              short_codeword;
  logic [CwLenW-1:0] data_count;
  logic [       3:0] parity_count;
  logic [       2:0] gap;
  logic [CwLenW-1:0] open_words;
  logic              fec_data_full;
  logic              segment_full;

  assign open_words    = cw_open ? data_count : '0;
  assign fec_data_full = 32'(open_words) == FecDataMax;
  assign segment_full  = 32'(open_words) + 1 == CwDataWords;

  always_comb begin
    word_valid = 1'b0;
    word       = '0;
    if (rst_n && send) begin
      if (!in_burst) begin
        if (32'(gap) == GapMin) begin
          word_valid       = 1'b1;
          word.data        = send_data;
          word.has_data    = 1'b1;
          word.cw_first    = 1'b1;
          word.fec         = send_fec;
          word.burst_first = 1'b1;
          word.cw_last     = !send_fec && send_burst_end;
          word.burst_last  = word.cw_last;
        end
      end else if (send_cut) begin
        word_valid      = 1'b1;
        word.fec        = burst_fec;
        word.cw_last    = cw_open;
        word.burst_last = 1'b1;
        word.cut        = 1'b1;
      end else begin
        word_valid    = 1'b1;
        word.data     = send_data;
        word.has_data = 1'b1;
        word.fec      = burst_fec;
        word.cw_first = !cw_open;
        if (burst_fec) begin
          word.parity = in_parity || (cw_open && (send_end || fec_data_full));
          word.cw_last = word.parity && 32'(parity_count) == CwParityWords - 1;
          word.burst_last = word.cw_last && (short_codeword || send_burst_end);
        end else begin
          word.cw_last = send_burst_end || segment_full;
          word.burst_last = send_burst_end;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst       <= 1'b0;
      burst_fec      <= 1'b0;
      cw_open        <= 1'b0;
      in_parity      <= 1'b0;
      short_codeword <= 1'b0;
      data_count     <= '0;
      parity_count   <= '0;
      gap            <= 3'(GapMin);
    end else begin
      if (word_valid) begin
        in_burst  <= !word.burst_last;
        cw_open   <= word.has_data && !word.cw_last;
        in_parity <= word.parity && !word.cw_last;
        if (word.parity && !in_parity) begin
          short_codeword <= !fec_data_full;
        end
        if (word.burst_first) begin
          burst_fec <= word.fec;
        end
        if (word.has_data && !word.parity) begin
          data_count <= open_words + CwLenW'(1);
        end
        parity_count <= (word.parity && !word.cw_last) ? parity_count + 4'd1 : 4'd0;
      end

      if (word_valid && word.has_data) begin
        gap <= '0;
      end else if (32'(gap) != GapMin) begin
        gap <= gap + 3'd1;
      end
    end
  end

  // Parser stalls, a budget per burst
  logic [1:0] stall_budget;

  assign data_ready = !(stall && stall_budget != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_budget <= 2'(StallMax);
    end else if (word_valid && word.burst_first) begin
      stall_budget <= 2'(StallMax);
    end else if (!data_ready) begin
      stall_budget <= stall_budget - 2'd1;
    end
  end

  // Head model: one record per FEC codeword from its last word to its free
  logic                                 closing;
  logic [ QueueDepth-1:0][    AgeW-1:0] queue_age;

  logic [     QueueW-1:0]               queue_head;
  logic [     QueueW-1:0]               queue_tail;
  logic [       QueueW:0]               pending;
  logic [      ItemW-1:0]               closed_count;
  logic [      ItemW-1:0]               freed_count;

  logic                                 head_done;
  logic                                 head_failed;
  logic                                 head_undecoded;
  logic [  SymCountW-1:0]               head_symbols;
  logic [StackCountW-1:0]               stack_count;
  logic [   StackMax-1:0][WordIdxW-1:0] stack_words;
  logic [   StackMax-1:0][   WordW-1:0] stack_patterns;

  // Codeword that the head shows in the next cycle, and whether its search finishes now
  logic [     QueueW-1:0]               next_slot;
  logic                                 next_exists;
  logic [       AgeW-1:0]               next_age;

  logic                                 raise;
  logic                                 raise_damaged;

  assign closing = word_valid && word.has_data && word.fec && word.cw_last;
  assign next_slot = head_req.free ? queue_head + QueueW'(1) : queue_head;
  assign next_exists = pending > (QueueW + 1)'(head_req.free);
  assign next_age = queue_age[next_slot];

  assign raise = (head_req.free || !head_done) && next_exists &&
      (32'(next_age) >= LatencyMax || (search_done && 32'(next_age) >= LatencyMin));
  assign raise_damaged = search_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head   <= '0;
      queue_tail   <= '0;
      pending      <= '0;
      closed_count <= '0;
      freed_count  <= '0;
    end else begin
      if (closing) begin
        queue_tail   <= queue_tail + QueueW'(1);
        closed_count <= closed_count + ItemW'(1);
      end
      if (head_req.free) begin
        queue_head  <= queue_head + QueueW'(1);
        freed_count <= freed_count + ItemW'(1);
      end
      pending <= pending + (QueueW + 1)'(closing) - (QueueW + 1)'(head_req.free);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
      if (closing && queue_tail == QueueW'(slot)) begin
        queue_age[slot] <= '0;

      end else if (32'(queue_age[slot]) < LatencyMax) begin
        queue_age[slot] <= queue_age[slot] + AgeW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_done      <= 1'b0;
      head_failed    <= 1'b0;
      head_undecoded <= 1'b0;
      head_symbols   <= '0;
      stack_count    <= '0;
    end else if (raise) begin
      head_done      <= 1'b1;
      head_failed    <= search_failed;
      head_undecoded <= 1'b0;
      head_symbols   <= raise_damaged ? '0 : search_symbols;
      stack_count    <= raise_damaged ? '0 : search_count;
    end else if (head_req.free) begin
      head_done      <= 1'b0;
      head_failed    <= 1'b0;
      head_undecoded <= 1'b0;
      head_symbols   <= '0;
      stack_count    <= '0;
    end else if (head_req.pop) begin
      stack_count <= stack_count - StackCountW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (raise) begin
      stack_words    <= search_words;
      stack_patterns <= search_patterns;
    end else if (head_req.pop) begin
      for (int unsigned entry = 0; entry + 1 < StackMax; entry++) begin
        stack_words[entry]    <= stack_words[entry+1];
        stack_patterns[entry] <= stack_patterns[entry+1];
      end
    end
  end

  always_comb begin
    head             = '0;
    head.done        = head_done;
    head.failed      = head_failed;
    head.undecoded   = head_undecoded;
    head.symbols     = head_symbols;
    head.top_valid   = head_done && stack_count != '0;
    head.top_word    = stack_words[0];
    head.top_pattern = stack_patterns[0];
  end

  // A stack holds distinct words, lowest index on top, and no entry has a zero pattern
  always @(posedge clk) begin
    if (rst_n && raise && !raise_damaged) begin
      assume (32'(search_count) <= StackMax);
      for (int unsigned entry = 0; entry < StackMax; entry++) begin
        if (entry < 32'(search_count)) begin
          assume (search_patterns[entry] != '0);
          if (entry > 0) begin
            assume (search_words[entry] > search_words[entry-1]);
          end
        end
      end
    end
  end

  // Items in and out: data words that are stored, and cut markers
  logic             item_in;
  logic             item_out;
  logic [ItemW-1:0] items_in;
  logic [ItemW-1:0] items_out;

  assign item_in  = word_valid && !(word.has_data && word.parity);
  assign item_out = data_valid && data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      items_in  <= '0;
      items_out <= '0;
    end else begin
      items_in  <= items_in + ItemW'(item_in);
      items_out <= items_out + ItemW'(item_out);
    end
  end

  // Ring words written and not yet read
  logic [Depth-1:0] unread;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unread <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (u_buf.in_store && u_buf.wr_ptr == AddrW'(slot)) begin
          unread[slot] <= 1'b1;
        end else if (u_buf.issue_data && u_buf.rd_ptr == AddrW'(slot)) begin
          unread[slot] <= 1'b0;
        end
      end
    end
  end

  // Ring slots from the read pointer on that the occupancy says hold words
  logic [Depth-1:0] counted;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      counted[slot] = OccW'(AddrW'(AddrW'(slot) - u_buf.rd_ptr)) < u_buf.occupancy;
    end
  end

  // Followed item: what went in, where its codeword ends and what the search said of it
  logic       [    ItemW-1:0] watch_item;
  logic                       watch_seen;
  logic                       watch_marker;
  logic       [    WordW-1:0] watch_data;
  logic                       watch_first;
  logic                       watch_fec;
  logic       [   CwLenW-1:0] watch_index;
  logic       [    ItemW-1:0] watch_codeword;
  logic                       watch_end_known;
  logic                       watch_end;
  logic                       watch_closed;
  logic                       watch_cut;
  logic                       watch_burst_last;
  logic                       watch_head_known;
  logic                       watch_failed;
  logic                       watch_undecoded;
  logic       [SymCountW-1:0] watch_symbols;
  logic       [    WordW-1:0] watch_pattern;
  logic       [    WordW-1:0] search_pattern;
  logic                       watch_arrives;
  logic                       watch_raise;
  usrx_data_t                 expected;

  assign watch_arrives = item_in && items_in == watch_item;
  assign watch_raise = raise && watch_seen && watch_fec && !watch_marker && watch_closed &&
      !watch_cut &&
      freed_count + ItemW'(head_req.free) == watch_codeword;

  always_comb begin
    search_pattern = '0;
    for (int unsigned entry = 0; entry < StackMax; entry++) begin
      if (entry < 32'(search_count) && search_words[entry] == WordIdxW'(watch_index)) begin
        search_pattern = search_patterns[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_item       <= watch_choice;
      watch_seen       <= 1'b0;
      watch_end_known  <= 1'b0;
      watch_closed     <= 1'b0;
      watch_head_known <= 1'b0;
    end else begin
      if (watch_arrives) begin
        watch_seen       <= 1'b1;
        watch_marker     <= !word.has_data;
        watch_data       <= word.data;
        watch_first      <= word.burst_first;
        watch_fec        <= word.fec;
        watch_index      <= open_words;
        watch_codeword   <= closed_count;
        watch_end_known  <= word.cw_last;
        watch_end        <= word.cw_last;
        watch_closed     <= word.cw_last;
        watch_cut        <= 1'b0;
        watch_burst_last <= word.burst_last;
        watch_failed     <= 1'b0;
        watch_undecoded  <= 1'b0;
        watch_symbols    <= '0;
        watch_pattern    <= '0;
      end else if (watch_seen && word_valid) begin
        if (!watch_end_known) begin
          watch_end_known <= 1'b1;
          watch_end       <= !word.has_data || word.parity;
        end
        if (!watch_closed && (word.cw_last || !word.has_data)) begin
          watch_closed <= 1'b1;
          watch_cut <= !word.has_data;
          watch_burst_last <= word.has_data && word.burst_last;
        end
      end

      if (watch_raise) begin
        watch_head_known <= 1'b1;
        watch_failed <= search_failed;
        watch_undecoded <= 1'b0;
        watch_symbols    <= raise_damaged ? '0 : search_symbols;
        watch_pattern    <= raise_damaged ? '0 : search_pattern;
      end
    end
  end

  always_comb begin
    expected = '0;
    if (watch_marker) begin
      expected.burst_last = 1'b1;
      expected.cut        = 1'b1;
    end else begin
      expected.data        = watch_data ^ watch_pattern;
      expected.has_data    = 1'b1;
      expected.err         = watch_fec && (watch_failed || watch_undecoded || watch_cut);
      expected.burst_first = watch_first;
      if (watch_end) begin
        expected.cw_end       = 1'b1;
        expected.cw_fec       = watch_fec;
        expected.cw_failed    = watch_fec && watch_failed;
        expected.cw_undecoded = watch_fec && (watch_undecoded || watch_cut);
        expected.cw_symbols   = watch_fec ? watch_symbols : '0;
        expected.burst_last   = watch_burst_last;
      end
    end
  end

  // Correction the buffer should apply to the word it issues. A FEC codeword closed by a cut never
  // reaches the search, so only complete ones are matched against the head.
  logic searched;
  logic apply;

  assign searched = u_buf.src_closed && u_buf.head_entry.fec && !u_buf.head_entry.marker;
  assign apply = searched && head.done && !head.failed && !head.undecoded &&
      head.top_valid && WordIdxW'(u_buf.index) == head.top_word;

  always @(posedge clk) begin
    if (rst_n) begin
      // Harness bookkeeping in range
      assert (32'(pending) < QueueDepth);

      if (SpaceChecks) begin
        // The occupancy counts exactly the unread words, no write lands on one and every read
        // takes one, never from the row being written
        assert (unread == counted);
        assert (u_buf.wr_ptr == u_buf.rd_ptr + AddrW'(u_buf.occupancy));
        assert (!(u_buf.in_store && unread[u_buf.wr_ptr]));
        assert (!(u_buf.issue_data && !unread[u_buf.rd_ptr]));
        assert (!(u_buf.in_store && u_buf.issue_data &&
                  (u_buf.wr_ptr >> 1) == (u_buf.rd_ptr >> 1)));
        assert (32'(u_buf.occupancy) <= Depth);

        // Descriptor and output FIFOs never overflow
        assert (32'(u_buf.entry_count) <= EntryDepth);
        assert (!u_buf.push || 32'(u_buf.entry_count) < EntryDepth || u_buf.entry_pop);
        assert (32'(u_buf.out_count) <= OutDepth);
        assert (!u_buf.s2_valid || 32'(u_buf.out_count) < OutDepth || u_buf.out_pop);
      end

      if (HeadChecks) begin
        // Requests only while allowed, and never both
        assert (!head_req.pop || (head.done && head.top_valid));
        assert (!head_req.free || head.done);
        assert (!(head_req.pop && head_req.free));

        // The top pattern goes into exactly the word it names, which the reader has not passed
        assert (!u_buf.issue_data || u_buf.issue_pattern == (apply ? head.top_pattern : '0));
        assert (!u_buf.issue_data || !apply || head_req.pop || head_req.free);
        assert (!head_req.pop || apply);
        assert (!u_buf.issue_data || !searched || head.done);
        assert (!(u_buf.issue_data && searched && head.top_valid && !head.failed &&
                  !head.undecoded && WordIdxW'(u_buf.index) > head.top_word));
      end

      if (OrderChecks) begin
        // Nothing leaves that did not go in
        assert (!data_valid || items_out != items_in);

        // The followed item leaves in its place, its codeword settled, with its own correction
        if (item_out && items_out == watch_item) begin
          assert (watch_seen);
          assert (watch_marker || (watch_end_known && (watch_closed || !watch_end)));
          assert (watch_marker || !watch_fec || watch_cut || watch_head_known);
          assert (data == expected);
        end
      end

      if (Covers) begin
        cover (head_req.free && head.top_valid);
        cover (item_out && data.has_data && data.cw_fec && data.cw_end && data.burst_last);
        cover (item_out && data.cut && items_in == items_out + ItemW'(1));
        cover (u_buf.in_store && 32'(u_buf.wr_ptr) == Depth - 1 && u_buf.issue_data);
        cover (u_buf.in_store && u_buf.item_data && u_buf.conflict);
      end
    end
  end

endmodule
