// Unit test of the receiver's control unit against a model of its registers

module tb;
  import olv_usrx_pkg::*;

  localparam int unsigned NumDuts = 2;
  localparam int unsigned NumCounters = 20;
  localparam int unsigned NumFields = 4;
  localparam int unsigned HistoryDepth = 8;
  localparam int unsigned MaxOnu = 1024;
  localparam int unsigned WaitLimit = 64;
  localparam longint unsigned CycleLimit = 2_000_000;

  localparam usrx_config_t SmallConfig = '{
      num_onu: 6,
      desc_depth: 4,
      burst_depth: 2,
      token_depth: 4,
      ploam_depth: 2,
      buf_depth: 128,
      ring_depth: 2,
      counter_w: 8
  };
  localparam usrx_config_t FullConfig = UsrxDefaultConfig;

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegIdlePort = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqMask = 12'h010;
  localparam logic [11:0] RegOnuSel = 12'h020;
  localparam logic [11:0] RegWindow = 12'h024;
  localparam logic [11:0] RegCounter = 12'h100;
  localparam logic [31:0] IdValue = 32'h5553_5258;
  localparam logic [31:0] SelClear = 32'h0001_0000;

  // Global counter indexes
  localparam int unsigned Bursts = 0;
  localparam int unsigned Lost = 1;
  localparam int unsigned Missed = 2;
  localparam int unsigned Truncated = 3;
  localparam int unsigned Undescribed = 4;
  localparam int unsigned Excess = 5;
  localparam int unsigned Codewords = 6;
  localparam int unsigned CwCorrected = 7;
  localparam int unsigned Symbols = 8;
  localparam int unsigned CwFailed = 9;
  localparam int unsigned HeaderErrors = 10;
  localparam int unsigned BipErrors = 11;
  localparam int unsigned XgemFrames = 12;
  localparam int unsigned HecCorrected = 13;
  localparam int unsigned HecFailed = 14;
  localparam int unsigned Delineation = 15;
  localparam int unsigned PloamReceived = 16;
  localparam int unsigned PloamDropped = 17;
  localparam int unsigned CrcFailures = 18;
  localparam int unsigned LongBursts = 19;

  localparam int unsigned OnuCount[NumDuts] = '{SmallConfig.num_onu, FullConfig.num_onu};
  localparam longint CounterMax[NumDuts] = '{
      (longint'(1) << SmallConfig.counter_w) - 1,
      (longint'(1) << FullConfig.counter_w) - 1
  };

  logic                              clk;
  logic                              rst_n;

  // APB, one select per unit
  logic               [ NumDuts-1:0] psel;
  logic                              penable;
  logic                              pwrite;
  logic               [ApbAddrW-1:0] paddr;
  logic               [ApbDataW-1:0] pwdata;
  logic               [ApbDataW-1:0] prdata       [NumDuts];
  logic               [ NumDuts-1:0] pready;
  logic               [ NumDuts-1:0] pslverr;
  logic               [ NumDuts-1:0] irq;
  logic               [ NumDuts-1:0] enable;
  logic               [   PortW-1:0] idle_port    [NumDuts];

  // Events
  logic                              report_valid;
  usrx_report_t                      report;
  logic                              status_valid;
  usrx_status_t                      status;
  logic                              frame_start;
  usrx_burst_events_t                burst_events;
  usrx_fs_events_t                   fs_events;
  usrx_xgem_events_t                 xgem_events;

  // The small unit keeps its RAM in flip-flops and reaches saturation, the full one uses macros.
  // Each has its own psel, so a window read can wait on one while the other has finished.
  olv_usrx_ctl #(
      .Config        (SmallConfig),
      .report_t      (usrx_report_t),
      .status_t      (usrx_status_t),
      .burst_events_t(usrx_burst_events_t),
      .fs_events_t   (usrx_fs_events_t),
      .xgem_events_t (usrx_xgem_events_t)
  ) u_small (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel[0]),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata[0]),
      .pready      (pready[0]),
      .pslverr     (pslverr[0]),
      .irq         (irq[0]),
      .enable      (enable[0]),
      .idle_port   (idle_port[0]),
      .report_valid(report_valid),
      .report_in   (report),
      .status_valid(status_valid),
      .status_in   (status),
      .frame_start (frame_start),
      .burst_events(burst_events),
      .fs_events   (fs_events),
      .xgem_events (xgem_events)
  );

  olv_usrx_ctl #(
      .Config        (FullConfig),
      .report_t      (usrx_report_t),
      .status_t      (usrx_status_t),
      .burst_events_t(usrx_burst_events_t),
      .fs_events_t   (usrx_fs_events_t),
      .xgem_events_t (usrx_xgem_events_t)
  ) u_full (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel[1]),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata[1]),
      .pready      (pready[1]),
      .pslverr     (pslverr[1]),
      .irq         (irq[1]),
      .enable      (enable[1]),
      .idle_port   (idle_port[1]),
      .report_valid(report_valid),
      .report_in   (report),
      .status_valid(status_valid),
      .status_in   (status),
      .frame_start (frame_start),
      .burst_events(burst_events),
      .fs_events   (fs_events),
      .xgem_events (xgem_events)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors;
  int unsigned checks;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%0t: %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Model

  typedef struct {
    longint cycle;
    longint amount[NumFields];
  } update_t;

  // The selection of the last ONU_SEL write and the bounds of its window
  typedef struct {
    bit     valid;
    int     onu;
    bit     clear;
    longint written;
    longint first_read;
    longint lower[NumFields];
    longint upper[NumFields];
    longint value[NumFields];
    bit     taken[NumFields];
  } selection_t;

  longint             cycle;
  longint             total_events    [ NumCounters];
  longint             history         [HistoryDepth] [NumCounters];
  longint             clear_base      [     NumDuts] [NumCounters];
  bit                 model_enable    [     NumDuts];
  logic        [15:0] model_idle      [     NumDuts];
  logic        [ 7:0] model_irq       [     NumDuts];
  logic        [ 7:0] model_mask      [     NumDuts];
  logic        [31:0] model_onu_sel   [     NumDuts];
  selection_t         selection       [     NumDuts];
  int unsigned        wait_cycles     [     NumDuts];

  // Per-ONU: updates since the last clear, the bounds of that clear, and sums for the end check
  update_t            updates         [     NumDuts] [     MaxOnu] [        $];
  longint             cleared_written [     NumDuts] [     MaxOnu];
  longint             cleared_read    [     NumDuts] [     MaxOnu];
  longint             onu_total       [     NumDuts] [     MaxOnu] [NumFields];
  longint             window_sum      [     NumDuts] [     MaxOnu] [NumFields];
  bit                 saturated       [     NumDuts] [     MaxOnu] [NumFields];

  // Coverage of the interesting cases
  int unsigned        window_waits;
  int unsigned        bounded_reads;
  int unsigned        saturated_reads;
  int unsigned        same_onu_clears;

  function automatic longint saturate(input int dut, input longint value);
    if (value < 0) return 0;
    return (value > CounterMax[dut]) ? CounterMax[dut] : value;
  endfunction

  function automatic bit received(input usrx_outcome_e outcome);
    return outcome == OutcomeOk || outcome == OutcomeHeaderFail ||
        outcome == OutcomeOnuMismatch || outcome == OutcomeTruncated;
  endfunction

  // Increments of the counters table for the events of one cycle
  function automatic void event_increments(output longint amount[NumCounters]);
    for (int index = 0; index < NumCounters; index++) amount[index] = 0;
    if (report_valid) begin
      amount[Bursts] = received(report.outcome);
      amount[Lost] = report.outcome == OutcomeLost;
      amount[Missed] = report.outcome == OutcomeMissed;
      amount[Truncated] = report.outcome == OutcomeTruncated;
      amount[Codewords] = report.cw_count;
      amount[CwCorrected] = report.cw_corrected;
      amount[Symbols] = report.symbols;
      amount[CwFailed] = report.cw_failed;
      amount[HeaderErrors] = report.outcome == OutcomeHeaderFail ||
          report.outcome == OutcomeOnuMismatch;
      amount[BipErrors] = report.bip_errors;
    end
    amount[Undescribed] = burst_events.undescribed;
    amount[Excess] = burst_events.excess;
    amount[XgemFrames] = frame_start;
    amount[HecCorrected] = xgem_events.hec_corrected;
    amount[HecFailed] = xgem_events.hec_failed;
    amount[Delineation] = xgem_events.delineation_loss;
    amount[PloamReceived] = fs_events.ploam_received;
    amount[PloamDropped] = fs_events.ploam_dropped;
    amount[CrcFailures] = status_valid && status.crc_fail;
    amount[LongBursts] = burst_events.long_burst;
  endfunction

  function automatic logic [7:0] causes();
    logic [7:0] result;
    result = '0;
    if (report_valid) begin
      result[0] = report.outcome == OutcomeHeaderFail || report.outcome == OutcomeOnuMismatch;
      result[1] = report.cw_failed != 0;
      result[2] = report.outcome == OutcomeLost || report.outcome == OutcomeMissed;
      result[4] = report.outcome == OutcomeTruncated;
    end
    result[3] = burst_events.undescribed;
    result[5] = xgem_events.hec_failed || xgem_events.delineation_loss;
    result[6] = fs_events.ploam_dropped;
    result[7] = fs_events.ploam_received;
    return result;
  endfunction

  function automatic bit is_window(input logic [11:0] addr);
    return addr == 12'h024 || addr == 12'h028 || addr == 12'h02C || addr == 12'h030;
  endfunction

  function automatic bit is_counter(input logic [11:0] addr);
    return addr >= RegCounter && addr < RegCounter + 4 * NumCounters && addr[1:0] == 0;
  endfunction

  function automatic bit is_mapped(input logic [11:0] addr);
    return addr == RegId || addr == RegCtrl || addr == RegIdlePort || addr == RegIrqStatus ||
        addr == RegIrqMask || addr == RegOnuSel || is_window(addr) || is_counter(addr);
  endfunction

  function automatic longint field_sum(input int dut, input int onu, input int field,
                                       input longint start, input longint limit);
    longint sum;
    sum = 0;
    for (int index = 0; index < updates[dut][onu].size(); index++) begin
      if (updates[dut][onu][index].cycle >= start && updates[dut][onu][index].cycle < limit) begin
        sum += updates[dut][onu][index].amount[field];
      end
    end
    return sum;
  endfunction

  task automatic model_reset();
    for (int index = 0; index < NumCounters; index++) begin
      total_events[index] = 0;
      for (int slot = 0; slot < HistoryDepth; slot++) history[slot][index] = 0;
      for (int dut = 0; dut < NumDuts; dut++) clear_base[dut][index] = 0;
    end
    for (int dut = 0; dut < NumDuts; dut++) begin
      model_enable[dut] = 1'b1;
      model_idle[dut] = 16'hFFFF;
      model_irq[dut] = '0;
      model_mask[dut] = '0;
      model_onu_sel[dut] = '0;
      selection[dut] = '{default: 0};
      wait_cycles[dut] = 0;
      for (int onu = 0; onu < MaxOnu; onu++) begin
        updates[dut][onu].delete();
        cleared_written[dut][onu] = 0;
        cleared_read[dut][onu] = 0;
        for (int field = 0; field < NumFields; field++) begin
          onu_total[dut][onu][field]  = 0;
          window_sum[dut][onu][field] = 0;
          saturated[dut][onu][field]  = 0;
        end
      end
    end
  endtask

  // Window bounds are fixed at the first window read after the ONU_SEL write: every update before
  // the write is in, none from the read on. A clear moves where the entry starts.
  task automatic open_window(input int dut);
    int onu;
    onu = selection[dut].onu;
    selection[dut].first_read = cycle;
    for (int field = 0; field < NumFields; field++) begin
      if (onu >= OnuCount[dut]) begin
        selection[dut].lower[field] = 0;
        selection[dut].upper[field] = 0;
      end else begin
        selection[dut].lower[field] = saturate(
            dut, field_sum(dut, onu, field, cleared_read[dut][onu], selection[dut].written));
        selection[dut].upper[field] =
            saturate(dut, field_sum(dut, onu, field, cleared_written[dut][onu], cycle));
      end
    end
    if (selection[dut].clear && onu < OnuCount[dut]) begin
      if (selection[dut].lower[0] != selection[dut].upper[0]) same_onu_clears++;
      cleared_written[dut][onu] = selection[dut].written;
      cleared_read[dut][onu] = cycle;
      while (updates[dut][onu].size() > 0 && updates[dut][onu][0].cycle < selection[dut].written)
      void'(updates[dut][onu].pop_front());
    end
  endtask

  task automatic check_read(input int dut);
    longint lower;
    longint upper;
    longint value;
    int     field;
    int     index;
    value = prdata[dut];
    lower = 0;
    upper = 0;
    if (paddr == RegId) begin
      lower = IdValue;
    end else if (paddr == RegCtrl) begin
      lower = model_enable[dut];
    end else if (paddr == RegIdlePort) begin
      lower = model_idle[dut];
    end else if (paddr == RegIrqStatus) begin
      lower = model_irq[dut];
    end else if (paddr == RegIrqMask) begin
      lower = model_mask[dut];
    end else if (paddr == RegOnuSel) begin
      lower = model_onu_sel[dut];
    end else if (is_window(paddr)) begin
      field = (paddr - RegWindow) / 4;
      if (selection[dut].valid) begin
        if (selection[dut].first_read < 0) open_window(dut);
        lower = selection[dut].lower[field];
        upper = selection[dut].upper[field];
        if (!selection[dut].taken[field] && selection[dut].onu < OnuCount[dut]) begin
          selection[dut].taken[field] = 1'b1;
          selection[dut].value[field] = value;
          if (value == CounterMax[dut]) saturated[dut][selection[dut].onu][field] = 1'b1;
          if (selection[dut].clear) window_sum[dut][selection[dut].onu][field] += value;
        end
      end
    end else if (is_counter(paddr)) begin
      // Events four or more cycles old are in, those of the access cycle are not
      index = (paddr - RegCounter) / 4;
      lower = saturate(dut, history[(cycle-4)%HistoryDepth][index] - clear_base[dut][index]);
      upper = saturate(dut, history[(cycle-1)%HistoryDepth][index] - clear_base[dut][index]);
      if (lower == CounterMax[dut]) saturated_reads++;
    end
    if (upper < lower) upper = lower;
    if (upper != lower) bounded_reads++;
    check(value >= lower && value <= upper && pslverr[dut] == !is_mapped(paddr), $sformatf(
          "unit %0d read 0x%03h: %0h, expected %0h to %0h, pslverr %0b",
          dut,
          paddr,
          value,
          lower,
          upper,
          pslverr[dut]
          ));
  endtask

  task automatic apply_write(input int dut, output logic [7:0] irq_clear);
    irq_clear = '0;
    check(pslverr[dut] == !is_mapped(paddr), $sformatf(
          "unit %0d write 0x%03h: pslverr %0b", dut, paddr, pslverr[dut]));
    case (paddr)
      RegCtrl: begin
        model_enable[dut] = pwdata[0];
        if (pwdata[1]) begin
          for (int index = 0; index < NumCounters; index++) begin
            clear_base[dut][index] = total_events[index];
          end
        end
      end
      RegIdlePort: model_idle[dut] = pwdata[15:0];
      RegIrqStatus: irq_clear = pwdata[7:0];
      RegIrqMask: model_mask[dut] = pwdata[7:0];
      RegOnuSel: begin
        model_onu_sel[dut] = pwdata & 32'h0001_03FF;
        selection[dut] = '{default: 0};
        selection[dut].valid = 1'b1;
        selection[dut].onu = int'(pwdata[9:0]);
        selection[dut].clear = pwdata[16];
        selection[dut].written = cycle;
        selection[dut].first_read = -1;
      end
      default: ;
    endcase
  endtask

  // Every cycle: outputs, APB transfers, then the events of the cycle
  always @(posedge clk) begin
    longint        amount    [NumCounters];
    logic    [7:0] irq_clear;
    logic    [7:0] cause;
    update_t       update;

    if (!rst_n) begin
      model_reset();
      for (int dut = 0; dut < NumDuts; dut++) begin
        check(!pready[dut], $sformatf("unit %0d pready in reset", dut));
      end
    end else begin
      event_increments(amount);
      for (int index = 0; index < NumCounters; index++) begin
        total_events[index] += amount[index];
        history[cycle%HistoryDepth][index] = total_events[index];
      end
      cause = causes();

      for (int dut = 0; dut < NumDuts; dut++) begin
        check(
            irq[dut] == ((model_irq[dut] & model_mask[dut]) != 0) &&
                  enable[dut] == model_enable[dut] && idle_port[dut] == model_idle[dut],
            $sformatf(
            "unit %0d irq %0b enable %0b idle_port %h", dut, irq[dut], enable[dut], idle_port[dut]
            ));
        irq_clear = '0;
        if (psel[dut] && penable) begin
          if (!pready[dut]) begin
            wait_cycles[dut]++;
            window_waits++;
            check(is_window(paddr) && !pwrite && wait_cycles[dut] < WaitLimit, $sformatf(
                  "unit %0d waits %0d cycles on 0x%03h", dut, wait_cycles[dut], paddr));
          end else begin
            wait_cycles[dut] = 0;
            if (pwrite) apply_write(dut, irq_clear);
            else check_read(dut);
          end
        end
        model_irq[dut] = (model_irq[dut] & ~irq_clear) | cause;
      end

      if (report_valid && received(report.outcome)) begin
        update.cycle = cycle;
        update.amount[0] = report.symbols;
        update.amount[1] = report.cw_failed;
        update.amount[2] = report.bip_errors;
        update.amount[3] = report.hec_failures;
        for (int dut = 0; dut < NumDuts; dut++) begin
          if (report.onu_id < OnuCount[dut]) begin
            updates[dut][report.onu_id].push_back(update);
            for (int field = 0; field < NumFields; field++) begin
              onu_total[dut][report.onu_id][field] += update.amount[field];
            end
          end
        end
      end
    end
    cycle++;
    if (cycle > CycleLimit) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  bit          traffic;
  bit          inject;
  int unsigned report_percent;
  int unsigned event_percent;
  int unsigned big_percent;
  int unsigned onu_focus;
  int unsigned since_received;

  function automatic int unsigned pick(input int unsigned limit);
    return $urandom_range(limit);
  endfunction

  function automatic usrx_report_t random_report(input bit allow_received);
    usrx_report_t result;
    int unsigned  roll;
    result = '0;
    roll   = pick(99);
    if (onu_focus != 0) result.onu_id = OnuIdW'(pick(onu_focus - 1));
    else if (roll < 70) result.onu_id = OnuIdW'(pick(7));
    else if (roll < 95) result.onu_id = OnuIdW'(pick(299));
    else result.onu_id = '1;
    result.frame = FrameW'($urandom);
    result.start_time = TimeW'($urandom);
    if (!allow_received) begin
      result.outcome = (pick(1) == 0) ? OutcomeLost : OutcomeMissed;
      return result;
    end
    roll = pick(99);
    if (roll < 55) result.outcome = OutcomeOk;
    else if (roll < 65) result.outcome = OutcomeHeaderFail;
    else if (roll < 72) result.outcome = OutcomeOnuMismatch;
    else if (roll < 82) result.outcome = OutcomeTruncated;
    else if (roll < 91) result.outcome = OutcomeLost;
    else result.outcome = OutcomeMissed;
    if (!received(result.outcome)) return result;
    result.ind = IndW'($urandom);
    result.cw_count = CountW'(pick(20));
    result.cw_corrected = CountW'(pick(result.cw_count));
    result.cw_failed = CountW'((pick(3) == 0) ? pick(result.cw_count - result.cw_corrected) : 0);
    result.symbols = CountW'(pick(3) * result.cw_corrected);
    result.bip_errors = BipW'((pick(4) == 0) ? pick(63) : 0);
    result.hec_failures = CountW'((pick(5) == 0) ? pick(3) : 0);
    if (pick(99) < big_percent) begin
      result.cw_count = CountW'($urandom);
      result.cw_corrected = CountW'($urandom);
      result.symbols = CountW'($urandom);
      result.cw_failed = CountW'($urandom);
      result.hec_failures = CountW'($urandom);
      result.bip_errors = '1;
    end
    return result;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return pick(99) < percent;
  endfunction

  // Reports of received bursts keep three cycles between them, lost and missed ones do not
  always @(negedge clk) begin
    report_valid <= 1'b0;
    status_valid <= 1'b0;
    frame_start <= 1'b0;
    burst_events <= '0;
    fs_events <= '0;
    xgem_events <= '0;
    if (since_received < 100) since_received++;
    if (inject) begin
      inject = 1'b0;
      since_received = 0;
      burst_events <= '{undescribed: 1'b1, excess: 1'b1, long_burst: 1'b1};
      fs_events <= '{ploam_received: 1'b1, ploam_dropped: 1'b1};
      report_valid <= 1'b1;
      report <= '{
          onu_id: 10'd1,
          outcome: OutcomeHeaderFail,
          cw_count: 16'd5,
          cw_failed: 16'd1,
          symbols: 16'd7,
          bip_errors: 6'd3,
          hec_failures: 16'd2,
          default: '0
      };
    end else if (traffic) begin
      if (chance(report_percent)) begin
        usrx_report_t fresh;
        fresh = random_report(since_received >= 3);
        report_valid <= 1'b1;
        report <= fresh;
        if (received(fresh.outcome)) since_received = 0;
      end
      if (chance(event_percent)) begin
        status_valid <= 1'b1;
        status <= '{
            alloc_id: AllocW'($urandom),
            frame: FrameW'($urandom),
            dbru: 1'b1,
            bufocc: BufOccW'($urandom),
            crc_fail: pick(2) == 0,
            words: RxWordsW'($urandom)
        };
      end
      frame_start <= chance(event_percent);
      burst_events <= '{
          undescribed: chance(event_percent / 4),
          excess: chance(event_percent),
          long_burst: chance(event_percent / 4)
      };
      fs_events <= '{
          ploam_received: chance(event_percent / 2),
          ploam_dropped: chance(event_percent / 4)
      };
      xgem_events <= '{
          hec_corrected: chance(event_percent),
          hec_failed: chance(event_percent / 4),
          delineation_loss: chance(event_percent / 4)
      };
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB master: each unit leaves the access phase on its own pready

  logic [31:0] read_value[NumDuts];

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data = '0);
    logic [NumDuts-1:0] done;
    @(negedge clk);
    psel = '1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    done = '0;
    while (done != '1) begin
      @(posedge clk);
      for (int dut = 0; dut < NumDuts; dut++) begin
        if (psel[dut] && pready[dut]) begin
          done[dut] = 1'b1;
          read_value[dut] = prdata[dut];
        end
      end
      @(negedge clk);
      psel = psel & ~done;
    end
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] addr);
    apb(1'b0, addr);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic block_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
  endtask

  task automatic read_window();
    for (int field = 0; field < NumFields; field++) apb_read(RegWindow + 12'(4 * field));
  endtask

  task automatic select_onu(input int onu, input bit clear);
    apb_write(RegOnuSel, 32'(onu) | (clear ? SelClear : 32'h0));
    read_window();
  endtask

  task automatic read_all();
    foreach (read_value[dut]) read_value[dut] = '0;
    apb_read(RegId);
    apb_read(RegCtrl);
    apb_read(RegIdlePort);
    apb_read(RegIrqStatus);
    apb_read(RegIrqMask);
    apb_read(RegOnuSel);
    read_window();
    for (int index = 0; index < NumCounters; index++) apb_read(RegCounter + 12'(4 * index));
  endtask

  // With the traffic stopped, what is left in every entry plus the windows read with a clear
  // must be everything reported since reset
  task automatic final_sums();
    bit was_traffic;
    was_traffic = traffic;
    traffic = 1'b0;
    idle(20);
    for (int onu = 0; onu < 8; onu++) begin
      select_onu(onu, 1'b0);
      for (int dut = 0; dut < NumDuts; dut++) begin
        if (onu >= OnuCount[dut]) continue;
        for (int field = 0; field < NumFields; field++) begin
          longint left;
          left = selection[dut].value[field];
          if (saturated[dut][onu][field] || left == CounterMax[dut]) begin
            check(window_sum[dut][onu][field] + left <= onu_total[dut][onu][field], $sformatf(
                  "unit %0d ONU %0d field %0d: %0d read, %0d reported",
                  dut,
                  onu,
                  field,
                  window_sum[dut][onu][field] + left,
                  onu_total[dut][onu][field]
                  ));
          end else begin
            check(window_sum[dut][onu][field] + left == onu_total[dut][onu][field], $sformatf(
                  "unit %0d ONU %0d field %0d: %0d read, %0d reported",
                  dut,
                  onu,
                  field,
                  window_sum[dut][onu][field] + left,
                  onu_total[dut][onu][field]
                  ));
          end
        end
      end
    end
    traffic = was_traffic;
  endtask

  // A set of events in the setup cycle of a write (offset 0), its access cycle (1) or the cycle
  // after (2)
  task automatic write_with_event(input logic [11:0] addr, input logic [31:0] data,
                                  input int unsigned offset);
    fork
      apb_write(addr, data);
      begin
        repeat (offset + 1) @(posedge clk);
        inject = 1'b1;
      end
    join
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic test_basic();
    // First cycle after reset, then reset values
    block_reset(3);
    apb_read(RegId);
    check(read_value[0] == IdValue && read_value[1] == IdValue, "ID right after reset");
    read_all();
    apb_read(RegIdlePort);
    check(read_value[0] == 32'hFFFF && read_value[1] == 32'hFFFF, "IDLE_PORT reset value");

    // Writable registers, read-only and unmapped addresses
    apb_write(RegCtrl, 32'h0);
    apb_write(RegIdlePort, 32'hABCD_1234);
    apb_write(RegIrqMask, 32'hFFFF_FFA5);
    apb_write(RegOnuSel, 32'hFFFF_FFFF);
    apb_write(RegId, 32'h0);
    apb_write(RegCounter + 12'h8, 32'h1234);
    apb_write(RegWindow, 32'h1234);
    read_all();
    check(read_value[0] == 0 && read_value[1] == 0, "counter after writes");
    foreach (read_value[dut]) read_value[dut] = 'x;
    apb_read(RegOnuSel);
    check(read_value[0] == 32'h0001_03FF && read_value[1] == 32'h0001_03FF, "ONU_SEL fields");
    apb_read(RegIdlePort);
    check(read_value[0] == 32'h1234 && read_value[1] == 32'h1234, "IDLE_PORT written");
    foreach (read_value[dut]) read_value[dut] = 'x;
    apb_read(12'h014);
    check(read_value[0] == 0 && read_value[1] == 0, "unmapped reads 0");
    apb_read(12'h034);
    apb_read(12'h150);
    apb_read(12'hFFC);
    apb_read(12'h102);
    apb_write(12'h018, 32'hFFFF);
    apb_write(RegCtrl, 32'h1);
    apb_write(RegIdlePort, 32'hFFFF);

    // Random events, then every register
    apb_write(RegIrqMask, 32'hFF);
    report_percent = 30;
    event_percent = 20;
    big_percent = 0;
    traffic = 1'b1;
    idle(300);
    traffic = 1'b0;
    idle(8);
    read_all();
    apb_write(RegIrqStatus, 32'h0F);
    apb_read(RegIrqStatus);
    apb_write(RegIrqStatus, 32'hFF);
    apb_read(RegIrqStatus);
    check(read_value[0] == 0 && irq == '0, "IRQ_STATUS cleared");

    // Clear and W1C against an event in the same cycle, the one before and the one after
    for (int unsigned offset = 0; offset < 3; offset++) begin
      write_with_event(RegCtrl, 32'h3, offset);
      idle(6);
      read_all();
      apb_read(RegCounter + 4 * Bursts);
      check(read_value[0] == ((offset == 2) ? 1 : 0), "BURSTS after a clear against a report");
      write_with_event(RegIrqStatus, 32'hFF, offset);
      apb_read(RegIrqStatus);
      check((read_value[0] == 0) == (offset == 0), "IRQ_STATUS after W1C against its causes");
      apb_write(RegIrqStatus, 32'hFF);
    end
    apb_write(RegIrqMask, 32'h0);
    apb_write(RegIrqStatus, 32'hFF);

    // Saturation of the small unit
    big_percent = 20;
    report_percent = 40;
    traffic = 1'b1;
    idle(2000);
    traffic = 1'b0;
    idle(8);
    read_all();
    apb_read(RegCounter + 4 * Bursts);
    check(read_value[0] == 8'hFF && read_value[1] > 255, "BURSTS saturated on the small unit");

    // Windows, their clear and ONU-IDs out of range
    onu_focus = 3;
    big_percent = 0;
    traffic = 1'b1;
    idle(50);
    traffic = 1'b0;
    idle(10);
    select_onu(2, 1'b1);
    select_onu(2, 1'b0);
    check(read_value[1] == 0, "ONU 2 cleared");
    select_onu(7, 1'b1);
    check(read_value[0] == 0, "ONU 7 reads zero on the small unit");
    select_onu(1023, 1'b1);
    check(read_value[0] == 0 && read_value[1] == 0, "ONU 1023 reads zero");
    onu_focus = 0;
    final_sums();

    // Counters clear, the per-ONU counters stay
    apb_write(RegCtrl, 32'h3);
    read_all();
    final_sums();
  endtask

  task automatic random_ops(input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned roll;
      roll = pick(99);
      if (roll < 35) apb_read(RegCounter + 12'(4 * pick(NumCounters - 1)));
      else if (roll < 45) apb_read(12'(4 * pick(20)));
      else if (roll < 50)
        apb_write(RegCtrl, (pick(9) == 0) ? 32'h0 : (pick(3) == 0 ? 32'h3 : 32'h1));
      else if (roll < 55) apb_write(RegIrqStatus, $urandom);
      else if (roll < 60) apb_write(RegIrqMask, $urandom);
      else if (roll < 62) apb_write(RegIdlePort, $urandom);
      else if (roll < 75) select_onu(int'(pick(8)), pick(1) == 1);
      else if (roll < 77) select_onu(int'(pick(1023)), pick(1) == 1);
      else if (roll < 80) apb_read(12'($urandom) & 12'hFFC);
      else if (roll < 82) apb_write(12'($urandom), $urandom & 32'hFFFE_FFFF);
      else if (roll < 85) read_all();
      else idle(pick(10));
    end
  endtask

  task automatic test_random();
    block_reset(3);
    report_percent = 30;
    event_percent = 30;
    big_percent = 2;
    traffic = 1'b1;
    for (int unsigned round = 0; round < 3; round++) begin
      random_ops(3000);
      final_sums();
      // Reset with the events still arriving, then an access in the first cycle after it
      block_reset(2 + pick(5));
      apb_read(RegCounter + 4 * Bursts);
    end
    random_ops(2000);
    final_sums();
  endtask

  // Back-to-back read-and-clear of the same few ONUs while reports for them arrive every
  // third cycle
  task automatic test_onu();
    block_reset(3);
    onu_focus = 2;
    report_percent = 100;
    event_percent = 5;
    big_percent = 0;
    traffic = 1'b1;
    for (int unsigned index = 0; index < 3000; index++) begin
      select_onu(int'(pick(2)), pick(4) != 0);
      if (pick(20) == 0) apb_read(RegCounter + 4 * Symbols);
    end
    final_sums();
    onu_focus = 8;
    report_percent = 40;
    for (int unsigned index = 0; index < 1000; index++) begin
      select_onu(int'(pick(9)), pick(1) == 1);
    end
    select_onu(255, 1'b1);
    select_onu(256, 1'b1);
    final_sums();
    traffic = 1'b0;
  endtask

  string test_name;

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    psel = '0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    report_valid = 1'b0;
    report = '0;
    status_valid = 1'b0;
    status = '0;
    frame_start = 1'b0;
    burst_events = '0;
    fs_events = '0;
    xgem_events = '0;
    traffic = 1'b0;
    inject = 1'b0;
    report_percent = 0;
    event_percent = 0;
    big_percent = 0;
    onu_focus = 0;
    since_received = 100;
    window_waits = 0;
    bounded_reads = 0;
    saturated_reads = 0;
    same_onu_clears = 0;
    model_reset();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none given";

    case (test_name)
      "basic": test_basic();
      "random": test_random();
      "onu": test_onu();
      default: check(1'b0, $sformatf("unknown test %s", test_name));
    endcase
    traffic = 1'b0;
    idle(10);

    check(window_waits > 0, "window reads waited");
    if (test_name != "basic") begin
      check(bounded_reads > 100, $sformatf("%0d reads with events in flight", bounded_reads));
    end
    if (test_name == "onu") begin
      check(same_onu_clears > 100, $sformatf("%0d clears with an update in flight", same_onu_clears
            ));
    end
    if (test_name != "onu") begin
      check(saturated_reads > 0, "saturated counters read");
    end

    if (errors == 0) begin
      $display("ctl %s: %0d checks passed; %0d window waits, %0d bounded reads, %0d racing clears",
               test_name, checks, window_waits, bounded_reads, same_onu_clears);
      $display("PASS");
    end else begin
      $error("ctl %s: %0d of %0d checks failed", test_name, errors, checks);
    end
    $finish;
  end

endmodule
