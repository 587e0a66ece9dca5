// Descriptor queue, event matching and codeword segmentation of the upstream burst receiver
//
// Every pushed descriptor waits in a FIFO for the parser, and each complete burst also leaves a
// summary (key, FEC flag, data words, running descriptor index) in a short queue. A registered PHY
// event is compared with all waiting summaries at once, pops the missed ones and its match, and
// becomes a token for the parser unless it matched nothing and missed nothing. A burst that
// reaches desc_depth descriptors without its last one can never be parsed, so it is dropped: each
// of its descriptors gets a token of its own as it is pushed, and the parser retires them. The
// words of a matched start are then counted down into codewords or FEC-off segments, one stage
// behind the match so that the cut marker of a truncated burst can take the idle cycle that always
// precedes a start.

module olv_usrx_burst
  import olv_usrx_pkg::*;
#(
    parameter usrx_config_t Config         = UsrxDefaultConfig,
    parameter type          desc_t         = usrx_desc_t,
    parameter type          phy_t          = usrx_phy_t,
    parameter type          word_t         = usrx_word_t,
    parameter type          token_t        = usrx_token_t,
    parameter type          burst_events_t = usrx_burst_events_t
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          enable,
    input  logic          desc_valid,
    output logic          desc_ready,
    input  desc_t         desc_in,
    input  phy_t          phy_in,
    output logic          word_valid,
    output word_t         word_out,
    output logic          token_valid,
    input  logic          token_ready,
    output token_t        token_out,
    output logic          alloc_valid,
    input  logic          alloc_ready,
    output desc_t         alloc_out,
    output burst_events_t events
);

  localparam int unsigned DescDepth = Config.desc_depth;
  localparam int unsigned BurstDepth = Config.burst_depth;
  localparam int unsigned TokenDepth = Config.token_depth;

  localparam int unsigned DescCountW = $clog2(DescDepth + 1);
  localparam int unsigned BurstPtrW = (BurstDepth > 1) ? $clog2(BurstDepth) : 1;
  localparam int unsigned BurstCountW = $clog2(BurstDepth + 1);
  localparam int unsigned TokenCountW = $clog2(TokenDepth + 1);

  // A burst can hold at most every descriptor of the FIFO
  localparam int unsigned MaxDataWords = 2 + PloamWords + DescDepth * ((1 << GrantW) - 1);
  localparam int unsigned DataW = $clog2(MaxDataWords + 1);
  localparam int unsigned ParityW = $clog2(CwParityWords + 1);

  // The retire count is a difference of running indexes, so the FIFO must fit in RetireW bits
  if (DescDepth >= (1 << RetireW)) begin : g_desc_depth_check
    $error("desc_depth %0d does not fit the retire count", DescDepth);
  end

  typedef struct packed {
    logic [FrameW-1:0]  frame;
    logic [TimeW-1:0]   start_time;
    logic               fec;
    logic [DataW-1:0]   data_words;
    logic [RetireW-1:0] end_index;
  } summary_t;

  typedef enum logic [1:0] {
    ModeIdle,
    ModeReceive,
    ModeDrop
  } mode_e;

  function automatic logic [BurstPtrW-1:0] burst_slot(input logic [BurstPtrW-1:0] base,
                                                      input logic [BurstCountW-1:0] offset);
    logic [BurstPtrW+BurstCountW-1:0] sum;
    sum = (BurstPtrW + BurstCountW)'(base) + (BurstPtrW + BurstCountW)'(offset);
    if (sum >= (BurstPtrW + BurstCountW)'(BurstDepth)) begin
      sum = sum - (BurstPtrW + BurstCountW)'(BurstDepth);
    end
    return sum[BurstPtrW-1:0];
  endfunction

  // Descriptor FIFO
  logic [ DescCountW-1:0] desc_count;
  logic                   desc_full;
  logic                   desc_push;
  logic                   desc_pop;
  logic [BurstCountW-1:0] burst_count;

  // The reset here is the synchronized one, so it gates the ready like any other signal
  assign desc_ready = rst_n && !desc_full && (burst_count != BurstCountW'(BurstDepth));
  assign desc_push  = desc_valid && desc_ready;
  assign desc_pop   = alloc_valid && alloc_ready;

  olv_usrx_fifo #(
      .Depth  (DescDepth),
      .entry_t(desc_t)
  ) u_desc_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (desc_push),
      .entry_in(desc_in),
      .pop     (desc_pop),
      .valid   (alloc_valid),
      .head    (alloc_out),
      .full    (desc_full),
      .count   (desc_count)
  );

  // Burst being described
  logic                      burst_open;
  logic     [    FrameW-1:0] open_frame;
  logic     [     TimeW-1:0] open_time;
  logic                      open_fec;
  logic     [     DataW-1:0] open_words;
  logic     [DescCountW-1:0] open_count;
  logic     [DescCountW-1:0] described_count;
  logic     [   RetireW-1:0] push_index;
  summary_t                  described;
  logic                      summary_push;

  // Burst too long for the queue
  logic                      burst_drop;
  logic                      drop_start;
  logic                      drop_push;

  always_comb begin
    described = '0;
    if (burst_open) begin
      described.frame      = open_frame;
      described.start_time = open_time;
      described.fec        = open_fec;
      described.data_words = open_words + DataW'(desc_in.grant);
    end else begin
      described.frame = desc_in.frame;
      described.start_time = desc_in.start_time;
      described.fec = desc_in.fec;
      described.data_words = DataW'(2) + (desc_in.ploam ? DataW'(PloamWords) : '0)
                             + DataW'(desc_in.grant);
    end
    described.end_index = push_index + RetireW'(1);
  end

  assign described_count = (burst_open ? open_count : '0) + DescCountW'(1);

  // Once the queue holds desc_depth descriptors of one open burst, every older burst has been
  // retired, so the drop tokens cannot overtake a token of an older burst.
  assign drop_start = desc_push && !desc_in.last && !burst_drop
                      && described_count == DescCountW'(DescDepth);
  assign drop_push = desc_push && (burst_drop || drop_start);
  assign summary_push = desc_push && desc_in.last && !burst_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open <= 1'b0;
      burst_drop <= 1'b0;
      open_count <= '0;
      push_index <= '0;
    end else if (desc_push) begin
      burst_open <= !desc_in.last;
      burst_drop <= !desc_in.last && (burst_drop || drop_start);
      open_count <= burst_drop ? open_count : described_count;
      push_index <= described.end_index;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push) begin
      open_frame <= described.frame;
      open_time  <= described.start_time;
      open_fec   <= described.fec;
      open_words <= described.data_words;
    end
  end

  // Summaries of complete bursts
  summary_t                 summary_store  [BurstDepth];
  logic     [BurstPtrW-1:0] burst_read;
  logic     [BurstPtrW-1:0] burst_write;
  logic                     summary_pushed;
  logic     [  RetireW-1:0] retired_index;

  always_ff @(posedge clk) begin
    if (summary_push) begin
      summary_store[burst_write] <= described;
    end
  end

  // Event register
  logic              match_word;
  logic [ WordW-1:0] match_data;
  logic              match_start;
  logic              match_lost;
  logic [FrameW-1:0] match_frame;
  logic [ TimeW-1:0] match_time;
  logic              match_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_word  <= 1'b0;
      match_start <= 1'b0;
      match_lost  <= 1'b0;
    end else begin
      match_word  <= phy_in.valid;
      match_start <= phy_in.start && enable;
      match_lost  <= phy_in.lost && enable;
    end
  end

  always_ff @(posedge clk) begin
    match_data  <= phy_in.data;
    match_frame <= phy_in.frame;
    match_time  <= phy_in.start_time;
  end

  assign match_event = match_start || match_lost;

  // Matching against every waiting summary
  //
  // A summary pushed on the edge that registered the event came with the event's own cycle, so the
  // newest entry is left out whenever a push happened on that edge.
  summary_t                   waiting       [BurstDepth];
  logic     [ BurstDepth-1:0] visible;
  logic     [ BurstDepth-1:0] missed;
  logic     [ BurstDepth-1:0] next;
  logic     [ BurstDepth-1:0] last_missed;
  logic     [BurstCountW-1:0] visible_count;
  logic     [BurstCountW-1:0] pop_count;
  logic                       matched;
  logic                       matched_fec;
  logic     [      DataW-1:0] matched_total;
  logic     [    RetireW-1:0] matched_end;
  logic     [    RetireW-1:0] missed_end;
  logic     [    RetireW-1:0] retire;
  logic                       prior;
  logic                       following;

  assign visible_count = burst_count - BurstCountW'(summary_pushed);

  always_comb begin
    for (int unsigned position = 0; position < BurstDepth; position++) begin
      waiting[position] = summary_store[burst_slot(burst_read, BurstCountW'(position))];
      visible[position] = (BurstCountW'(position) < visible_count);
    end

    prior = 1'b1;
    for (int unsigned position = 0; position < BurstDepth; position++) begin
      missed[position] = prior && visible[position] &&
          key_older(waiting[position].frame, waiting[position].start_time, match_frame, match_time);
      next[position] = prior && !missed[position];
      prior = missed[position];
    end

    following = 1'b0;
    for (int position = BurstDepth - 1; position >= 0; position--) begin
      last_missed[position] = missed[position] && !following;
      following = missed[position];
    end

    matched       = 1'b0;
    matched_fec   = 1'b0;
    matched_total = '0;
    matched_end   = '0;
    missed_end    = retired_index;
    pop_count     = '0;
    for (int unsigned position = 0; position < BurstDepth; position++) begin
      if (next[position] && visible[position] && waiting[position].frame == match_frame
          && waiting[position].start_time == match_time) begin
        matched = 1'b1;
      end
      if (next[position]) begin
        matched_fec   = waiting[position].fec;
        matched_total = waiting[position].data_words;
        matched_end   = waiting[position].end_index;
      end
      if (last_missed[position]) begin
        missed_end = waiting[position].end_index;
      end
      pop_count = pop_count + BurstCountW'(missed[position]);
    end
    pop_count = pop_count + BurstCountW'(matched);
    retire    = missed_end - retired_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_read     <= '0;
      burst_write    <= '0;
      burst_count    <= '0;
      summary_pushed <= 1'b0;
      retired_index  <= '0;
    end else begin
      summary_pushed <= summary_push;
      if (summary_push) begin
        burst_write <= burst_slot(burst_write, BurstCountW'(1));
      end
      if (drop_push) begin
        retired_index <= described.end_index;
      end else if (match_event) begin
        retired_index <= matched ? matched_end : missed_end;
      end
      if (match_event) begin
        burst_read  <= burst_slot(burst_read, pop_count);
        burst_count <= burst_count - pop_count + BurstCountW'(summary_push);
      end else begin
        burst_count <= burst_count + BurstCountW'(summary_push);
      end
    end
  end

  // Token FIFO
  //
  // An undescribed event that retires nothing leaves no token, and a drop token retires the
  // descriptor pushed with it, so every token owns at least one descriptor still held. A token FIFO
  // as deep as the descriptor FIFO then never overflows, however often the PHY reports bursts we
  // have no descriptors for.
  token_t                   token_new;
  logic   [TokenCountW-1:0] token_count;
  logic                     token_full;
  logic                     event_push;
  logic                     token_push;
  logic                     token_pop;

  // A dropped burst leaves no summary, so no event can push a token in the same cycle
  always_comb begin
    token_new = '0;
    if (drop_push) begin
      token_new.kind       = TokenUndescribed;
      token_new.retire     = described.end_index - retired_index;
      token_new.frame      = described.frame;
      token_new.start_time = described.start_time;
    end else begin
      if (!matched) begin
        token_new.kind = TokenUndescribed;
      end else if (match_start) begin
        token_new.kind = TokenReceived;
      end else begin
        token_new.kind = TokenLost;
      end
      token_new.retire     = retire;
      token_new.frame      = match_frame;
      token_new.start_time = match_time;
    end
  end

  assign event_push = match_event && (matched || (missed != '0));
  assign token_push = event_push || drop_push;
  assign token_pop  = token_valid && token_ready;

  olv_usrx_fifo #(
      .Depth  (TokenDepth),
      .entry_t(token_t)
  ) u_token_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (token_push),
      .entry_in(token_new),
      .pop     (token_pop),
      .valid   (token_valid),
      .head    (token_out),
      .full    (token_full),
      .count   (token_count)
  );

  // Segment stage
  logic             segment_word;
  logic [WordW-1:0] segment_data;
  logic             segment_start;
  logic             segment_lost;
  logic             segment_matched;
  logic             segment_fec;
  logic [DataW-1:0] segment_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_word    <= 1'b0;
      segment_start   <= 1'b0;
      segment_lost    <= 1'b0;
      segment_matched <= 1'b0;
    end else begin
      segment_word    <= match_word;
      segment_start   <= match_start;
      segment_lost    <= match_lost;
      segment_matched <= matched;
    end
  end

  always_ff @(posedge clk) begin
    segment_data  <= match_data;
    segment_fec   <= matched_fec;
    segment_total <= matched_total;
  end

  // Burst in progress
  mode_e               mode;
  logic                burst_fec;
  logic  [  DataW-1:0] data_left;
  logic  [ CwLenW-1:0] codeword_words;
  logic  [ParityW-1:0] parity_left;

  // State as seen by the word in the segment stage; a start loads a fresh burst
  mode_e               mode_now;
  logic                fec_now;
  logic  [  DataW-1:0] data_left_now;
  logic  [ CwLenW-1:0] codeword_words_now;
  logic  [ParityW-1:0] parity_left_now;

  mode_e               mode_next;
  logic  [  DataW-1:0] data_left_next;
  logic  [ CwLenW-1:0] codeword_words_next;
  logic  [ParityW-1:0] parity_left_next;

  logic                take_word;
  logic                excess_word;
  logic                codeword_open;
  logic                cut_by_lost;
  logic                cut_by_start;
  logic                segment_end;
  word_t               beat;
  logic                beat_valid;

  always_comb begin
    if (segment_start) begin
      mode_now           = segment_matched ? ModeReceive : ModeDrop;
      fec_now            = segment_fec;
      data_left_now      = segment_total;
      codeword_words_now = '0;
      parity_left_now    = '0;
    end else begin
      mode_now           = segment_lost ? ModeIdle : mode;
      fec_now            = burst_fec;
      data_left_now      = data_left;
      codeword_words_now = codeword_words;
      parity_left_now    = parity_left;
    end

    take_word           = segment_word && (mode_now == ModeReceive);
    excess_word         = segment_word && (mode_now == ModeIdle);

    // Cuts never meet a word here: a lost event has none, and a start is preceded by an idle cycle
    codeword_open       = (codeword_words != '0) || (parity_left != '0);
    cut_by_lost         = segment_lost && (mode == ModeReceive);
    cut_by_start        = match_start && (mode == ModeReceive) && !segment_lost;

    mode_next           = mode_now;
    data_left_next      = data_left_now;
    codeword_words_next = codeword_words_now;
    parity_left_next    = parity_left_now;
    segment_end         = 1'b0;

    beat                = '0;
    beat_valid          = 1'b0;

    if (take_word) begin
      beat_valid       = 1'b1;
      beat.data        = segment_data;
      beat.has_data    = 1'b1;
      beat.fec         = fec_now;
      beat.burst_first = segment_start;
      if (parity_left_now != '0) begin
        beat.parity      = 1'b1;
        beat.cw_last     = (parity_left_now == ParityW'(1));
        beat.burst_last  = beat.cw_last && (data_left_now == '0);
        parity_left_next = parity_left_now - ParityW'(1);
      end else begin
        beat.cw_first = (codeword_words_now == '0);
        segment_end    = (codeword_words_now == CwLenW'(CwDataWords - 1))
                         || (data_left_now == DataW'(1));
        data_left_next = data_left_now - DataW'(1);
        if (segment_end) begin
          codeword_words_next = '0;
          if (fec_now) begin
            parity_left_next = ParityW'(CwParityWords);
          end else begin
            beat.cw_last    = 1'b1;
            beat.burst_last = (data_left_now == DataW'(1));
          end
        end else begin
          codeword_words_next = codeword_words_now + CwLenW'(1);
        end
      end
      if (beat.burst_last) begin
        mode_next = ModeIdle;
      end
    end else if (cut_by_lost || cut_by_start) begin
      beat_valid      = 1'b1;
      beat.fec        = burst_fec;
      beat.cw_last    = codeword_open;
      beat.burst_last = 1'b1;
      beat.cut        = 1'b1;
      mode_next       = ModeIdle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode       <= ModeIdle;
      word_valid <= 1'b0;
      events     <= '0;
    end else begin
      mode               <= mode_next;
      word_valid         <= beat_valid;
      events.excess      <= excess_word;
      events.undescribed <= match_event && !matched;
      events.long_burst  <= drop_start;
    end
  end

  always_ff @(posedge clk) begin
    burst_fec      <= fec_now;
    data_left      <= data_left_next;
    codeword_words <= codeword_words_next;
    parity_left    <= parity_left_next;
    word_out       <= beat;
  end

  // Assertions
`ifndef SYNTHESIS
  olv_usrx_burst_desc_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(desc_push && desc_count == DescCountW'(DescDepth)));

  olv_usrx_burst_desc_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(desc_pop && desc_count == '0));

  olv_usrx_burst_summary_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(summary_push && burst_count == BurstCountW'(BurstDepth)));

  olv_usrx_burst_summary_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   burst_count <= BurstCountW'(BurstDepth) && pop_count <= visible_count);

  // Descriptors of waiting and open bursts have no token yet, so the parser cannot have taken them
  logic [RetireW-1:0] unretired;

  assign unretired = push_index - retired_index;

  olv_usrx_burst_summary_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(unretired) <= 32'(desc_count));

  olv_usrx_burst_summary_index_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   burst_count != '0 |-> waiting[0].end_index != retired_index);

  olv_usrx_burst_token_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(token_push && token_full));

  // Holds while the parser pops descriptors only for tokens it has taken
  olv_usrx_burst_token_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(token_count) <= 32'(desc_count));

  olv_usrx_burst_token_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(token_pop && token_count == '0));

  olv_usrx_burst_one_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(segment_word && (cut_by_start || cut_by_lost)));

  olv_usrx_burst_start_gap_a :
  assert property (@(posedge clk) disable iff (!rst_n) match_start |-> !segment_word);

  olv_usrx_burst_word_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_word |-> beat_valid && beat.has_data);

  olv_usrx_burst_alloc_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_valid && !alloc_ready |=> alloc_valid && $stable(
      alloc_out
  ));

  olv_usrx_burst_token_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   token_valid && !token_ready |=> token_valid && $stable(
      token_out
  ));

  olv_usrx_burst_no_desc_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !desc_ready);

  // Long bursts
  olv_usrx_burst_drop_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_push |-> burst_count == '0 && !event_push && !summary_push);

  olv_usrx_burst_drop_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_start |-> desc_count == DescCountW'(DescDepth - 1) && !desc_pop);

  olv_usrx_burst_drop_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_start |-> token_new.retire == RetireW'(DescDepth));

  olv_usrx_burst_drop_next_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drop_push && burst_drop |-> token_new.retire == RetireW'(1));

  olv_usrx_burst_drop_event_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   burst_drop && match_event |-> !matched && missed == '0);

  olv_usrx_burst_open_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   burst_open && !burst_drop |-> open_count != '0 &&
                   open_count < DescCountW'(DescDepth));
`endif

endmodule
