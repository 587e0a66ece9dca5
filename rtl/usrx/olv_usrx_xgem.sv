// XGEM delineation of every allocation payload, with status records and burst reports
//
// Every payload word is paired with the one before it in the same allocation and the pair is
// HEC-decoded while the beats wait HecLatency cycles beside the decoder. At the delayed stage the
// state machine walks the allocation frame by frame and takes the decoded pair only where a
// header is due. The payload length comes with the alloc_first beat, so we drop an overrunning
// frame before any of its beats go out.

module olv_usrx_xgem
  import olv_usrx_pkg::*;
#(
    parameter type beat_t        = olv_usrx_pkg::usrx_beat_t,
    parameter type frame_t       = olv_usrx_pkg::usrx_frame_t,
    parameter type status_t      = olv_usrx_pkg::usrx_status_t,
    parameter type report_t      = olv_usrx_pkg::usrx_report_t,
    parameter type xgem_events_t = olv_usrx_pkg::usrx_xgem_events_t
) (
    input logic clk,
    input logic rst_n,

    input logic [PortW-1:0] idle_port,

    input logic  beat_valid,
    input beat_t beat_in,

    output logic   frame_valid,
    output frame_t frame_out,

    output logic    status_valid,
    output status_t status_out,

    output logic    report_valid,
    output report_t report_out,

    output xgem_events_t events
);

  localparam int unsigned PliWordsW = PliW - 2;
  localparam int unsigned FrameLeftW = PliWordsW + 1;

  typedef enum logic [1:0] {
    StateBoundary,
    StateHeader,
    StateFrame,
    StateDrop
  } state_e;

  // Header candidates
  logic [WordW-1:0] previous_word;
  logic             candidate_valid;

  assign candidate_valid = beat_valid && beat_in.payload && !beat_in.alloc_first;

  always_ff @(posedge clk) begin
    if (beat_valid && beat_in.payload) begin
      previous_word <= beat_in.data;
    end
  end

  logic                   hec_valid;
  logic [XgemHeaderW-1:0] hec_header;
  logic                   hec_corrected;
  logic                   hec_failed;

  olv_bch_hec #(
      .HeaderW(XgemHeaderW)
  ) u_hec (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (candidate_valid),
      .in_header    ({previous_word, beat_in.data}),
      .out_valid    (hec_valid),
      .out_header   (hec_header),
      .out_corrected(hec_corrected),
      .out_failed   (hec_failed)
  );

  // Beat delay beside the decoder
  logic  [HecLatency-1:0] delay_valid;
  beat_t [HecLatency-1:0] delay_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[HecLatency-2:0], beat_valid};
    end
  end

  always_ff @(posedge clk) begin
    delay_beat <= {delay_beat[HecLatency-2:0], beat_in};
  end

  logic  beat_seen;
  beat_t beat;
  logic  word_seen;

  assign beat_seen = delay_valid[HecLatency-1];
  assign beat      = delay_beat[HecLatency-1];
  assign word_seen = beat_seen && beat.payload;

  // Corrected header fields
  logic [      PliW-1:0] header_pli;
  logic [      KeyW-1:0] header_key_index;
  logic [     PortW-1:0] header_port_id;
  logic [  OptionsW-1:0] header_options;
  logic                  header_lf;
  logic [FrameLeftW-1:0] header_words;
  logic                  header_idle;

  // verilator lint_off UNUSEDSIGNAL
  logic [      HecW-1:0] header_hec;
  // verilator lint_on UNUSEDSIGNAL

  assign {header_pli, header_key_index, header_port_id, header_options, header_lf, header_hec} =
      hec_header;
  assign header_words = {1'b0, header_pli[PliW-1:2]} + PliWordsW'(header_pli[1:0] != '0);
  assign header_idle = header_port_id == idle_port;

  // Allocation and frame state
  state_e                        state;
  logic         [    GrantW-1:0] words_left;
  logic         [FrameLeftW-1:0] frame_left;
  logic                          frame_idle;
  logic                          frame_open;
  logic                          frame_started;
  logic                          frame_err;
  logic         [  RxWordsW-1:0] received_words;
  logic         [    CountW-1:0] burst_hec_failures;

  // Held frame fields
  logic         [      PliW-1:0] held_pli;
  logic         [      KeyW-1:0] held_key_index;
  logic         [     PortW-1:0] held_port_id;
  logic         [  OptionsW-1:0] held_options;
  logic                          held_lf;
  logic         [    AllocW-1:0] held_alloc_id;
  logic         [    OnuIdW-1:0] held_onu_id;

  // Next state and outputs of the delayed beat
  state_e                        state_next;
  logic         [    GrantW-1:0] words_left_next;
  logic         [    GrantW-1:0] words_after;
  logic         [FrameLeftW-1:0] frame_left_next;
  logic                          frame_idle_next;
  logic                          frame_open_next;
  logic                          frame_started_next;
  logic                          frame_err_next;
  logic         [  RxWordsW-1:0] received_words_next;
  logic         [    CountW-1:0] burst_hec_failures_next;
  logic                          load_header;

  logic                          emit_frame;
  frame_t                        frame_next;
  logic                          emit_status;
  status_t                       status_next;
  logic                          emit_report;
  report_t                       report_next;
  xgem_events_t                  events_next;

  always_comb begin
    if (beat.alloc_last) begin
      words_after = '0;
    end else if (beat.alloc_first) begin
      words_after = beat.alloc_words - GrantW'(1);
    end else begin
      words_after = words_left - GrantW'(1);
    end
  end

  always_comb begin
    state_next              = state;
    words_left_next         = words_left;
    frame_left_next         = frame_left;
    frame_idle_next         = frame_idle;
    frame_open_next         = frame_open;
    frame_started_next      = frame_started;
    frame_err_next          = frame_err;
    received_words_next     = received_words;
    burst_hec_failures_next = burst_hec_failures;
    load_header             = 1'b0;

    emit_frame              = 1'b0;
    frame_next              = '0;
    frame_next.pli          = held_pli;
    frame_next.key_index    = held_key_index;
    frame_next.port_id      = held_port_id;
    frame_next.options      = held_options;
    frame_next.lf           = held_lf;
    frame_next.alloc_id     = held_alloc_id;
    frame_next.onu_id       = held_onu_id;
    frame_next.data         = beat.data;
    frame_next.bytes        = ByteCountW'(SymbolsPerWord);
    events_next             = '0;

    if (word_seen) begin
      if (beat.alloc_first) begin
        state_next          = StateBoundary;
        received_words_next = '0;
        frame_open_next     = 1'b0;
      end
      words_left_next = words_after;

      unique case (beat.alloc_first ? StateBoundary : state)
        // A single word left at a boundary cannot hold a header and is skipped
        StateBoundary: begin
          frame_err_next = beat.err;
          state_next     = (words_after == '0) ? StateDrop : StateHeader;
        end

        StateHeader: begin
          frame_err_next = frame_err || beat.err;
          if (hec_failed) begin
            events_next.hec_failed       = 1'b1;
            events_next.delineation_loss = 1'b1;
            burst_hec_failures_next      = burst_hec_failures + CountW'(1);
            state_next                   = StateDrop;
          end else begin
            events_next.hec_corrected = hec_corrected;
            if (GrantW'(header_words) > words_after) begin
              events_next.delineation_loss = 1'b1;
              state_next                   = StateDrop;
            end else begin
              load_header        = 1'b1;
              frame_started_next = 1'b0;
              frame_idle_next    = header_idle;
              frame_left_next    = header_words;
              frame_open_next    = !header_idle && header_words != '0;
              if (!header_idle) begin
                received_words_next = received_words + RxWordsW'(XgemHeaderWords);
              end
              state_next = (header_words == '0) ? StateBoundary : StateFrame;

              // PLI 0 goes out at once as one beat without data
              if (!header_idle && header_words == '0) begin
                emit_frame           = 1'b1;
                frame_next.sof       = 1'b1;
                frame_next.eof       = 1'b1;
                frame_next.bytes     = '0;
                frame_next.data      = '0;
                frame_next.err       = frame_err || beat.err;
                frame_next.pli       = header_pli;
                frame_next.key_index = header_key_index;
                frame_next.port_id   = header_port_id;
                frame_next.options   = header_options;
                frame_next.lf        = header_lf;
                frame_next.alloc_id  = beat.alloc_id;
                frame_next.onu_id    = beat.onu_id;
              end
            end
          end
        end

        StateFrame: begin
          frame_err_next  = frame_err || beat.err;
          frame_left_next = frame_left - 1'b1;
          if (!frame_idle) begin
            received_words_next = received_words + RxWordsW'(1);
            emit_frame          = 1'b1;
            frame_next.sof      = !frame_started;
            frame_started_next  = 1'b1;
          end
          if (frame_left == FrameLeftW'(1)) begin
            state_next      = StateBoundary;
            frame_open_next = 1'b0;
            frame_next.eof  = 1'b1;
            frame_next.err  = frame_err || beat.err;
            if (held_pli[1:0] != '0) begin
              frame_next.bytes = ByteCountW'(held_pli[1:0]);
            end
          end
        end

        StateDrop: begin
        end
      endcase
    end

    // An allocation cut short closes its open frame with an extra damaged beat
    if (beat_seen && beat.alloc_last && !beat.payload && frame_open) begin
      emit_frame       = 1'b1;
      frame_next.sof   = !frame_started;
      frame_next.eof   = 1'b1;
      frame_next.err   = 1'b1;
      frame_next.bytes = '0;
      frame_next.data  = '0;
    end

    emit_status       = beat_seen && beat.alloc_last;
    status_next       = beat.record;
    status_next.words = received_words_next;

    if (emit_status) begin
      state_next          = StateDrop;
      frame_open_next     = 1'b0;
      received_words_next = '0;
    end

    emit_report              = beat_seen && beat.burst_last;
    report_next              = beat.report;
    report_next.hec_failures = burst_hec_failures_next;
    if (emit_report) begin
      burst_hec_failures_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= StateDrop;
      words_left         <= '0;
      frame_left         <= '0;
      frame_idle         <= 1'b0;
      frame_open         <= 1'b0;
      frame_started      <= 1'b0;
      frame_err          <= 1'b0;
      received_words     <= '0;
      burst_hec_failures <= '0;
    end else begin
      state              <= state_next;
      words_left         <= words_left_next;
      frame_left         <= frame_left_next;
      frame_idle         <= frame_idle_next;
      frame_open         <= frame_open_next;
      frame_started      <= frame_started_next;
      frame_err          <= frame_err_next;
      received_words     <= received_words_next;
      burst_hec_failures <= burst_hec_failures_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load_header) begin
      held_pli       <= header_pli;
      held_key_index <= header_key_index;
      held_port_id   <= header_port_id;
      held_options   <= header_options;
      held_lf        <= header_lf;
      held_alloc_id  <= beat.alloc_id;
      held_onu_id    <= beat.onu_id;
    end
  end

  // Output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid  <= 1'b0;
      status_valid <= 1'b0;
      report_valid <= 1'b0;
      events       <= '0;
    end else begin
      frame_valid  <= emit_frame;
      status_valid <= emit_status;
      report_valid <= emit_report;
      events       <= events_next;
    end
  end

  always_ff @(posedge clk) begin
    frame_out  <= frame_next;
    status_out <= status_next;
    report_out <= report_next;
  end

  // Assertions
`ifndef SYNTHESIS
  logic frame_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pending <= 1'b0;
    end else if (frame_valid) begin
      frame_pending <= !frame_out.eof;
    end
  end

  olv_xgem_hec_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hec_valid == (word_seen && !beat.alloc_first));

  olv_xgem_sof_a :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid |-> frame_out.sof != frame_pending);

  olv_xgem_record_per_alloc_last_a :
  assert property (@(posedge clk) disable iff (!rst_n) status_valid == $past(
      beat_seen && beat.alloc_last
  ));

  olv_xgem_report_per_burst_last_a :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid == $past(
      beat_seen && beat.burst_last
  ));

  // A payload word past the announced length, or an allocation ending inside a frame that was
  // checked to fit, means the length on alloc_first was wrong
  olv_xgem_within_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   word_seen && !beat.alloc_first |-> words_left != '0);

  olv_xgem_alloc_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   word_seen && beat.alloc_last && !beat.alloc_first |-> words_left == GrantW'(1));

  olv_xgem_frame_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   word_seen && beat.alloc_last && !beat.alloc_first && state == StateFrame
                   |-> frame_left == FrameLeftW'(1));
`endif

endmodule
