// Top-level testbench of the upstream burst receiver
`timescale 1ps / 1ps

module tb;
  import olv_usrx_pkg::*;
  import olv_usrx_codec_pkg::*;
  import olv_usrx_model_pkg::*;
  import olv_usrx_env_pkg::*;

`ifdef USRX_SMALL
  localparam usrx_config_t TbConfig = '{
      num_onu: 16,
      desc_depth: 8,
      burst_depth: 2,
      token_depth: 8,
      ploam_depth: 2,
      buf_depth: 512,
      ring_depth: 4,
      counter_w: 32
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

  always @(posedge clk) begin
    elapsed_cycles++;
    if (env != null) env.sample();
    if (elapsed_cycles > watchdog_cycles) begin
      $error("watchdog: %0d cycles without the end of the test", watchdog_cycles);
      $finish;
    end
  end

  // Delay buffer high-water mark, the only internal signal the tests read
  function automatic int buffer_high_water();
    return int'(dut.u_buf.occupancy_high);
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

endmodule
