// Top-level testbench of the upstream burst receiver
`timescale 1ps / 1ps

module tb;
  import olv_usrx_pkg::*;
  import olv_usrx_codec_pkg::*;
  import olv_usrx_model_pkg::*;
  import olv_usrx_env_pkg::*;

`ifdef USRX_SMALL
  // Counters narrow enough to saturate within a test
  localparam usrx_config_t TbConfig = '{
      num_onu: 16,
      desc_depth: 8,
      burst_depth: 2,
      token_depth: 8,
      ploam_depth: 2,
      buf_depth: 512,
      ring_depth: 4,
      counter_w: 12
  };
`else
  localparam usrx_config_t TbConfig = UsrxDefaultConfig;
`endif

  // 311.04 MHz
  localparam time ClockHigh = 1607ps;
  localparam time ClockLow = 1608ps;
  localparam longint DefaultWatchdog = 400_000;

  logic clk = 0;
  always begin
    #ClockLow clk = 1;
    #ClockHigh clk = 0;
  end

  olv_usrx_if vif (.clk(clk));

  // The outcome port is plain bits, so it is cast into the interface's enum
  logic [2:0] br_outcome;
  assign vif.br.outcome = usrx_outcome_e'(br_outcome);

  olv_usrx #(
      .Config(TbConfig)
  ) dut (
      .clk            (clk),
      .rst_n          (vif.rst_n),
      .psel           (vif.psel),
      .penable        (vif.penable),
      .pwrite         (vif.pwrite),
      .paddr          (vif.paddr),
      .pwdata         (vif.pwdata),
      .prdata         (vif.prdata),
      .pready         (vif.pready),
      .pslverr        (vif.pslverr),
      .irq            (vif.irq),
      .desc_valid     (vif.desc_valid),
      .desc_ready     (vif.desc_ready),
      .desc_alloc_id  (vif.desc.alloc_id),
      .desc_onu_id    (vif.desc.onu_id),
      .desc_grant     (vif.desc.grant),
      .desc_dbru      (vif.desc.dbru),
      .desc_ploam     (vif.desc.ploam),
      .desc_fec       (vif.desc.fec),
      .desc_frame     (vif.desc.frame),
      .desc_start_time(vif.desc.start_time),
      .desc_last      (vif.desc.last),
      .phy_valid      (vif.phy_valid),
      .phy_data       (vif.phy_data),
      .phy_start      (vif.phy_start),
      .phy_lost       (vif.phy_lost),
      .phy_frame      (vif.phy_frame),
      .phy_start_time (vif.phy_start_time),
      .xg_valid       (vif.xg_valid),
      .xg_sof         (vif.xg.sof),
      .xg_eof         (vif.xg.eof),
      .xg_data        (vif.xg.data),
      .xg_bytes       (vif.xg.bytes),
      .xg_err         (vif.xg.err),
      .xg_pli         (vif.xg.pli),
      .xg_key_index   (vif.xg.key_index),
      .xg_port_id     (vif.xg.port_id),
      .xg_options     (vif.xg.options),
      .xg_lf          (vif.xg.lf),
      .xg_alloc_id    (vif.xg.alloc_id),
      .xg_onu_id      (vif.xg.onu_id),
      .st_valid       (vif.st_valid),
      .st_alloc_id    (vif.st.alloc_id),
      .st_frame       (vif.st.frame),
      .st_dbru        (vif.st.dbru),
      .st_bufocc      (vif.st.bufocc),
      .st_crc_fail    (vif.st.crc_fail),
      .st_words       (vif.st.words),
      .pl_valid       (vif.pl_valid),
      .pl_ready       (vif.pl_ready),
      .pl_data        (vif.pl.data),
      .pl_first       (vif.pl.first),
      .pl_last        (vif.pl.last),
      .pl_onu_id      (vif.pl.onu_id),
      .pl_err         (vif.pl.err),
      .br_valid       (vif.br_valid),
      .br_onu_id      (vif.br.onu_id),
      .br_frame       (vif.br.frame),
      .br_start_time  (vif.br.start_time),
      .br_ind         (vif.br.ind),
      .br_outcome     (br_outcome),
      .br_bip_errors  (vif.br.bip_errors),
      .br_cw_count    (vif.br.cw_count),
      .br_cw_corrected(vif.br.cw_corrected),
      .br_cw_failed   (vif.br.cw_failed),
      .br_symbols     (vif.br.symbols),
      .br_hec_failures(vif.br.hec_failures)
  );

  usrx_env env;
  longint  watchdog_cycles;
  longint  elapsed_cycles;

  // Functional coverage, sampled from the environment's monitor and model. The bins are listed in
  // the receiver's test plan under the same names.
  covergroup cg_codeword with function sample (int errors, int region);
    symbol_errors: coverpoint errors {
      bins none = {0};
      bins one = {1};
      bins eight = {8};
      bins fifteen = {15};
      bins sixteen = {16};
      bins beyond = {[17 : 248]};
    }
    error_class: coverpoint errors {
      bins one = {1};
      bins eight = {8};
      bins fifteen = {15};
      bins sixteen = {16};
      bins beyond = {[17 : 248]};
    }
    error_region: coverpoint region {bins data = {1}; bins parity = {2};}
    class_x_region: cross error_class, error_region;
  endgroup

  covergroup cg_last_codeword with function sample (int data_words);
    data_words: coverpoint data_words {
      bins one_word = {1}; bins minimum_burst = {2}; bins middle = {[3 : 53]}; bins full = {54};
    }
  endgroup

  covergroup cg_burst with function sample (bit fec, int outcome);
    fec: coverpoint fec {bins off = {0}; bins on = {1};}
    outcome: coverpoint outcome {
      bins ok = {OutcomeOk};
      bins header_fail = {OutcomeHeaderFail};
      bins onu_mismatch = {OutcomeOnuMismatch};
      bins truncated = {OutcomeTruncated};
      bins lost = {OutcomeLost};
      bins missed = {OutcomeMissed};
    }
    fec_x_outcome: cross fec, outcome;
  endgroup

  // cut_by is the event's kind plus one when it ended a burst in progress, 0 otherwise
  covergroup cg_phy_event with function sample (int kind, int cut_by);
    kind: coverpoint kind {
      bins matched_start = {PhyMatchedStart};
      bins matched_lost = {PhyMatchedLost};
      bins undescribed_start = {PhyUndescribedStart};
      bins undescribed_lost = {PhyUndescribedLost};
    }
    cut_by: coverpoint cut_by {
      bins matched_start = {PhyMatchedStart + 1};
      bins matched_lost = {PhyMatchedLost + 1};
      bins undescribed_start = {PhyUndescribedStart + 1};
      bins undescribed_lost = {PhyUndescribedLost + 1};
    }
  endgroup

  // extra is the count of descriptors beyond desc_depth
  covergroup cg_long_burst with function sample (int extra, int order, bit lost);
    extra: coverpoint extra {
      bins one = {1};
      bins within_depth = {[2 : TbConfig.desc_depth]};
      bins beyond_depth = {[TbConfig.desc_depth + 1 : $]};
    }
    event_order: coverpoint order {
      bins before_drop = {LongEventBeforeDrop};
      bins before_last = {LongEventBeforeLast};
      bins after_last = {LongEventAfterLast};
    }
    event_kind: coverpoint lost {bins start = {0}; bins lost = {1};}
  endgroup

  covergroup cg_hec with function sample (bit xgem, int flips, int corrected);
    width: coverpoint xgem {bins fs = {0}; bins xgem = {1};}
    flips: coverpoint flips {bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3};}
    decoded: coverpoint corrected {
      bins failed = {-1}; bins clean = {0}; bins one = {1}; bins two = {2};
    }
    width_x_flips: cross width, flips;
  endgroup

  covergroup cg_xgem_frame with function sample (bit idle, int spans, bit failed, bit cut);
    kind: coverpoint idle {bins user = {0}; bins idle = {1};}
    codewords: coverpoint spans {bins one = {1}; bins several = {2};}
    failed_codeword: coverpoint failed {bins clean = {0}; bins touched = {1};}
    ending: coverpoint cut {bins whole = {0}; bins cut = {1};}
  endgroup

  covergroup cg_ploam with function sample (int fate, int stalled);
    fate: coverpoint fate {
      bins stored = {PloamStored};
      bins dropped_full = {PloamDroppedFull};
      bins dropped_cut = {PloamDroppedCut};
    }
    backpressure: coverpoint stalled {bins none = {0}; bins stalled = {[1 : $]};}
  endgroup

  covergroup cg_line_gap with function sample (int gap, int run);
    gap: coverpoint gap {
      bins minimum = {MinStartGap}; bins near = {[MinStartGap + 1 : 12]}; bins wide = {[13 : $]};
    }
    minimum_run: coverpoint run {
      bins single = {1}; bins short_run = {[2 : 15]}; bins long_run = {[16 : $]};
    }
  endgroup

  covergroup cg_reset with function sample (int phase);
    phase: coverpoint phase {
      bins idle = {ResetIdle}; bins draining = {ResetDraining}; bins receiving = {ResetReceiving};
    }
  endgroup

  cg_codeword      codeword_cover = new();
  cg_last_codeword last_codeword_cover = new();
  cg_burst         burst_cover = new();
  cg_phy_event     phy_event_cover = new();
  cg_long_burst    long_burst_cover = new();
  cg_hec           hec_cover = new();
  cg_xgem_frame    xgem_frame_cover = new();
  cg_ploam         ploam_cover = new();
  cg_line_gap      line_gap_cover = new();
  cg_reset         reset_cover = new();

  function automatic void sample_cover();
    while (env.cover_codewords.size() > 0) begin
      cover_codeword_t codeword = env.cover_codewords.pop_front();
      codeword_cover.sample(codeword.errors, codeword.region);
    end
    while (env.cover_last_codewords.size() > 0)
    last_codeword_cover.sample(env.cover_last_codewords.pop_front());
    while (env.cover_bursts.size() > 0) begin
      seen_burst_t burst = env.cover_bursts.pop_front();
      burst_cover.sample(burst.fec, int'(burst.outcome));
    end
    while (env.cover_events.size() > 0) begin
      seen_event_t phy_event = env.cover_events.pop_front();
      phy_event_cover.sample(int'(phy_event.kind), phy_event.cut ? int'(phy_event.kind) + 1 : 0);
    end
    while (env.cover_long_bursts.size() > 0) begin
      seen_long_t burst = env.cover_long_bursts.pop_front();
      long_burst_cover.sample(burst.extra, int'(burst.order), burst.lost);
    end
    while (env.cover_headers.size() > 0) begin
      cover_header_t header = env.cover_headers.pop_front();
      hec_cover.sample(header.xgem, header.flips, header.corrected);
    end
    while (env.cover_frames.size() > 0) begin
      seen_frame_t frame = env.cover_frames.pop_front();
      xgem_frame_cover.sample(frame.idle, frame.spans, frame.failed, frame.cut);
    end
    while (env.cover_ploams.size() > 0) begin
      cover_ploam_t message = env.cover_ploams.pop_front();
      ploam_cover.sample(int'(message.fate), message.stalled);
    end
    while (env.cover_gaps.size() > 0) begin
      cover_gap_t start = env.cover_gaps.pop_front();
      line_gap_cover.sample(start.gap, start.run);
    end
    while (env.cover_resets.size() > 0) reset_cover.sample(int'(env.cover_resets.pop_front()));
  endfunction

  always @(posedge clk) begin
    elapsed_cycles++;
    if (env != null) begin
      env.sample();
      sample_cover();
    end
    if (elapsed_cycles > watchdog_cycles) begin
      $error("watchdog: %0d cycles without the end of the test", watchdog_cycles);
      $finish;
    end
  end

  // Delay buffer high-water marks, the only internal signals the tests read
  function automatic int buffer_high_water();
    return int'(dut.u_buf.occupancy_high);
  endfunction

  // Most codeword records the delay buffer has held since reset
  function automatic int record_high_water();
    return int'(dut.u_buf.entry_high);
  endfunction

  `include "olv_usrx_tests.svh"

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "clean_fec";
    if (!$value$plusargs("max_cycles=%d", watchdog_cycles)) watchdog_cycles = DefaultWatchdog;
    // Reset falls after time zero so that a random start state sees its edge
    vif.rst_n = 1;
    vif.pl_ready = 1;
    #100ps vif.rst_n = 0;
    env = new(vif, TbConfig, name);
    env.idle_inputs();
    fork
      env.drive_ready();
    join_none
    env.reset();
    run_test(name);
    env.finish();
    $finish;
  end

  // Status records against the descriptors taken, by number. At most desc_depth descriptors wait
  // in the receiver and a few more records are on their way out, so the ring has room to spare.
  localparam int unsigned TakenDepth = 2 * TbConfig.desc_depth + 8;

  logic        [AllocW-1:0] taken_alloc_id    [TakenDepth];
  logic        [FrameW-1:0] taken_frame       [TakenDepth];
  int unsigned              descriptors_taken;
  int unsigned              records_given;

  always @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      descriptors_taken <= 0;
      records_given     <= 0;
    end else begin
      if (vif.desc_valid && vif.desc_ready) begin
        taken_alloc_id[descriptors_taken%TakenDepth] <= vif.desc.alloc_id;
        taken_frame[descriptors_taken%TakenDepth]    <= vif.desc.frame;
        descriptors_taken                            <= descriptors_taken + 1;
      end
      if (vif.st_valid) begin
        records_given <= records_given + 1;
      end
    end
  end

  // The k-th record names the k-th descriptor taken, and none comes without one
  olv_usrx_record_order_a :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.st_valid |-> records_given != descriptors_taken &&
                   vif.st.alloc_id == taken_alloc_id[records_given % TakenDepth] &&
                   vif.st.frame == taken_frame[records_given % TakenDepth]);

  olv_usrx_record_ring_a :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   descriptors_taken - records_given <= TakenDepth);

endmodule
