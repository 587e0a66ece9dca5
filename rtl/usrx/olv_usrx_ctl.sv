// Control unit of the upstream burst receiver: APB registers, counters and interrupt
//
// We register the counter events once and add them with saturation in the next cycle. The four
// per-ONU counters of an ONU-ID share one RAM word, and report updates and ONU_SEL window reads
// take turns in one op queue ahead of a read-modify-write pipeline. It reads in the issue cycle and
// writes two cycles later, so an op issued right behind another of the same ONU takes that result
// from a forwarding register.

module olv_usrx_ctl
  import olv_usrx_pkg::*;
#(
    parameter usrx_config_t Config = UsrxDefaultConfig,
    parameter type report_t = olv_usrx_pkg::usrx_report_t,
    parameter type status_t = olv_usrx_pkg::usrx_status_t,
    parameter type burst_events_t = olv_usrx_pkg::usrx_burst_events_t,
    parameter type fs_events_t = olv_usrx_pkg::usrx_fs_events_t,
    parameter type xgem_events_t = olv_usrx_pkg::usrx_xgem_events_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic          [ApbAddrW-1:0] paddr,
    input  logic          [ApbDataW-1:0] pwdata,
    output logic          [ApbDataW-1:0] prdata,
    output logic                         pready,
    output logic                         pslverr,
    output logic                         irq,
    output logic                         enable,
    output logic          [   PortW-1:0] idle_port,
    input  logic                         report_valid,
    input  report_t                      report_in,
    input  logic                         status_valid,
    input  status_t                      status_in,
    input  logic                         frame_start,
    input  burst_events_t                burst_events,
    input  fs_events_t                   fs_events,
    input  xgem_events_t                 xgem_events
);

  localparam int unsigned CounterW = Config.counter_w;
  localparam int unsigned NumOnu = Config.num_onu;
  localparam int unsigned OnuAddrW = (NumOnu > 1) ? $clog2(NumOnu) : 1;
  localparam int unsigned SumW = ((CounterW > CountW) ? CounterW : CountW) + 1;

  // Global counters
  localparam int unsigned NumCounters = 20;
  localparam int unsigned CounterIndexW = 5;
  localparam int unsigned CounterBursts = 0;
  localparam int unsigned CounterLost = 1;
  localparam int unsigned CounterMissed = 2;
  localparam int unsigned CounterTruncated = 3;
  localparam int unsigned CounterUndescribed = 4;
  localparam int unsigned CounterExcessWords = 5;
  localparam int unsigned CounterCodewords = 6;
  localparam int unsigned CounterCwCorrected = 7;
  localparam int unsigned CounterSymbols = 8;
  localparam int unsigned CounterCwFailed = 9;
  localparam int unsigned CounterHeaderErrors = 10;
  localparam int unsigned CounterBipErrors = 11;
  localparam int unsigned CounterXgemFrames = 12;
  localparam int unsigned CounterHecCorrected = 13;
  localparam int unsigned CounterHecFailed = 14;
  localparam int unsigned CounterDelineationLosses = 15;
  localparam int unsigned CounterPloamReceived = 16;
  localparam int unsigned CounterPloamDropped = 17;
  localparam int unsigned CounterCrcFailures = 18;
  localparam int unsigned CounterLongBursts = 19;

  // Per-ONU fields, lowest bits first in the RAM word
  localparam int unsigned NumFields = 4;
  localparam int unsigned FieldSymbols = 0;
  localparam int unsigned FieldCwFailed = 1;
  localparam int unsigned FieldBip = 2;
  localparam int unsigned FieldHec = 3;

  // Interrupt causes
  localparam int unsigned NumCauses = 8;
  localparam int unsigned CauseHeader = 0;
  localparam int unsigned CauseCwFailed = 1;
  localparam int unsigned CauseLost = 2;
  localparam int unsigned CauseUndescribed = 3;
  localparam int unsigned CauseTruncated = 4;
  localparam int unsigned CauseXgem = 5;
  localparam int unsigned CausePloamDropped = 6;
  localparam int unsigned CausePloamStored = 7;

  // Register map
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrIdlePort = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrIrqMask = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrOnuSel = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrOnuSymbols = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrOnuCwFailed = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrOnuBip = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrOnuHec = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrCounter0 = 12'h100;
  localparam logic [ApbDataW-1:0] IdValue = 32'h5553_5258;
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlClearBit = 1;
  localparam int unsigned OnuSelClearBit = 16;

  // Op queue
  localparam int unsigned OpDepth = 8;
  localparam int unsigned OpPtrW = $clog2(OpDepth);
  localparam int unsigned OpCountW = OpPtrW + 1;

  typedef logic [CounterW-1:0] counter_t;
  typedef logic [CountW-1:0] increment_t;
  typedef counter_t [NumFields-1:0] entry_t;

  typedef struct packed {
    logic                       window;
    logic                       clear;
    logic                       in_range;
    logic [OnuAddrW-1:0]        addr;
    increment_t [NumFields-1:0] increment;
  } op_t;

  function automatic counter_t saturating_add(input counter_t value, input increment_t amount);
    logic [SumW-1:0] sum;
    sum = SumW'(value) + SumW'(amount);
    if (sum[SumW-1:CounterW] != '0) begin
      return '1;
    end
    return sum[CounterW-1:0];
  endfunction

  function automatic logic onu_in_range(input logic [OnuIdW-1:0] onu_id);
    return 32'(onu_id) < NumOnu;
  endfunction

  // APB
  logic                              apb_live;
  logic                              access;
  logic                              write_access;
  logic                              mapped;
  logic                              window_address;
  logic                              window_wait;
  logic                              onu_sel_wait;
  logic          [     ApbDataW-1:0] read_data;
  logic          [CounterIndexW-1:0] counter_index;
  logic                              counter_address;

  // Registers
  logic                              clear_pending;
  logic          [    NumCauses-1:0] irq_status;
  logic          [    NumCauses-1:0] irq_mask;
  logic          [    NumCauses-1:0] cause;
  logic          [    NumCauses-1:0] irq_clear;
  logic          [       OnuIdW-1:0] onu_sel_id;
  logic                              onu_sel_clear;
  entry_t                            window;

  // Input stage and global counters
  logic                              report_valid_q;
  report_t                           report_q;
  logic                              crc_failure_q;
  logic                              frame_start_q;
  burst_events_t                     burst_events_q;
  fs_events_t                        fs_events_q;
  xgem_events_t                      xgem_events_q;
  logic                              received_q;
  increment_t                        increment       [NumCounters];
  counter_t                          counter         [NumCounters];

  // Op queue and pipeline
  op_t                               op_mem          [    OpDepth];
  logic          [       OpPtrW-1:0] op_write_ptr;
  logic          [       OpPtrW-1:0] op_read_ptr;
  logic          [     OpCountW-1:0] op_count;
  logic                              update_push;
  logic                              window_push;
  op_t                               update_op;
  op_t                               window_op;
  op_t                               head_op;
  logic                              issue;
  logic                              stage1_valid;
  op_t                               stage1_op;
  logic                              stage2_valid;
  op_t                               stage2_op;
  logic          [     OpCountW-1:0] windows_open;

  // RAM access and forwarding
  logic                              ram_req;
  logic                              ram_write;
  logic          [     OnuAddrW-1:0] ram_addr;
  entry_t                            ram_rdata;
  entry_t                            old_entry;
  entry_t                            new_entry;
  logic          [       NumOnu-1:0] entry_valid;
  logic                              forward_valid;
  logic          [     OnuAddrW-1:0] forward_addr;
  entry_t                            forward_entry;

  if (CounterW > ApbDataW || NumOnu > (1 << OnuIdW)) begin : g_config_check
    $error("olv_usrx_ctl: counter_w above %0d or num_onu above %0d", ApbDataW, 1 << OnuIdW);
  end

  // Address decode and read data
  assign access = psel && penable;
  assign counter_index = paddr[2+:CounterIndexW];
  assign counter_address = (paddr[ApbAddrW-1:CounterIndexW+2] ==
                            AddrCounter0[ApbAddrW-1:CounterIndexW+2]) &&
      (32'(counter_index) < NumCounters);

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    window_address = 1'b0;
    if (paddr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else begin
      case (paddr)
        AddrId: read_data = IdValue;
        AddrCtrl: read_data[CtrlEnableBit] = enable;
        AddrIdlePort: read_data[PortW-1:0] = idle_port;
        AddrIrqStatus: read_data[NumCauses-1:0] = irq_status;
        AddrIrqMask: read_data[NumCauses-1:0] = irq_mask;
        AddrOnuSel: begin
          read_data[OnuIdW-1:0] = onu_sel_id;
          read_data[OnuSelClearBit] = onu_sel_clear;
        end
        AddrOnuSymbols: begin
          read_data[CounterW-1:0] = window[FieldSymbols];
          window_address = 1'b1;
        end
        AddrOnuCwFailed: begin
          read_data[CounterW-1:0] = window[FieldCwFailed];
          window_address = 1'b1;
        end
        AddrOnuBip: begin
          read_data[CounterW-1:0] = window[FieldBip];
          window_address = 1'b1;
        end
        AddrOnuHec: begin
          read_data[CounterW-1:0] = window[FieldHec];
          window_address = 1'b1;
        end
        default: begin
          if (counter_address) begin
            // Index compare per counter, so an index past the last one has no undefined read
            for (int index = 0; index < NumCounters; index++) begin
              if (32'(counter_index) == index) begin
                read_data[CounterW-1:0] = counter[index];
              end
            end
          end else begin
            mapped = 1'b0;
          end
        end
      endcase
    end
  end

  // A window read waits for every ONU_SEL read still open. An ONU_SEL write waits while the op
  // queue lacks room for it and a report update of the same cycle, which only sustained ONU_SEL
  // writes every other cycle can cause.
  assign window_wait = window_address && !pwrite && (windows_open != '0);
  assign onu_sel_wait = (paddr == AddrOnuSel) && pwrite && (op_count > OpCountW'(OpDepth - 2));
  assign pready = apb_live && !window_wait && !onu_sel_wait;
  assign pslverr = apb_live && access && !mapped;
  assign prdata = read_data;
  assign write_access = access && pready && pwrite;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_live <= 1'b0;
    end else begin
      apb_live <= 1'b1;
    end
  end

  // Writable registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable        <= 1'b1;
      clear_pending <= 1'b0;
      idle_port     <= IdlePortDefault;
      irq_mask      <= '0;
      onu_sel_id    <= '0;
      onu_sel_clear <= 1'b0;
    end else begin
      clear_pending <= write_access && (paddr == AddrCtrl) && pwdata[CtrlClearBit];
      if (write_access) begin
        case (paddr)
          AddrCtrl: enable <= pwdata[CtrlEnableBit];
          AddrIdlePort: idle_port <= pwdata[PortW-1:0];
          AddrIrqMask: irq_mask <= pwdata[NumCauses-1:0];
          AddrOnuSel: begin
            onu_sel_id    <= pwdata[OnuIdW-1:0];
            onu_sel_clear <= pwdata[OnuSelClearBit];
          end
          default: ;
        endcase
      end
    end
  end

  // Interrupt
  always_comb begin
    cause = '0;
    if (report_valid) begin
      cause[CauseHeader] = (report_in.outcome == OutcomeHeaderFail) ||
          (report_in.outcome == OutcomeOnuMismatch);
      cause[CauseCwFailed] = report_in.cw_failed != '0;
      cause[CauseLost] = (report_in.outcome == OutcomeLost) || (report_in.outcome == OutcomeMissed);
      cause[CauseTruncated] = report_in.outcome == OutcomeTruncated;
    end
    cause[CauseUndescribed] = burst_events.undescribed;
    cause[CauseXgem] = xgem_events.hec_failed || xgem_events.delineation_loss;
    cause[CausePloamDropped] = fs_events.ploam_dropped;
    cause[CausePloamStored] = fs_events.ploam_received;
  end

  assign irq_clear = (write_access && (paddr == AddrIrqStatus)) ? pwdata[NumCauses-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | cause;
    end
  end

  assign irq = (irq_status & irq_mask) != '0;

  // Input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
      crc_failure_q  <= 1'b0;
      frame_start_q  <= 1'b0;
      burst_events_q <= '0;
      fs_events_q    <= '0;
      xgem_events_q  <= '0;
    end else begin
      report_valid_q <= report_valid;
      crc_failure_q  <= status_valid && status_in.crc_fail;
      frame_start_q  <= frame_start;
      burst_events_q <= burst_events;
      fs_events_q    <= fs_events;
      xgem_events_q  <= xgem_events;
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid) begin
      report_q <= report_in;
    end
  end

  assign received_q = report_valid_q && (report_q.outcome == OutcomeOk ||
                                         report_q.outcome == OutcomeHeaderFail ||
                                         report_q.outcome == OutcomeOnuMismatch ||
                                         report_q.outcome == OutcomeTruncated);

  // Counter increments
  always_comb begin
    for (int unsigned index = 0; index < NumCounters; index++) begin
      increment[index] = '0;
    end
    if (report_valid_q) begin
      increment[CounterBursts] = CountW'(received_q);
      increment[CounterLost] = CountW'(report_q.outcome == OutcomeLost);
      increment[CounterMissed] = CountW'(report_q.outcome == OutcomeMissed);
      increment[CounterTruncated] = CountW'(report_q.outcome == OutcomeTruncated);
      increment[CounterCodewords] = report_q.cw_count;
      increment[CounterCwCorrected] = report_q.cw_corrected;
      increment[CounterSymbols] = report_q.symbols;
      increment[CounterCwFailed] = report_q.cw_failed;
      increment[CounterHeaderErrors] = CountW'(report_q.outcome == OutcomeHeaderFail ||
                                               report_q.outcome == OutcomeOnuMismatch);
      increment[CounterBipErrors] = CountW'(report_q.bip_errors);
    end
    increment[CounterUndescribed]       = CountW'(burst_events_q.undescribed);
    increment[CounterExcessWords]       = CountW'(burst_events_q.excess);
    increment[CounterXgemFrames]        = CountW'(frame_start_q);
    increment[CounterHecCorrected]      = CountW'(xgem_events_q.hec_corrected);
    increment[CounterHecFailed]         = CountW'(xgem_events_q.hec_failed);
    increment[CounterDelineationLosses] = CountW'(xgem_events_q.delineation_loss);
    increment[CounterPloamReceived]     = CountW'(fs_events_q.ploam_received);
    increment[CounterPloamDropped]      = CountW'(fs_events_q.ploam_dropped);
    increment[CounterCrcFailures]       = CountW'(crc_failure_q);
    increment[CounterLongBursts]        = CountW'(burst_events_q.long_burst);
  end

  // A clear lands one cycle after its write and drops the increments in the input stage, which
  // are the events of the write cycle, so the same-cycle rule holds at the ports.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NumCounters; index++) begin
        counter[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < NumCounters; index++) begin
        counter[index] <= clear_pending ? '0 : saturating_add(counter[index], increment[index]);
      end
    end
  end

  // Ops
  always_comb begin
    update_op = '0;
    update_op.in_range = 1'b1;
    update_op.addr = OnuAddrW'(report_q.onu_id);
    update_op.increment[FieldSymbols] = report_q.symbols;
    update_op.increment[FieldCwFailed] = report_q.cw_failed;
    update_op.increment[FieldBip] = CountW'(report_q.bip_errors);
    update_op.increment[FieldHec] = report_q.hec_failures;
  end

  always_comb begin
    window_op = '0;
    window_op.window = 1'b1;
    window_op.clear = pwdata[OnuSelClearBit];
    window_op.in_range = onu_in_range(pwdata[OnuIdW-1:0]);
    window_op.addr = OnuAddrW'(pwdata[OnuIdW-1:0]);
  end

  assign update_push = received_q && onu_in_range(report_q.onu_id) && (update_op.increment != '0);
  assign window_push = write_access && (paddr == AddrOnuSel);

  // Op queue. A report update of the same cycle goes ahead of the window read, because its report
  // came before the ONU_SEL access phase.
  always_ff @(posedge clk) begin
    if (update_push) begin
      op_mem[op_write_ptr] <= update_op;
    end
    if (window_push) begin
      op_mem[op_write_ptr+OpPtrW'(update_push)] <= window_op;
    end
  end

  assign head_op = op_mem[op_read_ptr];

  // The op of two cycles ago owns the port for its write, so nothing issues behind it
  assign issue   = (op_count != '0) && !stage2_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_write_ptr <= '0;
      op_read_ptr  <= '0;
      op_count     <= '0;
    end else begin
      op_write_ptr <= op_write_ptr + OpPtrW'(update_push) + OpPtrW'(window_push);
      op_read_ptr  <= op_read_ptr + OpPtrW'(issue);
      op_count     <= op_count + OpCountW'(update_push) + OpCountW'(window_push) - OpCountW'(issue);
    end
  end

  // Read-modify-write pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= issue;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_op <= head_op;
    stage2_op <= stage1_op;
  end

  assign ram_write = stage2_valid && stage2_op.in_range && (!stage2_op.window || stage2_op.clear);
  assign ram_req   = ram_write || (issue && head_op.in_range);
  assign ram_addr  = ram_write ? stage2_op.addr : head_op.addr;

  olv_ram_sp #(
      .Depth(NumOnu),
      .Width(NumFields * CounterW)
  ) u_onu_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ram_req),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(new_entry),
      .rdata(ram_rdata)
  );

  // An op issued right after another one of the same ONU read the RAM before that write, so it
  // takes the written entry instead. Entries never written since reset read as zero.
  always_comb begin
    if (!stage2_op.in_range) begin
      old_entry = '0;
    end else if (forward_valid && forward_addr == stage2_op.addr) begin
      old_entry = forward_entry;
    end else if (entry_valid[stage2_op.addr]) begin
      old_entry = ram_rdata;
    end else begin
      old_entry = '0;
    end
  end

  always_comb begin
    for (int unsigned field = 0; field < NumFields; field++) begin
      new_entry[field] = stage2_op.window ? '0 :
          saturating_add(old_entry[field], stage2_op.increment[field]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
      entry_valid   <= '0;
    end else begin
      forward_valid <= ram_write;
      if (ram_write) begin
        entry_valid[stage2_op.addr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    forward_addr  <= stage2_op.addr;
    forward_entry <= new_entry;
  end

  // Window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window       <= '0;
      windows_open <= '0;
    end else begin
      if (stage2_valid && stage2_op.window) begin
        window <= old_entry;
      end
      windows_open <= windows_open + OpCountW'(window_push) -
          OpCountW'(stage2_valid && stage2_op.window);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_usrx_ctl_op_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(op_count) + 32'(update_push) + 32'(window_push) <= OpDepth);

  olv_usrx_ctl_windows_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage2_valid && stage2_op.window |-> windows_open != '0);

  olv_usrx_ctl_port_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_write && issue));

  // Waits for the first clock edge in reset. A run started from random register contents with
  // rst_n already low sees no falling edge, so the flops take their reset values only at that edge.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  olv_usrx_ctl_no_apb_in_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pready);
`endif

endmodule
