// Top-level testbench of Olivet-DBA

module tb;

  import olv_pkg::olv_config_t;
  import olv_pkg::DefaultConfig;
  import olv_pkg::BuildCo;
  import olv_regs_pkg::*;
  import olv_model_pkg::model_rec_t;
  import olv_env_pkg::*;

`ifdef OLV_TB_SMALL
  localparam olv_config_t TbConfig = '{
      num_tcont: 64,
      num_onu: 16,
      frame_words: 4000,
      num_profile: DefaultConfig.num_profile,
      cmd_depth: DefaultConfig.cmd_depth,
      hint_depth: DefaultConfig.hint_depth,
      quiet_depth: DefaultConfig.quiet_depth,
      ploam_depth: DefaultConfig.ploam_depth,
      max_rounds: DefaultConfig.max_rounds,
      build: DefaultConfig.build
  };
`else
  localparam olv_config_t TbConfig = DefaultConfig;
`endif

  localparam bit Co = (TbConfig.build == BuildCo);

  // One time unit is half a clock period
  logic clk = 1'b0;

  always #1 clk = ~clk;

  olv_dba_if dut_if (.clk(clk));

  olv_dba #(
      .Config(TbConfig)
  ) dut (
      .clk          (clk),
      .rst_n        (dut_if.rst_n),
      .psel         (dut_if.psel),
      .penable      (dut_if.penable),
      .pwrite       (dut_if.pwrite),
      .paddr        (dut_if.paddr),
      .pwdata       (dut_if.pwdata),
      .prdata       (dut_if.prdata),
      .pready       (dut_if.pready),
      .pslverr      (dut_if.pslverr),
      .fs_strobe    (dut_if.fs_strobe),
      .fs_frame     (dut_if.fs_frame),
      .st_valid     (dut_if.st_valid),
      .st_alloc_id  (dut_if.st_alloc_id),
      .st_frame     (dut_if.st_frame),
      .st_dbru      (dut_if.st_dbru),
      .st_bufocc    (dut_if.st_bufocc),
      .st_crc_fail  (dut_if.st_crc_fail),
      .st_words     (dut_if.st_words),
      .rec_valid    (dut_if.rec_valid),
      .rec_ready    (dut_if.rec_ready),
      .rec_alloc_id (dut_if.rec_alloc_id),
      .rec_start    (dut_if.rec_start),
      .rec_grant    (dut_if.rec_grant),
      .rec_dbru     (dut_if.rec_dbru),
      .rec_ploam    (dut_if.rec_ploam),
      .rec_profile  (dut_if.rec_profile),
      .map_done     (dut_if.map_done),
      .map_status   (dut_if.map_status),
      .map_count    (dut_if.map_count),
      .map_abort    (dut_if.map_abort),
      .qw_valid     (dut_if.qw_valid),
      .qw_ready     (dut_if.qw_ready),
      .qw_offset    (dut_if.qw_offset),
      .qw_words     (dut_if.qw_words),
      .qw_rsp_valid (dut_if.qw_rsp_valid),
      .qw_rsp_status(dut_if.qw_rsp_status),
      .hint_valid   (dut_if.hint_valid),
      .hint_ready   (dut_if.hint_ready),
      .hint_alloc_id(dut_if.hint_alloc_id),
      .hint_offset  (dut_if.hint_offset),
      .hint_words   (dut_if.hint_words),
      .irq          (dut_if.irq)
  );

  olv_env env;

  `include "tests_directed.svh"
  `include "tests_targets.svh"
  `include "tests_review.svh"
  `include "tests_meet.svh"
  `include "tests_stress.svh"
  `include "tests_surplus.svh"
  `include "tests_traffic.svh"
  `include "tests_defects.svh"
  `include "tests_floods.svh"
  `include "tests_reserve.svh"
  `include "tests_held.svh"
  `include "tests_absorb.svh"

  initial begin
    string name;
    bit matched;
    olv_test_cfg cfg;

    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=<name> given");
    cfg = new(TbConfig);
    env = new(dut_if, cfg);
    $display("test %s: %0d T-CONTs, %0d ONUs, %0d words per frame, %s build", name, cfg.num_tcont,
             cfg.num_onu, cfg.frame_words, Co ? "co" : "sr");

    run_directed_test(name, matched);
    if (!matched) run_target_test(name, matched);
    if (!matched) run_review_test(name, matched);
    if (!matched) run_meet_test(name, matched);
    if (!matched) run_stress_test(name, matched);
    if (!matched) run_surplus_test(name, matched);
    if (!matched) run_traffic_test(name, matched);
    if (!matched) run_defect_test(name, matched);
    if (!matched) run_flood_test(name, matched);
    if (!matched) run_reserve_test(name, matched);
    if (!matched) run_held_test(name, matched);
    if (!matched) run_absorb_test(name, matched);
    if (!matched) $fatal(1, "unknown test %s", name);

    env.finish();
    $finish;
  end

endmodule
