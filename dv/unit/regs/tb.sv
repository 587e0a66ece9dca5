// Register map of olv_cfg against the C header, whose constants come in through DPI-C

module tb;
  import olv_pkg::*;

  localparam int unsigned NumTcont = 16;
  localparam int unsigned NumOnu = 8;
  localparam int unsigned FrameCycles = 200;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned AddrSpace = 4096;
  localparam logic [FrameW-1:0] FirstFrame = 16'hBEE0;

  localparam olv_config_t Cfg = '{
      num_tcont: NumTcont,
      num_onu: NumOnu,
      frame_words: 38880,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: 4,
      max_rounds: 4,
      build: BuildCo
  };

  // Access kinds of the header's register list
  localparam int AccessRo = 0;
  localparam int AccessRw = 1;
  localparam int AccessWo = 2;
  localparam int AccessW1c = 3;
  localparam int AccessWc = 4;

  import "DPI-C" function int olv_hdr_has(input string name);
  import "DPI-C" function int olv_hdr(input string name);
  import "DPI-C" function int olv_hdr_regs_count();
  import "DPI-C" function string olv_hdr_reg_name(input int index);
  import "DPI-C" function int olv_hdr_reg_offset(input int index);
  import "DPI-C" function int olv_hdr_reg_reset(input int index);
  import "DPI-C" function int olv_hdr_reg_mask(input int index);
  import "DPI-C" function int olv_hdr_reg_access(input int index);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // APB
  logic                                       psel = 1'b0;
  logic                                       penable = 1'b0;
  logic                                       pwrite = 1'b0;
  logic          [           11:0]            paddr = '0;
  logic          [           31:0]            pwdata = '0;
  logic          [           31:0]            prdata;
  logic                                       pready;
  logic                                       pslverr;

  // Sequence
  phase_e                                     phase;
  logic                                       phase_start;
  logic                                       strobe;
  logic          [     FrameW-1:0]            frame;
  map_status_e                                last_map;
  logic                                       init_done;
  logic                                       drained;
  logic                                       commit_pending;
  logic                                       commit_done;

  // SRAM
  logic          [     TcReqs-1:0]            tc_valid;
  tc_req_t       [     TcReqs-1:0]            tc_req;
  logic          [     TcReqs-1:0]            tc_gnt;
  logic          [     TcReqs-1:0]            tc_rvalid;
  tc_entry_t                                  tc_rdata;
  logic          [    OnuReqs-1:0]            onu_valid;
  onu_req_t      [    OnuReqs-1:0]            onu_req;
  logic          [    OnuReqs-1:0]            onu_gnt;
  logic          [    OnuReqs-1:0]            onu_rvalid;
  onu_entry_t                                 onu_rdata;
  logic                                       csw_tc_valid;
  tc_req_t                                    csw_tc_req;
  logic                                       cmd_tc_valid;
  tc_req_t                                    cmd_tc_req;
  logic                                       csw_onu_valid;
  onu_req_t                                   csw_onu_req;
  logic                                       cmd_onu_valid;
  onu_req_t                                   cmd_onu_req;

  // Other ports
  sched_t                                     sched;
  logic          [MaxProfiles-1:0][WordW-1:0] overhead;
  logic          [       OnuW-1:0]            sw_ploam_onu = '0;
  logic                                       sw_ploam_pending;
  logic                                       pk_ploam_charged;
  logic                                       pk_ploam_charged_fixed;
  logic                                       apb_qw_valid;
  quiet_req_t                                 apb_qw_req;
  logic                                       apb_qw_done = 1'b0;
  quiet_status_e                              apb_qw_status = QuietAccepted;
  events_t                                    events = '0;
  logic                                       map_complete = 1'b0;
  logic          [     CycleW-1:0]            done_cycle = '0;
  logic                                       quantum_valid = 1'b0;
  logic          [   QuantumW-1:0]            quantum_first = '0;
  logic          [   QuantumW-1:0]            level = '0;
  logic          [      SlotW-1:0]            resume = '0;
  logic                                       turn_open = 1'b0;
  logic                                       round_unfinished = 1'b0;
  logic                                       irq;

  olv_cfg #(
      .Config(Cfg)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .phase                 (phase),
      .phase_start           (phase_start),
      .strobe                (strobe),
      .frame                 (frame),
      .last_map              (last_map),
      .init_done             (init_done),
      .drained               (drained),
      .commit_pending        (commit_pending),
      .commit_done           (commit_done),
      .csw_tc_valid          (csw_tc_valid),
      .csw_tc_req            (csw_tc_req),
      .csw_tc_gnt            (tc_gnt[TcReqCfgSweep]),
      .csw_tc_rvalid         (tc_rvalid[TcReqCfgSweep]),
      .cmd_tc_valid          (cmd_tc_valid),
      .cmd_tc_req            (cmd_tc_req),
      .cmd_tc_gnt            (tc_gnt[TcReqCmd]),
      .cmd_tc_rvalid         (tc_rvalid[TcReqCmd]),
      .tc_rdata              (tc_rdata),
      .csw_onu_valid         (csw_onu_valid),
      .csw_onu_req           (csw_onu_req),
      .csw_onu_gnt           (onu_gnt[OnuReqCfgSweep]),
      .csw_onu_rvalid        (onu_rvalid[OnuReqCfgSweep]),
      .cmd_onu_valid         (cmd_onu_valid),
      .cmd_onu_req           (cmd_onu_req),
      .cmd_onu_gnt           (onu_gnt[OnuReqCmd]),
      .cmd_onu_rvalid        (onu_rvalid[OnuReqCmd]),
      .onu_rdata             (onu_rdata),
      .sched                 (sched),
      .overhead              (overhead),
      .sweep_tc_rvalid       (tc_rvalid[TcReqSweep]),
      .sweep_onu_addr        (onu_req[OnuReqSweep].onu),
      .sweep_onu_rvalid      (onu_rvalid[OnuReqSweep]),
      .sw_ploam_onu          (sw_ploam_onu),
      .sw_ploam_pending      (sw_ploam_pending),
      .sw_ploam_charge       (1'b0),
      .sw_ploam_fixed        (1'b0),
      .pk_ploam_onu          ('0),
      .pk_ploam_charged      (pk_ploam_charged),
      .pk_ploam_charged_fixed(pk_ploam_charged_fixed),
      .apb_qw_valid          (apb_qw_valid),
      .apb_qw_req            (apb_qw_req),
      .apb_qw_done           (apb_qw_done),
      .apb_qw_status         (apb_qw_status),
      .events_rpt            ('0),
      .events_hint           ('0),
      .events_sweep          ('0),
      .events_pk             (events),
      .events_emit           ('0),
      .map_complete          (map_complete),
      .done_cycle            (done_cycle),
      .quantum_valid         (quantum_valid),
      .quantum_first         (quantum_first),
      .level                 (level),
      .resume                (resume),
      .turn_open             (turn_open),
      .round_unfinished      (round_unfinished),
      .irq                   (irq)
  );

  olv_mem #(
      .Config(Cfg)
  ) u_mem (
      .clk       (clk),
      .rst_n     (rst_n),
      .tc_valid  (tc_valid),
      .tc_req    (tc_req),
      .tc_gnt    (tc_gnt),
      .tc_rvalid (tc_rvalid),
      .tc_rdata  (tc_rdata),
      .onu_valid (onu_valid),
      .onu_req   (onu_req),
      .onu_gnt   (onu_gnt),
      .onu_rvalid(onu_rvalid),
      .onu_rdata (onu_rdata)
  );

  always_comb begin
    tc_valid = '0;
    tc_req = '0;
    tc_valid[TcReqCfgSweep] = csw_tc_valid;
    tc_req[TcReqCfgSweep] = csw_tc_req;
    tc_valid[TcReqCmd] = cmd_tc_valid;
    tc_req[TcReqCmd] = cmd_tc_req;
    onu_valid = '0;
    onu_req = '0;
    onu_valid[OnuReqCfgSweep] = csw_onu_valid;
    onu_req[OnuReqCfgSweep] = csw_onu_req;
    onu_valid[OnuReqCmd] = cmd_onu_valid;
    onu_req[OnuReqCmd] = cmd_onu_req;
  end

  // A short frame with drain, commit and nothing else
  int unsigned cyc_in_frame = 0;
  int unsigned strobes = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_in_frame <= 0;
      phase        <= PhInit;
      phase_start  <= 1'b1;
      strobe       <= 1'b0;
      frame        <= '0;
      last_map     <= MapNone;
    end else begin
      cyc_in_frame <= (cyc_in_frame == FrameCycles - 1) ? 0 : cyc_in_frame + 1;
      phase_start  <= 1'b0;
      strobe       <= 1'b0;
      if (cyc_in_frame == 0 && init_done) begin
        strobe      <= 1'b1;
        frame       <= FirstFrame + FrameW'(strobes);
        last_map    <= map_status_e'(strobes % 3);
        phase       <= PhDrain;
        phase_start <= 1'b1;
        strobes++;
      end else if (phase == PhInit && init_done) begin
        phase       <= PhIdle;
        phase_start <= 1'b1;
      end else if (phase == PhDrain && !phase_start && drained) begin
        phase       <= commit_pending ? PhCommit : PhDone;
        phase_start <= 1'b1;
      end else if (phase == PhCommit && commit_done) begin
        phase       <= PhDone;
        phase_start <= 1'b1;
      end
    end
  end

  int unsigned errors = 0;

  task automatic fail(input string text);
    errors++;
    $error("%0t: %s", $time, text);
  endtask

  // Header constants by name; a missing one fails
  function automatic logic [31:0] hdr(input string name);
    if (olv_hdr_has(name) == 0) begin
      errors++;
      $error("header has no %s", name);
      return '0;
    end
    return olv_hdr(name);
  endfunction

  // A value placed into, or taken out of, a field named by its prefix
  function automatic logic [31:0] put(input string field, input logic [31:0] value);
    return (value << hdr({field, "_SHIFT"})) & hdr({field, "_MASK"});
  endfunction

  function automatic logic [31:0] get(input string field, input logic [31:0] word);
    return (word & hdr({field, "_MASK"})) >> hdr({field, "_SHIFT"});
  endfunction

  function automatic logic [11:0] reg_array(input string base, input int unsigned index);
    return 12'(hdr(base) + 4 * index);
  endfunction

  task automatic tick(input int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit error);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    tick();
    penable = 1'b1;
    @(negedge clk);
    rdata = prdata;
    error = pslverr;
    if (pready !== 1'b1) fail($sformatf("pready low at 0x%03x", addr));
    tick();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, rdata, error);
    if (error !== expect_error) begin
      fail($sformatf("write 0x%03x: pslverr %0d, expected %0d", addr, error, expect_error));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, '0, data, error);
    if (error) fail($sformatf("read 0x%03x: pslverr", addr));
  endtask

  task automatic expect_field(input string reg_name, input logic [11:0] addr, input string field,
                              input logic [31:0] value);
    logic [31:0] data;
    read_reg(addr, data);
    if (get(field, data) !== value) begin
      fail($sformatf(
           "%s field %s is 0x%0x, expected 0x%0x (word 0x%08x)",
           reg_name,
           field,
           get(
               field, data
           ),
           value,
           data
           ));
    end
  endtask

  task automatic command(input string op, input logic [31:0] arg0, input logic [31:0] arg1 = '0,
                         input logic [31:0] arg2 = '0, input logic [31:0] arg3 = '0);
    write_reg(hdr("OLV_REG_CMD_ARG0"), arg0);
    write_reg(hdr("OLV_REG_CMD_ARG1"), arg1);
    write_reg(hdr("OLV_REG_CMD_ARG2"), arg2);
    write_reg(hdr("OLV_REG_CMD_ARG3"), arg3);
    write_reg(hdr("OLV_REG_CMD_OP"), put("OLV_CMD_OP", hdr(op)));
  endtask

  // Waits until the queue is empty, then checks the latest result
  task automatic settle(input string op, input string result, input int unsigned count);
    logic [31:0] data;
    int unsigned waited;
    waited = 0;
    read_reg(hdr("OLV_REG_STATUS"), data);
    while (get(
        "OLV_STATUS_QUEUE", data
    ) != 0 && waited < 4 * FrameCycles) begin
      tick(4);
      waited += 6;
      read_reg(hdr("OLV_REG_STATUS"), data);
    end
    expect_field("CMD_RESULT", hdr("OLV_REG_CMD_RESULT"), "OLV_CMD_RESULT_CODE", hdr(result));
    expect_field(op, hdr("OLV_REG_CMD_RESULT"), "OLV_CMD_RESULT_COUNT", count);
  endtask

  task automatic wait_strobe();
    @(posedge strobe);
    tick();
  endtask

  // Every header register answers, every other address is refused
  task automatic check_map();
    int unsigned regs;
    logic [31:0] data;
    bit error;
    bit listed[AddrSpace/4];
    regs = olv_hdr_regs_count();
    for (int unsigned word = 0; word < AddrSpace / 4; word++) listed[word] = 0;
    for (int index = 0; index < regs; index++) begin
      int unsigned offset;
      offset = olv_hdr_reg_offset(index);
      if (offset % 4 != 0 || offset >= AddrSpace) begin
        fail($sformatf("%s at 0x%0x", olv_hdr_reg_name(index), offset));
      end else if (listed[offset/4]) begin
        fail($sformatf("%s shares 0x%03x with another register", olv_hdr_reg_name(index), offset));
      end else begin
        listed[offset/4] = 1;
      end
      apb(1'b0, 12'(offset), '0, data, error);
      if (error) fail($sformatf("%s at 0x%03x: pslverr", olv_hdr_reg_name(index), offset));
      if ((data & olv_hdr_reg_mask(
              index
          )) !== (olv_hdr_reg_reset(
              index
          ) & olv_hdr_reg_mask(
              index
          ))) begin
        fail($sformatf(
             "%s at 0x%03x reads 0x%08x, header reset value 0x%08x",
             olv_hdr_reg_name(
                 index
             ),
             offset,
             data,
             olv_hdr_reg_reset(
                 index
             )
             ));
      end
    end
    for (int unsigned word = 0; word < AddrSpace / 4; word++) begin
      apb(1'b0, 12'(4 * word), '0, data, error);
      if (error === listed[word]) begin
        fail($sformatf(
             "address 0x%03x: pslverr %0d, header lists it %0d", 4 * word, error, listed[word]));
      end
    end
  endtask

  // Distinct values in every read-write register, then every register read back
  task automatic check_aliasing();
    int unsigned regs;
    logic [31:0] pattern[$];
    logic [31:0] data;
    logic [31:0] enable_mask;
    regs = olv_hdr_regs_count();
    enable_mask = (32'(1) << hdr("OLV_NUM_EVENTS")) - 1;
    for (int index = 0; index < regs; index++) begin
      logic [31:0] value;
      value = 32'h1357_9BDF ^ (32'(index) * 32'h0101_0101);
      if (olv_hdr_reg_offset(index) == hdr("OLV_REG_IRQ_ENABLE")) value &= enable_mask;
      pattern.push_back(value);
      if (olv_hdr_reg_access(index) == AccessRw) write_reg(12'(olv_hdr_reg_offset(index)), value);
    end
    for (int index = 0; index < regs; index++) begin
      logic [31:0] expected;

      // FRAME moves with every strobe
      if (olv_hdr_reg_offset(index) == hdr("OLV_REG_FRAME")) continue;
      expected = (olv_hdr_reg_access(index) == AccessRw) ? pattern[index] :
          olv_hdr_reg_reset(index);
      read_reg(12'(olv_hdr_reg_offset(index)), data);
      if ((data & olv_hdr_reg_mask(index)) !== (expected & olv_hdr_reg_mask(index))) begin
        fail($sformatf("%s reads 0x%08x, expected 0x%08x", olv_hdr_reg_name(index), data, expected
             ));
      end
    end
    write_reg(hdr("OLV_REG_IRQ_ENABLE"), '0);
  endtask

  task automatic check_commands();
    logic [31:0] tcont;
    logic [31:0] data;
    int unsigned count;
    count = 0;

    // Tables and parameters, committed
    tcont = put("OLV_TCONT_ALLOC", 14'h1234) | put("OLV_TCONT_ONU", 3) |
        put("OLV_TCONT_SRC", hdr("OLV_SRC_MONITOR")) | put("OLV_TCONT_HINT_EN", 1);
    command("OLV_OP_TCONT_SET", tcont, put("OLV_RATE", 24'h000180), put("OLV_RATE", 24'h002345),
            put("OLV_TCONT_MAX", 300) | put("OLV_TCONT_WEIGHT", 77));
    command("OLV_OP_ONU_SET", put("OLV_ONU", 3) | put("OLV_ONU_PROFILE", 2) | put(
            "OLV_ONU_ACTIVE", 1));
    command("OLV_OP_PARAM_SET", put("OLV_PARAM", hdr("OLV_PARAM_MIN_GRANT")), 100);
    command("OLV_OP_PARAM_SET", put("OLV_PARAM", hdr("OLV_PARAM_POLL_INTERVAL")), 9);
    command("OLV_OP_PARAM_SET", put("OLV_PARAM", hdr("OLV_PARAM_DEADLINE")), 30000);
    command("OLV_OP_PROFILE_SET", put("OLV_PROFILE", 2), put("OLV_OVERHEAD", 55));
    count += 6;
    settle("table commands", "OLV_RESULT_OK", count);
    command("OLV_OP_COMMIT", '0);
    count++;
    expect_field("STATUS", hdr("OLV_REG_STATUS"), "OLV_STATUS_QUEUE", 1);
    expect_field("STATUS", hdr("OLV_REG_STATUS"), "OLV_STATUS_COMMIT_QUEUED", 1);
    wait_strobe();
    settle("COMMIT", "OLV_RESULT_OK", count);
    expect_field("STATUS", hdr("OLV_REG_STATUS"), "OLV_STATUS_COMMIT_QUEUED", 0);
    expect_field("LIVE_PARAM", hdr("OLV_REG_LIVE_PARAM"), "OLV_LIVE_MIN_GRANT", 100);
    expect_field("LIVE_PARAM", hdr("OLV_REG_LIVE_PARAM"), "OLV_LIVE_POLL_INTERVAL", 9);
    expect_field("LIVE_DEADLINE", hdr("OLV_REG_LIVE_DEADLINE"), "OLV_LIVE_DEADLINE", 30000);
    expect_field("LIVE_OVERHEAD2", reg_array("OLV_REG_LIVE_OVERHEAD0", 2), "OLV_LIVE_OVERHEAD", 55);

    // Queued reads
    command("OLV_OP_READ_TCONT", put("OLV_TCONT_ALLOC", 14'h1234));
    count++;
    settle("READ_TCONT", "OLV_RESULT_OK", count);
    expect_field("STATUS", hdr("OLV_REG_STATUS"), "OLV_STATUS_READ_DONE", 1);
    expect_field("STATUS", hdr("OLV_REG_STATUS"), "OLV_STATUS_READ_FOUND", 1);
    for (int unsigned copy = 0; copy < 2; copy++) begin
      int unsigned base;
      base = copy ? hdr("OLV_RD_LIVE_CONF") : hdr("OLV_RD_SHADOW_CONF");
      read_reg(reg_array("OLV_REG_RD_DATA0", base), data);
      if ((data & ~hdr("OLV_RD_VALID_MASK")) !== tcont || get("OLV_RD_VALID", data) !== 1) begin
        fail($sformatf("RD_DATA%0d 0x%08x, expected 0x%08x with valid", base, data, tcont));
      end
      expect_field("RD_DATA rate", reg_array("OLV_REG_RD_DATA0", base + 1), "OLV_RATE", 24'h000180);
      expect_field("RD_DATA rate", reg_array("OLV_REG_RD_DATA0", base + 2), "OLV_RATE", 24'h002345);
      expect_field("RD_DATA max", reg_array("OLV_REG_RD_DATA0", base + 3), "OLV_TCONT_MAX", 300);
      expect_field("RD_DATA weight", reg_array("OLV_REG_RD_DATA0", base + 3), "OLV_TCONT_WEIGHT",
                   77);
    end
    expect_field("RD_DATA demand", reg_array("OLV_REG_RD_DATA0", hdr("OLV_RD_STATE")),
                 "OLV_RD_DEMAND", 0);
    expect_field("RD_DATA deficit", reg_array("OLV_REG_RD_DATA0", hdr("OLV_RD_DEFICIT")),
                 "OLV_RD_DEFICIT", 0);
    command("OLV_OP_READ_ONU", put("OLV_ONU", 3));
    count++;
    settle("READ_ONU", "OLV_RESULT_OK", count);
    expect_field("READ_ONU", hdr("OLV_REG_RD_DATA0"), "OLV_RD_ONU_SHADOW_ACTIVE", 1);
    expect_field("READ_ONU", hdr("OLV_REG_RD_DATA0"), "OLV_RD_ONU_SHADOW_PROFILE", 2);
    expect_field("READ_ONU", hdr("OLV_REG_RD_DATA0"), "OLV_RD_ONU_LIVE_ACTIVE", 1);
    expect_field("READ_ONU", hdr("OLV_REG_RD_DATA0"), "OLV_RD_ONU_LIVE_PROFILE", 2);

    // Refused commands count and raise their interrupt bit
    command("OLV_OP_TCONT_SET", put("OLV_TCONT_ALLOC", 14'h1234 + NumTcont), '0, '0, put(
            "OLV_TCONT_MAX", 1));
    count++;
    settle("TCONT_SET", "OLV_RESULT_SLOT_BUSY", count);
    command("OLV_OP_TCONT_DEL", put("OLV_TCONT_ALLOC", 14'h1235));
    count++;
    settle("TCONT_DEL", "OLV_RESULT_NOT_FOUND", count);
    command("OLV_OP_PARAM_SET", put("OLV_PARAM", 3), 1);
    count++;
    settle("PARAM_SET", "OLV_RESULT_BAD_ARG", count);
    expect_field("CMD_REFUSED", reg_array("OLV_REG_COUNTER0", hdr("OLV_EV_CMD_REFUSED")),
                 "OLV_COUNTER", 3);
    read_reg(hdr("OLV_REG_IRQ_STATUS"), data);
    if (data !== (32'(1) << hdr("OLV_EV_CMD_REFUSED"))) fail($sformatf("IRQ_STATUS 0x%08x", data));
    write_reg(hdr("OLV_REG_IRQ_STATUS"), 32'(1) << hdr("OLV_EV_CMD_REFUSED"));
  endtask

  task automatic check_requests();
    logic [31:0] data;

    // Quiet window
    write_reg(hdr("OLV_REG_QUIET_REQ"), put("OLV_QUIET_OFFSET", 5) | put("OLV_QUIET_WORDS", 16'h1234
              ));
    if (apb_qw_req.offset !== 4'd5 || apb_qw_req.words !== 16'h1234) begin
      fail($sformatf("quiet request %p", apb_qw_req));
    end
    expect_field("STATUS", hdr("OLV_REG_STATUS"), "OLV_STATUS_QUIET_BUSY", 1);
    expect_field("QUIET_RESULT", hdr("OLV_REG_QUIET_RESULT"), "OLV_QUIET_BUSY", 1);
    apb_qw_done   = 1'b1;
    apb_qw_status = quiet_status_e'(hdr("OLV_QUIET_TABLE_FULL"));
    tick();
    apb_qw_done = 1'b0;
    expect_field("QUIET_RESULT", hdr("OLV_REG_QUIET_RESULT"), "OLV_QUIET_BUSY", 0);
    expect_field("QUIET_RESULT", hdr("OLV_REG_QUIET_RESULT"), "OLV_QUIET_STATUS", 2);

    // PLOAMu request
    write_reg(hdr("OLV_REG_PLOAM_REQ"), put("OLV_PLOAM_ONU", 200), 1'b1);
    write_reg(hdr("OLV_REG_PLOAM_REQ"), put("OLV_PLOAM_ONU", 6));
    wait_strobe();
    sw_ploam_onu = 8'd6;
    #1;
    if (sw_ploam_pending !== 1'b1) fail("PLOAM_REQ for ONU 6 not pending after the strobe");

    // Frame and outcome, set by the sequencer at the latest strobe
    expect_field("FRAME", hdr("OLV_REG_FRAME"), "OLV_FRAME_NUMBER", FirstFrame + strobes - 1);
    expect_field("FRAME", hdr("OLV_REG_FRAME"), "OLV_FRAME_OUTCOME", (strobes - 1) % 3);

    // Readbacks
    resume = 10'h2AB;
    expect_field("RESUME", hdr("OLV_REG_RESUME"), "OLV_RESUME", 10'h2AB);
    expect_field("RESUME", hdr("OLV_REG_RESUME"), "OLV_RESUME_OPEN", 0);
    turn_open = 1'b1;
    expect_field("RESUME", hdr("OLV_REG_RESUME"), "OLV_RESUME_OPEN", 1);
    turn_open = 1'b0;
    expect_field("RESUME", hdr("OLV_REG_RESUME"), "OLV_RESUME_UNFINISHED", 0);
    round_unfinished = 1'b1;
    expect_field("RESUME", hdr("OLV_REG_RESUME"), "OLV_RESUME_UNFINISHED", 1);
    expect_field("RESUME", hdr("OLV_REG_RESUME"), "OLV_RESUME_OPEN", 0);
    round_unfinished = 1'b0;
    quantum_first = 24'hA5_4321;
    quantum_valid = 1'b1;
    tick();
    quantum_valid = 1'b0;
    quantum_first = 24'd7;
    expect_field("QUANTUM", hdr("OLV_REG_QUANTUM"), "OLV_QUANTUM", 24'hA5_4321);
    level = 24'hC3_0F5A;
    expect_field("LEVEL", hdr("OLV_REG_LEVEL"), "OLV_LEVEL", 24'hC3_0F5A);
    level = 24'h00_0001;
    expect_field("LEVEL", hdr("OLV_REG_LEVEL"), "OLV_LEVEL", 1);
    done_cycle   = 16'd1234;
    map_complete = 1'b1;
    tick();
    done_cycle = 16'd999;
    tick();
    map_complete = 1'b0;
    expect_field("MAP_CYCLES", hdr("OLV_REG_MAP_CYCLES"), "OLV_MAP_CYCLES_LAST", 999);
    expect_field("MAP_CYCLES", hdr("OLV_REG_MAP_CYCLES"), "OLV_MAP_CYCLES_HIGH", 1234);
    write_reg(hdr("OLV_REG_MAP_CYCLES"), '1);
    expect_field("MAP_CYCLES", hdr("OLV_REG_MAP_CYCLES"), "OLV_MAP_CYCLES_HIGH", 0);
    read_reg(hdr("OLV_REG_ID"), data);
    if (get("OLV_ID_CO", data) !== 1) fail("ID does not show the co build");
  endtask

  // Each event pulsed a different number of times, found at its header counter and bit
  task automatic check_events();
    string names[11] = '{
        "OLV_EV_DROP_CRC",
        "OLV_EV_DROP_UNPROV",
        "OLV_EV_DROP_NOT_REPORT",
        "OLV_EV_DROP_LATE",
        "OLV_EV_HINT_REJECT",
        "OLV_EV_HINT_DROP",
        "OLV_EV_QUIET_REJECT",
        "OLV_EV_SHORTFALL",
        "OLV_EV_DEADLINE_MISS",
        "OLV_EV_FALLBACK",
        "OLV_EV_MAP_LOST"
    };
    logic [31:0] data;
    logic [31:0] sticky;
    sticky = '0;
    for (int unsigned index = 0; index < 11; index++) begin
      repeat (index + 1) begin
        events = '0;
        unique case (index)
          0: events.drop_crc = 1'b1;
          1: events.drop_unprov = 1'b1;
          2: events.drop_not_report = 1'b1;
          3: events.drop_late = 1'b1;
          4: events.hint_reject = 1'b1;
          5: events.hint_drop = 1'b1;
          6: events.quiet_reject = 1'b1;
          7: events.shortfall = 1'b1;
          8: events.deadline_miss = 1'b1;
          9: events.fallback = 1'b1;
          default: events.map_lost = 1'b1;
        endcase
        tick();
      end
      events = '0;
      sticky |= 32'(1) << hdr(names[index]);
    end
    for (int unsigned index = 0; index < 11; index++) begin
      expect_field(names[index], reg_array("OLV_REG_COUNTER0", hdr(names[index])), "OLV_COUNTER",
                   index + 1);
    end
    read_reg(hdr("OLV_REG_IRQ_STATUS"), data);
    if (data !== sticky) fail($sformatf("IRQ_STATUS 0x%08x, expected 0x%08x", data, sticky));
    write_reg(hdr("OLV_REG_IRQ_ENABLE"), 32'(1) << hdr("OLV_EV_MAP_LOST"));
    tick(2);
    if (irq !== 1'b1) fail("irq low with MAP_LOST enabled and set");
    write_reg(hdr("OLV_REG_IRQ_STATUS"), 32'(1) << hdr("OLV_EV_MAP_LOST"));
    tick(2);
    if (irq !== 1'b0) fail("irq high after MAP_LOST was cleared");
    write_reg(reg_array("OLV_REG_COUNTER0", hdr("OLV_EV_HINT_DROP")), '0);
    expect_field("HINT_DROP", reg_array("OLV_REG_COUNTER0", hdr("OLV_EV_HINT_DROP")), "OLV_COUNTER",
                 0);
    expect_field("FALLBACK", reg_array("OLV_REG_COUNTER0", hdr("OLV_EV_FALLBACK")), "OLV_COUNTER",
                 10);
  endtask

  initial begin
    tick(3);
    rst_n = 1'b1;
    wait (init_done);
    tick();
    check_map();
    check_aliasing();
    check_commands();
    check_requests();
    check_events();
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "FAIL: watchdog");
  end

endmodule
