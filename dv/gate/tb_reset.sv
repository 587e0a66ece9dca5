// Reset from unknown state, with every control output of olv_dba known after the release

module tb_reset;

  import olv_pkg::*;
  import olv_regs_pkg::*;

  localparam int ResetCycles = 8;
  localparam int SettleCycles = 4;
  localparam int IdleCycles = 300;
  localparam int InitLimit = 4 * DefaultConfig.num_tcont + 200;
  localparam int PollGap = 16;

  // One time unit is half a clock period, as in the top-level testbench
  logic clk = 1'b0;

  always #1 clk = ~clk;

  // High at time zero, so that the first reset is a falling edge
  logic rst_n = 1'b1;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic fs_strobe = 1'b0;
  logic [FrameW-1:0] fs_frame = '0;
  logic st_valid = 1'b0;
  logic [AllocW-1:0] st_alloc_id = '0;
  logic [FrameW-1:0] st_frame = '0;
  logic st_dbru = 1'b0;
  logic [BufOccW-1:0] st_bufocc = '0;
  logic st_crc_fail = 1'b0;
  logic [WordW-1:0] st_words = '0;
  logic rec_valid;
  logic rec_ready = 1'b1;
  logic [AllocW-1:0] rec_alloc_id;
  logic [WordW-1:0] rec_start;
  logic [WordW-1:0] rec_grant;
  logic rec_dbru;
  logic rec_ploam;
  logic [ProfileW-1:0] rec_profile;
  logic map_done;
  logic [1:0] map_status;
  logic [CountW-1:0] map_count;
  logic map_abort;
  logic qw_valid = 1'b0;
  logic qw_ready;
  logic [3:0] qw_offset = '0;
  logic [WordW-1:0] qw_words = '0;
  logic qw_rsp_valid;
  logic [1:0] qw_rsp_status;
  logic hint_valid = 1'b0;
  logic hint_ready;
  logic [AllocW-1:0] hint_alloc_id = '0;
  logic [2:0] hint_offset = '0;
  logic [WordW-1:0] hint_words = '0;
  logic irq;

  olv_dba dut (.*);

  // Checks
  bit checking = 1'b0;
  int unsigned checked_cycles = 0;
  int unsigned errors = 0;
  int unsigned maps_seen = 0;

  task automatic expect_known(string name, logic [63:0] value, bit condition = 1'b1);
    if (condition && $isunknown(value)) begin
      errors++;
      if (errors <= 20) $error("cycle %0d after release: %s is %0h", checked_cycles, name, value);
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      expect_known("pready", pready);
      expect_known("pslverr", pslverr);
      expect_known("rec_valid", rec_valid);
      expect_known("map_done", map_done);
      expect_known("map_abort", map_abort);
      expect_known("qw_ready", qw_ready);
      expect_known("qw_rsp_valid", qw_rsp_valid);
      expect_known("hint_ready", hint_ready);
      expect_known("irq", irq);

      // Fields qualified by the strobes above
      expect_known("prdata", prdata, pready === 1'b1 && !pwrite);
      expect_known("map_status", map_status, map_done === 1'b1);
      expect_known("map_count", map_count, map_done === 1'b1);
      expect_known("qw_rsp_status", qw_rsp_status, qw_rsp_valid === 1'b1);
      expect_known("rec_alloc_id", rec_alloc_id, rec_valid === 1'b1);
      expect_known("rec_start", rec_start, rec_valid === 1'b1);
      expect_known("rec_grant", rec_grant, rec_valid === 1'b1);
      expect_known("rec_flags", {rec_dbru, rec_ploam, rec_profile}, rec_valid === 1'b1);

      if (map_done === 1'b1 || map_abort === 1'b1) maps_seen++;
      checked_cycles++;
    end
  end

  // Stimulus
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apb_read(int unsigned addr, output logic [ApbDataW-1:0] data);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = ApbAddrW'(addr);
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < 64);
    data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic frame_start(logic [FrameW-1:0] number);
    @(negedge clk);
    fs_strobe = 1'b1;
    fs_frame = number;
    @(negedge clk);
    fs_strobe = 1'b0;
  endtask

  initial begin
    logic [ApbDataW-1:0] status;
    int waited;

    rst_n = 1'b0;
    cycles(ResetCycles);
    rst_n = 1'b1;
    cycles(SettleCycles);
    checking = 1'b1;

    // Idle after reset, then poll STATUS until the initialization sweep ends
    cycles(IdleCycles);
    waited = 0;
    do begin
      apb_read(RegStatus, status);
      cycles(PollGap);
      waited += PollGap + 3;
    end while (status[StatusInitDone] !== 1'b1 && waited < InitLimit);
    if (status[StatusInitDone] !== 1'b1) begin
      errors++;
      $error("STATUS never showed initialization done (last read %h)", status);
    end

    // Two frame starts, so that one empty map is computed and closed
    frame_start(FrameW'(1));
    cycles(DefaultConfig.frame_words - 1);
    frame_start(FrameW'(2));
    cycles(IdleCycles);
    checking = 1'b0;

    $display("checked %0d cycles after reset, %0d map ends, %0d errors", checked_cycles,
             maps_seen, errors);
    if (checked_cycles < IdleCycles) $error("only %0d cycles were checked", checked_cycles);
    else if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
