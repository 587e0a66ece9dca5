// FS burst parser of the upstream burst receiver
//
// We take the tokens in order and walk each one's descriptors. Missed and lost bursts get empty
// records, and a received burst is split into header, PLOAMu message, allocations and trailer as
// its corrected words go by. The words reach us through the header decoder and its word FIFO
// (olv_usrx_fs_header). At most one registered beat leaves per cycle, and a beat with no word to
// ride on holds the head word back.

module olv_usrx_fs
  import olv_usrx_pkg::*;
#(
    parameter usrx_config_t Config = UsrxDefaultConfig,
    parameter type data_t = olv_usrx_pkg::usrx_data_t,
    parameter type desc_t = olv_usrx_pkg::usrx_desc_t,
    parameter type token_t = olv_usrx_pkg::usrx_token_t,
    parameter type beat_t = olv_usrx_pkg::usrx_beat_t,
    parameter type ploam_t = olv_usrx_pkg::usrx_ploam_t,
    parameter type fs_events_t = olv_usrx_pkg::usrx_fs_events_t
) (
    input logic clk,
    // The assertions sample the reset on the clock
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Corrected words
    input  logic  data_valid,
    output logic  data_ready,
    input  data_t data_in,

    // Tokens and descriptors
    input  logic   token_valid,
    output logic   token_ready,
    input  token_t token_in,
    input  logic   alloc_valid,
    output logic   alloc_ready,
    input  desc_t  alloc_in,

    // Beats to the delineation
    output logic  beat_valid,
    output beat_t beat_out,

    // PLOAMu messages
    output logic   pl_valid,
    input  logic   pl_ready,
    output ploam_t pl_out,

    output fs_events_t events
);

  localparam int unsigned PloamIndexW = $clog2(PloamWords);

  localparam logic [CrcW-1:0] CrcPoly = 8'h07;

  typedef struct packed {
    data_t             word;
    logic              hec_failed;
    logic [OnuIdW-1:0] onu_id;
    logic [IndW-1:0]   ind;
  } entry_t;

  typedef enum logic [3:0] {
    StIdle,
    StRetire,
    StLost,
    StHeader,
    StPloam,
    StAlloc,
    StTrailer,
    StDrop,
    StFinish
  } state_e;

  // DBRu check
  function automatic logic [CrcW-1:0] dbru_crc(input logic [BufOccW-1:0] bufocc);
    logic [CrcW-1:0] crc;
    logic            feedback;
    crc = '0;
    for (int bit_index = BufOccW - 1; bit_index >= 0; bit_index--) begin
      feedback = crc[CrcW-1] ^ bufocc[bit_index];
      crc = {crc[CrcW-2:0], 1'b0} ^ (feedback ? CrcPoly : '0);
    end
    return crc;
  endfunction

  function automatic state_e kind_state(input usrx_token_kind_e kind);
    case (kind)
      TokenReceived: return StHeader;
      TokenLost: return StLost;
      default: return StIdle;
    endcase
  endfunction

  // Header decoder and word FIFO
  logic                               head_valid;
  entry_t                             head;

  // Parser state
  state_e                             state_q;
  state_e                             state_d;
  logic                               token_held_q;
  usrx_token_kind_e                   token_kind_q;
  logic             [    RetireW-1:0] token_retire_q;
  logic             [     FrameW-1:0] token_frame_q;
  logic             [      TimeW-1:0] token_time_q;
  logic             [     FrameW-1:0] key_frame_q;
  logic             [      TimeW-1:0] key_time_q;
  usrx_token_kind_e                   kind_q;
  usrx_token_kind_e                   kind_d;
  logic             [    RetireW-1:0] retire_left_q;
  logic             [    RetireW-1:0] retire_left_d;
  logic                               take_token;
  logic                               token_done;
  logic                               word_take;
  logic                               header_take;

  // Burst and allocation in progress
  logic                               desc_first_q;
  logic                               desc_first_d;
  logic                               desc_done_q;
  logic                               desc_done_d;
  logic             [     OnuIdW-1:0] burst_onu_q;
  logic             [     FrameW-1:0] burst_frame_q;
  logic             [      TimeW-1:0] burst_time_q;
  logic                               burst_fec_q;
  logic                               header_failed_q;
  logic                               header_failed_d;
  logic                               onu_mismatch_q;
  logic                               onu_mismatch_d;
  logic             [       IndW-1:0] ind_q;
  logic             [       IndW-1:0] ind_d;
  logic                               alloc_open_q;
  logic                               alloc_open_d;
  logic                               payload_seen_q;
  logic                               payload_seen_d;
  logic             [     GrantW-1:0] words_left_q;
  logic             [     GrantW-1:0] words_left_d;
  logic             [     GrantW-1:0] words_left;
  logic                               dbru_word;
  logic                               rec_dbru_q;
  logic                               rec_dbru_d;
  logic             [    BufOccW-1:0] rec_bufocc_q;
  logic             [    BufOccW-1:0] rec_bufocc_d;
  logic                               rec_crc_fail_q;
  logic                               rec_crc_fail_d;
  logic                               rec_dbru;
  logic             [    BufOccW-1:0] rec_bufocc;
  logic                               rec_crc_fail;

  // Report of the beat
  logic                               lone_report;
  usrx_outcome_e                      outcome;
  logic             [     OnuIdW-1:0] lone_onu;
  logic             [     FrameW-1:0] lone_frame;
  logic             [      TimeW-1:0] lone_time;
  logic             [       BipW-1:0] bip_errors;
  logic             [     CountW-1:0] cw_count;
  logic             [     CountW-1:0] cw_corrected;
  logic             [     CountW-1:0] cw_failed;
  logic             [     CountW-1:0] symbols;

  // PLOAMu message
  logic             [PloamIndexW-1:0] ploam_index_q;
  logic             [PloamIndexW-1:0] ploam_index_d;
  logic                               ploam_store_q;
  logic                               ploam_store_d;
  logic                               ploam_first;
  logic                               ploam_slot_free;
  logic                               ploam_write;
  logic                               ploam_complete;

  // Outputs
  logic                               beat_valid_d;
  beat_t                              beat_d;
  logic                               beat_valid_q;
  beat_t                              beat_q;
  fs_events_t                         events_d;
  fs_events_t                         events_q;

  // Header decoder and word FIFO
  olv_usrx_fs_header #(
      .data_t (data_t),
      .entry_t(entry_t)
  ) u_header (
      .clk       (clk),
      .rst_n     (rst_n),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data_in   (data_in),
      .word_take (word_take),
      .head_valid(head_valid),
      .head      (head)
  );

  // Token buffer
  assign token_ready = !token_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_held_q   <= 1'b0;
      token_kind_q   <= TokenUndescribed;
      token_retire_q <= '0;
    end else if (token_valid && token_ready) begin
      token_held_q   <= 1'b1;
      token_kind_q   <= token_in.kind;
      token_retire_q <= token_in.retire;
    end else if (take_token) begin
      token_held_q <= 1'b0;
    end
  end

  // Event key, kept only for the checks below
  always_ff @(posedge clk) begin
    if (token_valid && token_ready) begin
      token_frame_q <= token_in.frame;
      token_time_q  <= token_in.start_time;
    end
    if (take_token) begin
      key_frame_q <= token_frame_q;
      key_time_q  <= token_time_q;
    end
  end

  // Parser
  assign ploam_first = ploam_index_q == '0;
  assign lone_onu    = desc_first_q ? alloc_in.onu_id : burst_onu_q;
  assign lone_frame  = desc_first_q ? alloc_in.frame : burst_frame_q;
  assign lone_time   = desc_first_q ? alloc_in.start_time : burst_time_q;
  assign words_left  = alloc_open_q ? words_left_q : alloc_in.grant;
  assign dbru_word   = !alloc_open_q && alloc_in.dbru;

  always_comb begin
    state_d         = state_q;
    kind_d          = kind_q;
    retire_left_d   = retire_left_q;
    desc_first_d    = desc_first_q;
    desc_done_d     = desc_done_q;
    header_failed_d = header_failed_q;
    onu_mismatch_d  = onu_mismatch_q;
    ind_d           = ind_q;
    alloc_open_d    = alloc_open_q;
    payload_seen_d  = payload_seen_q;
    words_left_d    = words_left_q;
    rec_dbru_d      = rec_dbru_q;
    rec_bufocc_d    = rec_bufocc_q;
    rec_crc_fail_d  = rec_crc_fail_q;
    ploam_index_d   = ploam_index_q;
    ploam_store_d   = ploam_store_q;
    rec_dbru        = rec_dbru_q;
    rec_bufocc      = rec_bufocc_q;
    rec_crc_fail    = rec_crc_fail_q;
    take_token      = 1'b0;
    token_done      = 1'b0;
    word_take       = 1'b0;
    header_take     = 1'b0;
    alloc_ready     = 1'b0;
    ploam_write     = 1'b0;
    ploam_complete  = 1'b0;
    lone_report     = 1'b0;
    outcome         = OutcomeOk;
    events_d        = '0;
    beat_valid_d    = 1'b0;
    beat_d          = '0;
    beat_d.alloc_id = alloc_in.alloc_id;
    beat_d.onu_id   = burst_onu_q;
    beat_d.data     = head.word.data;
    beat_d.err      = head.word.err;

    case (state_q)
      StIdle: begin
      end

      // Missed and lost bursts
      StRetire, StLost: begin
        if (alloc_valid) begin
          alloc_ready       = 1'b1;
          beat_valid_d      = 1'b1;
          beat_d.alloc_last = 1'b1;
          beat_d.burst_last = alloc_in.last;
          beat_d.onu_id     = lone_onu;
          lone_report       = 1'b1;
          outcome           = (state_q == StRetire) ? OutcomeMissed : OutcomeLost;
          rec_dbru          = 1'b0;
          rec_bufocc        = '0;
          rec_crc_fail      = 1'b0;
          if (state_q == StRetire) begin
            retire_left_d = retire_left_q - 1'b1;
            if (retire_left_q == RetireW'(1)) begin
              state_d    = kind_state(kind_q);
              token_done = kind_q == TokenUndescribed;
            end
          end else begin
            token_done = alloc_in.last;
          end
        end
      end

      StHeader: begin
        if (head_valid && alloc_valid) begin
          word_take       = 1'b1;
          header_take     = 1'b1;
          header_failed_d = !head.word.has_data || head.hec_failed;
          onu_mismatch_d  = !header_failed_d && head.onu_id != alloc_in.onu_id;
          ind_d           = header_failed_d ? '0 : head.ind;
          desc_done_d     = 1'b0;
          alloc_open_d    = 1'b0;
          payload_seen_d  = 1'b0;
          rec_dbru_d      = 1'b0;
          rec_bufocc_d    = '0;
          rec_crc_fail_d  = 1'b0;
          ploam_index_d   = '0;
          ploam_store_d   = 1'b0;
          if (head.word.burst_last) begin
            state_d = StFinish;
          end else if (header_failed_d || onu_mismatch_d) begin
            state_d = StDrop;
          end else if (alloc_in.ploam) begin
            state_d = StPloam;
          end else begin
            state_d = StAlloc;
          end
        end
      end

      StPloam: begin
        if (head_valid) begin
          word_take = 1'b1;
          if (head.word.has_data) begin
            ploam_write   = ploam_first ? ploam_slot_free : ploam_store_q;
            ploam_store_d = ploam_write;
            ploam_index_d = ploam_index_q + 1'b1;
            if (ploam_first && !ploam_slot_free) begin
              events_d.ploam_dropped = 1'b1;
            end
            if (ploam_index_q == PloamIndexW'(PloamWords - 1)) begin
              ploam_complete          = ploam_write;
              events_d.ploam_received = ploam_write;
              ploam_store_d           = 1'b0;
            end
          end
          if (head.word.burst_last) begin
            state_d       = StFinish;
            ploam_store_d = 1'b0;
            if (head.word.has_data ? (ploam_write && !ploam_complete) : ploam_store_q) begin
              events_d.ploam_dropped = 1'b1;
            end
          end else if (ploam_index_q == PloamIndexW'(PloamWords - 1)) begin
            state_d = StAlloc;
          end
        end
      end

      StAlloc: begin
        if (alloc_valid && !alloc_open_q && alloc_in.grant == '0) begin
          // Zero grant takes no word
          alloc_ready       = 1'b1;
          beat_valid_d      = 1'b1;
          beat_d.alloc_last = 1'b1;
          if (alloc_in.last) begin
            desc_done_d = 1'b1;
            state_d     = StTrailer;
          end
        end else if (alloc_valid && head_valid) begin
          word_take = 1'b1;
          if (!head.word.has_data) begin
            state_d = StFinish;
          end else begin
            if (dbru_word) begin
              rec_dbru     = 1'b1;
              rec_bufocc   = head.word.data[WordW-1-:BufOccW];
              rec_crc_fail = dbru_crc(rec_bufocc) != head.word.data[CrcW-1:0];
            end
            beat_valid_d       = !dbru_word;
            beat_d.payload     = !dbru_word;
            beat_d.alloc_first = !dbru_word && !payload_seen_q;
            beat_d.alloc_words = words_left;
            alloc_open_d       = 1'b1;
            payload_seen_d     = payload_seen_q || !dbru_word;
            words_left_d       = words_left - 1'b1;
            rec_dbru_d         = rec_dbru;
            rec_bufocc_d       = rec_bufocc;
            rec_crc_fail_d     = rec_crc_fail;
            if (words_left == GrantW'(1)) begin
              alloc_ready       = 1'b1;
              beat_valid_d      = 1'b1;
              beat_d.alloc_last = 1'b1;
              alloc_open_d      = 1'b0;
              payload_seen_d    = 1'b0;
              rec_dbru_d        = 1'b0;
              rec_bufocc_d      = '0;
              rec_crc_fail_d    = 1'b0;
              if (alloc_in.last) begin
                desc_done_d = 1'b1;
                state_d     = StTrailer;
              end
            end
            if (head.word.burst_last) begin
              state_d = StFinish;
            end
          end
        end
      end

      StTrailer: begin
        if (head_valid) begin
          word_take = 1'b1;
          if (head.word.burst_last) begin
            beat_valid_d      = 1'b1;
            beat_d.burst_last = 1'b1;
            outcome           = head.word.has_data ? OutcomeOk : OutcomeTruncated;
            token_done        = 1'b1;
          end
        end
      end

      StDrop: begin
        if (head_valid) begin
          word_take = 1'b1;
          if (head.word.burst_last) begin
            state_d = StFinish;
          end
        end
      end

      // After a cut or a header error the remaining descriptors get their records here. An
      // allocation cut short keeps its DBRu fields.
      StFinish: begin
        outcome = header_failed_q ? OutcomeHeaderFail :
            onu_mismatch_q ? OutcomeOnuMismatch : OutcomeTruncated;
        if (desc_done_q) begin
          beat_valid_d      = 1'b1;
          beat_d.burst_last = 1'b1;
          token_done        = 1'b1;
        end else if (alloc_valid) begin
          alloc_ready       = 1'b1;
          beat_valid_d      = 1'b1;
          beat_d.alloc_last = 1'b1;
          beat_d.burst_last = alloc_in.last;
          token_done        = alloc_in.last;
          alloc_open_d      = 1'b0;
          payload_seen_d    = 1'b0;
          rec_dbru_d        = 1'b0;
          rec_bufocc_d      = '0;
          rec_crc_fail_d    = 1'b0;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase

    // Record
    beat_d.record.alloc_id     = alloc_in.alloc_id;
    beat_d.record.frame        = alloc_in.frame;
    beat_d.record.dbru         = rec_dbru;
    beat_d.record.bufocc       = rec_bufocc;
    beat_d.record.crc_fail     = rec_crc_fail;
    beat_d.record.words        = '0;

    // Report
    beat_d.report.outcome      = outcome;
    beat_d.report.hec_failures = '0;
    if (lone_report) begin
      beat_d.report.onu_id       = lone_onu;
      beat_d.report.frame        = lone_frame;
      beat_d.report.start_time   = lone_time;
      beat_d.report.ind          = '0;
      beat_d.report.bip_errors   = '0;
      beat_d.report.cw_count     = '0;
      beat_d.report.cw_corrected = '0;
      beat_d.report.cw_failed    = '0;
      beat_d.report.symbols      = '0;
    end else begin
      beat_d.report.onu_id       = burst_onu_q;
      beat_d.report.frame        = burst_frame_q;
      beat_d.report.start_time   = burst_time_q;
      beat_d.report.ind          = ind_q;
      beat_d.report.bip_errors   = (outcome == OutcomeOk) ? bip_errors : '0;
      beat_d.report.cw_count     = cw_count;
      beat_d.report.cw_corrected = cw_corrected;
      beat_d.report.cw_failed    = cw_failed;
      beat_d.report.symbols      = symbols;
    end

    // Descriptor bookkeeping
    if (alloc_ready) begin
      desc_first_d = alloc_in.last;
    end

    // Next token, straight from the one that just ended
    if (state_q == StIdle || token_done) begin
      state_d = StIdle;
      if (token_held_q) begin
        take_token    = 1'b1;
        kind_d        = token_kind_q;
        retire_left_d = token_retire_q;
        state_d       = (token_retire_q != '0) ? StRetire : kind_state(token_kind_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= StIdle;
      kind_q          <= TokenUndescribed;
      retire_left_q   <= '0;
      desc_first_q    <= 1'b1;
      desc_done_q     <= 1'b0;
      header_failed_q <= 1'b0;
      onu_mismatch_q  <= 1'b0;
      ind_q           <= '0;
      alloc_open_q    <= 1'b0;
      payload_seen_q  <= 1'b0;
      words_left_q    <= '0;
      rec_dbru_q      <= 1'b0;
      rec_bufocc_q    <= '0;
      rec_crc_fail_q  <= 1'b0;
      ploam_index_q   <= '0;
      ploam_store_q   <= 1'b0;
      burst_onu_q     <= '0;
      burst_frame_q   <= '0;
      burst_time_q    <= '0;
      burst_fec_q     <= 1'b0;
      beat_valid_q    <= 1'b0;
      events_q        <= '0;
    end else begin
      state_q         <= state_d;
      kind_q          <= kind_d;
      retire_left_q   <= retire_left_d;
      desc_first_q    <= desc_first_d;
      desc_done_q     <= desc_done_d;
      header_failed_q <= header_failed_d;
      onu_mismatch_q  <= onu_mismatch_d;
      ind_q           <= ind_d;
      alloc_open_q    <= alloc_open_d;
      payload_seen_q  <= payload_seen_d;
      words_left_q    <= words_left_d;
      rec_dbru_q      <= rec_dbru_d;
      rec_bufocc_q    <= rec_bufocc_d;
      rec_crc_fail_q  <= rec_crc_fail_d;
      ploam_index_q   <= ploam_index_d;
      ploam_store_q   <= ploam_store_d;
      if (header_take) begin
        burst_fec_q   <= alloc_in.fec;
        burst_onu_q   <= alloc_in.onu_id;
        burst_frame_q <= alloc_in.frame;
        burst_time_q  <= alloc_in.start_time;
      end else if (alloc_ready && desc_first_q) begin
        burst_onu_q   <= alloc_in.onu_id;
        burst_frame_q <= alloc_in.frame;
        burst_time_q  <= alloc_in.start_time;
      end
      beat_valid_q <= beat_valid_d;
      events_q     <= events_d;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_d) begin
      beat_q <= beat_d;
    end
  end

  assign beat_valid = beat_valid_q;
  assign beat_out   = beat_q;
  assign events     = events_q;

  // BIP and codeword counts
  olv_usrx_fs_bip #(
      .data_t(data_t)
  ) u_bip (
      .clk         (clk),
      .rst_n       (rst_n),
      .word_take   (word_take),
      .header_take (header_take),
      .word        (head.word),
      .bip_errors  (bip_errors),
      .cw_count    (cw_count),
      .cw_corrected(cw_corrected),
      .cw_failed   (cw_failed),
      .symbols     (symbols)
  );

  // PLOAMu FIFO
  olv_usrx_fs_ploam #(
      .Config (Config),
      .ploam_t(ploam_t)
  ) u_ploam (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (ploam_write),
      .complete  (ploam_complete),
      .word_index(ploam_index_q),
      .word      (head.word.data),
      .word_err  (head.word.err),
      .onu_id    (burst_onu_q),
      .slot_free (ploam_slot_free),
      .pl_valid  (pl_valid),
      .pl_ready  (pl_ready),
      .pl_out    (pl_out)
  );

  // Assertions
`ifndef SYNTHESIS
  olv_usrx_fs_beat_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {beat_valid, pl_valid, data_ready, token_ready, alloc_ready, events}
  ));

  olv_usrx_fs_beat_content_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid |-> beat_out.payload || beat_out.alloc_last || beat_out.burst_last);

  olv_usrx_fs_desc_record_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_valid && alloc_ready |=> beat_valid && beat_out.alloc_last);

  olv_usrx_fs_record_desc_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ##1 beat_valid && beat_out.alloc_last |-> $past(
      alloc_valid && alloc_ready
  ));

  olv_usrx_fs_token_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_token |-> token_held_q && (state_q == StIdle || token_done));

  // Words wait only behind a beat of their own, or for a token or a descriptor
  olv_usrx_fs_stall_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid && !word_take |->
                   state_q inside {StIdle, StRetire, StLost, StFinish} ||
                   (state_q inside {StHeader, StAlloc} && !alloc_valid) ||
                   (state_q == StAlloc && !alloc_open_q && alloc_in.grant == '0));

  olv_usrx_fs_header_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   header_take |-> head.word.burst_first && desc_first_q);

  olv_usrx_fs_received_key_a :
  assert property (@(posedge clk) disable iff (!rst_n) header_take |->
      alloc_in.frame == key_frame_q && alloc_in.start_time == key_time_q);

  olv_usrx_fs_lost_key_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StLost && alloc_ready &&
      desc_first_q |-> alloc_in.frame == key_frame_q && alloc_in.start_time == key_time_q);

  olv_usrx_fs_fec_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n) word_take && !header_take &&
      head.word.cw_end |-> head.word.cw_fec == burst_fec_q);

  olv_usrx_fs_cut_marker_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid && head.word.cut |-> !head.word.has_data && head.word.burst_last);
`endif

endmodule
