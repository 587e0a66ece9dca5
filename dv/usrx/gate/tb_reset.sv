// Reset from unknown state, with every control output of olv_usrx known after the release

module tb_reset;

  import olv_usrx_pkg::*;

  localparam int ResetCycles = 8;
  localparam int IdleCycles = 200;
  localparam int SettleCycles = 8;
  localparam int ExcessWords = 20;
  localparam int UndescribedWords = 10;
  localparam int ApbWaitLimit = 64;

  // Registers of the specification
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegIdlePort = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h00c;
  localparam logic [ApbAddrW-1:0] RegIrqMask = 12'h010;
  localparam logic [ApbAddrW-1:0] RegOnuSel = 12'h020;
  localparam logic [ApbAddrW-1:0] RegOnuWindow = 12'h024;
  localparam logic [ApbAddrW-1:0] RegCounter = 12'h100;
  localparam int NumOnuWindow = 4;
  localparam int NumCounters = 19;
  localparam int CounterLost = 1;
  localparam int CounterUndescribed = 4;
  localparam int CounterExcess = 5;
  localparam logic [ApbDataW-1:0] IdValue = 32'h5553_5258;
  localparam logic [ApbDataW-1:0] IrqUndescribed = 32'h08;
  localparam logic [ApbDataW-1:0] IrqLostMissed = 32'h04;

  // One time unit is half a clock period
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
  logic irq;
  logic desc_valid = 1'b0;
  logic desc_ready;
  logic [AllocW-1:0] desc_alloc_id = '0;
  logic [OnuIdW-1:0] desc_onu_id = '0;
  logic [GrantW-1:0] desc_grant = '0;
  logic desc_dbru = 1'b0;
  logic desc_ploam = 1'b0;
  logic desc_fec = 1'b0;
  logic [FrameW-1:0] desc_frame = '0;
  logic [TimeW-1:0] desc_start_time = '0;
  logic desc_last = 1'b0;
  logic phy_valid = 1'b0;
  logic [WordW-1:0] phy_data = '0;
  logic phy_start = 1'b0;
  logic phy_lost = 1'b0;
  logic [FrameW-1:0] phy_frame = '0;
  logic [TimeW-1:0] phy_start_time = '0;
  logic xg_valid;
  logic xg_sof;
  logic xg_eof;
  logic [WordW-1:0] xg_data;
  logic [ByteCountW-1:0] xg_bytes;
  logic xg_err;
  logic [PliW-1:0] xg_pli;
  logic [KeyW-1:0] xg_key_index;
  logic [PortW-1:0] xg_port_id;
  logic [OptionsW-1:0] xg_options;
  logic xg_lf;
  logic [AllocW-1:0] xg_alloc_id;
  logic [OnuIdW-1:0] xg_onu_id;
  logic st_valid;
  logic [AllocW-1:0] st_alloc_id;
  logic [FrameW-1:0] st_frame;
  logic st_dbru;
  logic [BufOccW-1:0] st_bufocc;
  logic st_crc_fail;
  logic [RxWordsW-1:0] st_words;
  logic pl_valid;
  logic pl_ready = 1'b1;
  logic [WordW-1:0] pl_data;
  logic pl_first;
  logic pl_last;
  logic [OnuIdW-1:0] pl_onu_id;
  logic pl_err;
  logic br_valid;
  logic [OnuIdW-1:0] br_onu_id;
  logic [FrameW-1:0] br_frame;
  logic [TimeW-1:0] br_start_time;
  logic [IndW-1:0] br_ind;
  logic [2:0] br_outcome;
  logic [BipW-1:0] br_bip_errors;
  logic [CountW-1:0] br_cw_count;
  logic [CountW-1:0] br_cw_corrected;
  logic [CountW-1:0] br_cw_failed;
  logic [CountW-1:0] br_symbols;
  logic [CountW-1:0] br_hec_failures;

  olv_usrx dut (.*);

  // Checks
  bit in_reset = 1'b0;
  bit checking = 1'b0;
  int unsigned checked_cycles = 0;
  int unsigned reset_cycles = 0;
  int unsigned errors = 0;
  int unsigned records_seen = 0;
  int unsigned reports_seen = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  task automatic expect_known(string name, logic [63:0] value, bit condition = 1'b1);
    if (condition && $isunknown(value)) begin
      fail($sformatf("cycle %0d after release: %s is %0h", checked_cycles, name, value));
    end
  endtask

  // Ready and every valid output are low in reset
  logic [5:0] reset_low;

  assign reset_low = {desc_ready, pready, xg_valid, st_valid, pl_valid, br_valid};

  always @(negedge clk) begin
    if (in_reset) begin
      if (reset_low !== '0) fail($sformatf("in reset: ready and valid outputs %b", reset_low));
      reset_cycles++;
    end
  end

  always @(negedge clk) begin
    if (checking) begin
      expect_known("pready", pready);
      expect_known("pslverr", pslverr);
      expect_known("irq", irq);
      expect_known("desc_ready", desc_ready);
      expect_known("xg_valid", xg_valid);
      expect_known("st_valid", st_valid);
      expect_known("pl_valid", pl_valid);
      expect_known("br_valid", br_valid);

      // Fields qualified by the strobes above
      expect_known("prdata", prdata, psel && penable && !pwrite && pready === 1'b1);
      expect_known("xg_flags", {xg_sof, xg_eof, xg_err, xg_lf, xg_bytes}, xg_valid === 1'b1);
      expect_known("xg_data", xg_data, xg_valid === 1'b1);
      expect_known("xg_header", {xg_pli, xg_key_index, xg_port_id, xg_options},
                   xg_valid === 1'b1 && xg_sof === 1'b1);
      expect_known("xg_ids", {xg_alloc_id, xg_onu_id}, xg_valid === 1'b1);
      expect_known("st_record", {st_alloc_id, st_frame, st_dbru, st_crc_fail, st_words},
                   st_valid === 1'b1);
      expect_known("st_bufocc", st_bufocc, st_valid === 1'b1 && st_dbru === 1'b1);
      expect_known("pl_data", pl_data, pl_valid === 1'b1);
      expect_known("pl_flags", {pl_first, pl_last, pl_onu_id, pl_err}, pl_valid === 1'b1);
      expect_known("br_key", {br_onu_id, br_frame, br_start_time, br_outcome}, br_valid === 1'b1);
      expect_known("br_counts", {br_cw_count, br_cw_corrected, br_cw_failed, br_symbols},
                   br_valid === 1'b1);
      expect_known("br_errors", {br_ind, br_bip_errors, br_hec_failures}, br_valid === 1'b1);

      if (st_valid === 1'b1) records_seen++;
      if (br_valid === 1'b1) reports_seen++;
      checked_cycles++;
    end
  end

  // Stimulus
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apb(bit write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata,
                     output logic [ApbDataW-1:0] rdata);
    int waited;
    @(negedge clk);
    psel   = 1'b1;
    pwrite = write;
    paddr  = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    while (pready !== 1'b1 && waited < ApbWaitLimit) begin
      @(negedge clk);
      waited++;
    end
    if (pready !== 1'b1) fail($sformatf("no pready on an access to %03h", addr));
    if (pslverr !== 1'b0) fail($sformatf("pslverr %b on an access to %03h", pslverr, addr));
    rdata = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic expect_register(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected);
    logic [ApbDataW-1:0] data;
    apb(1'b0, addr, '0, data);
    if (data !== expected)
      fail($sformatf("register %03h reads %h, expected %h", addr, data, expected));
  endtask

  task automatic expect_counter(int index, logic [ApbDataW-1:0] expected);
    expect_register(RegCounter + ApbAddrW'(4 * index), expected);
  endtask

  task automatic expect_onu_zero(int onu);
    logic [ApbDataW-1:0] unused;
    apb(1'b1, RegOnuSel, ApbDataW'(onu), unused);
    for (int field = 0; field < NumOnuWindow; field++) begin
      expect_register(RegOnuWindow + ApbAddrW'(4 * field), '0);
    end
  endtask

  task automatic line_words(int count, bit start);
    for (int word = 0; word < count; word++) begin
      phy_valid = 1'b1;
      phy_data  = $urandom();
      phy_start = start && word == 0;
      @(negedge clk);
    end
    phy_valid = 1'b0;
    phy_start = 1'b0;
  endtask

  initial begin
    int waited;

    rst_n = 1'b0;
    @(negedge clk);
    in_reset = 1'b1;
    cycles(ResetCycles);
    in_reset = 1'b0;
    rst_n = 1'b1;

    // The third rising edge after the release is the first that takes a transfer
    cycles(3);
    checking = 1'b1;
    cycles(IdleCycles);

    // Registers and counters as reset leaves them
    expect_register(RegId, IdValue);
    expect_register(RegCtrl, 32'h1);
    expect_register(RegIdlePort, 32'hffff);
    expect_register(RegIrqStatus, '0);
    expect_register(RegIrqMask, '0);
    for (int index = 0; index < NumCounters; index++) expect_counter(index, '0);
    expect_onu_zero(0);
    expect_onu_zero(UsrxDefaultConfig.num_onu - 1);

    // Words before the first start are excess, those of an undescribed start are not
    line_words(ExcessWords, 1'b0);
    cycles(1);
    phy_frame = FrameW'(3);
    phy_start_time = TimeW'(40);
    line_words(UndescribedWords, 1'b1);
    cycles(SettleCycles);
    expect_counter(CounterExcess, ApbDataW'(ExcessWords));
    expect_counter(CounterUndescribed, 32'd1);
    expect_register(RegIrqStatus, IrqUndescribed);

    // One described burst reported lost: an empty status record and a report
    waited = 0;
    while (desc_ready !== 1'b1 && waited < IdleCycles) begin
      cycles(1);
      waited++;
    end
    desc_valid = 1'b1;
    desc_alloc_id = AllocW'(1030);
    desc_onu_id = OnuIdW'(17);
    desc_grant = GrantW'(12);
    desc_dbru = 1'b1;
    desc_frame = FrameW'(5);
    desc_start_time = TimeW'(100);
    desc_last = 1'b1;
    cycles(1);
    desc_valid = 1'b0;
    cycles(SettleCycles);
    phy_lost = 1'b1;
    phy_frame = FrameW'(5);
    phy_start_time = TimeW'(100);
    cycles(1);
    phy_lost = 1'b0;
    cycles(IdleCycles);
    expect_counter(CounterLost, 32'd1);
    expect_register(RegIrqStatus, IrqUndescribed | IrqLostMissed);
    if (records_seen != 1) fail($sformatf("%0d status records, expected 1", records_seen));
    if (reports_seen != 1) fail($sformatf("%0d burst reports, expected 1", reports_seen));
    checking = 1'b0;

    $display("checked %0d cycles in reset and %0d after, %0d errors", reset_cycles, checked_cycles,
             errors);
    if (checked_cycles < IdleCycles) $error("only %0d cycles were checked", checked_cycles);
    else if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
