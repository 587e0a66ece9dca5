// Configuration unit: APB registers, event counters and interrupts
//
// The APB slave answers every access in its access phase with no wait state. Commands and
// PLOAMu requests go to their own submodules, and quiet-window requests are handed to the packer
// one at a time. Event pulses from the other units feed saturating counters and sticky interrupt
// bits in the order of the register map.

module olv_cfg
  import olv_pkg::*;
  import olv_cfg_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig,
    parameter type tc_request_t = olv_pkg::tc_req_t,
    parameter type tc_response_t = olv_pkg::tc_entry_t,
    parameter type onu_request_t = olv_pkg::onu_req_t,
    parameter type onu_response_t = olv_pkg::onu_entry_t
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // APB
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    // Frame sequence
    input  phase_e                   phase,
    input  logic                     phase_start,
    input  logic                     strobe,
    input  logic        [FrameW-1:0] frame,
    input  map_status_e              last_map,
    output logic                     init_done,
    output logic                     drained,
    output logic                     commit_pending,
    output logic                     commit_done,

    // T-CONT SRAM
    output logic         csw_tc_valid,
    output tc_request_t  csw_tc_req,
    input  logic         csw_tc_gnt,
    input  logic         csw_tc_rvalid,
    output logic         cmd_tc_valid,
    output tc_request_t  cmd_tc_req,
    input  logic         cmd_tc_gnt,
    input  logic         cmd_tc_rvalid,
    input  tc_response_t tc_rdata,

    // ONU SRAM
    output logic          csw_onu_valid,
    output onu_request_t  csw_onu_req,
    input  logic          csw_onu_gnt,
    input  logic          csw_onu_rvalid,
    output logic          cmd_onu_valid,
    output onu_request_t  cmd_onu_req,
    input  logic          cmd_onu_gnt,
    input  logic          cmd_onu_rvalid,
    input  onu_response_t onu_rdata,

    // Live parameters
    output sched_t                              sched,
    output logic   [MaxProfiles-1:0][WordW-1:0] overhead,

    // Reads of the sweep, watched by the PLOAMu table
    input logic            sweep_tc_rvalid,
    input logic [OnuW-1:0] sweep_onu_addr,
    input logic            sweep_onu_rvalid,

    // PLOAMu requests
    input  logic [OnuW-1:0] sw_ploam_onu,
    output logic            sw_ploam_pending,
    input  logic            sw_ploam_charge,
    input  logic            sw_ploam_fixed,
    input  logic [OnuW-1:0] pk_ploam_onu,
    output logic            pk_ploam_charged,
    output logic            pk_ploam_charged_fixed,

    // APB quiet-window requests
    output logic          apb_qw_valid,
    output quiet_req_t    apb_qw_req,
    input  logic          apb_qw_done,
    input  quiet_status_e apb_qw_status,

    // Events
    input events_t events_rpt,
    input events_t events_hint,
    input events_t events_sweep,
    input events_t events_pk,
    input events_t events_emit,

    // Readbacks
    input logic                map_complete,
    input logic [  CycleW-1:0] done_cycle,
    input logic                quantum_valid,
    input logic [QuantumW-1:0] quantum_first,
    input logic [QuantumW-1:0] level,
    input logic [   SlotW-1:0] resume,
    input logic                turn_open,
    input logic                round_unfinished,

    output logic irq
);

  localparam int unsigned NumCounters = NumEvents + 1;
  localparam int unsigned QueueCountW = $clog2(Config.cmd_depth + 1);
  localparam int unsigned StatusCountW = 3;
  localparam int unsigned QuietOffsetW = 4;
  localparam int unsigned CounterIndexW = 4;
  localparam logic [ApbDataW-1:0] IdValue = 32'h4F4C_5600 | ApbDataW'(Config.build == BuildCo);

  // Register map
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrCmdArg0 = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrCmdOp = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrCmdResult = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrQuietReq = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrQuietResult = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrPloamReq = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrFrame = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrRdData0 = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrResume = 12'h068;
  localparam logic [ApbAddrW-1:0] AddrLevel = 12'h06C;
  localparam logic [ApbAddrW-1:0] AddrMapCycles = 12'h070;
  localparam logic [ApbAddrW-1:0] AddrQuantum = 12'h074;
  localparam logic [ApbAddrW-1:0] AddrLiveParam = 12'h078;
  localparam logic [ApbAddrW-1:0] AddrLiveDeadline = 12'h07C;
  localparam logic [ApbAddrW-1:0] AddrLiveOverhead0 = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrCounter0 = 12'h100;

  // Counter order of the register map
  typedef enum int unsigned {
    EvDropCrc       = 0,
    EvDropUnprov    = 1,
    EvDropNotReport = 2,
    EvDropLate      = 3,
    EvHintReject    = 4,
    EvHintDrop      = 5,
    EvQuietReject   = 6,
    EvShortfall     = 7,
    EvDeadlineMiss  = 8,
    EvFallback      = 9,
    EvMapLost       = 10,
    EvCmdRefused    = 11
  } event_e;

  // APB access
  logic access;
  logic write;
  logic read;
  logic word_aligned;

  // Pready follows the synchronized reset so that the first cycle out of reset already answers
  assign pready = rst_n;
  assign access = psel && penable;
  assign write = access && pwrite;
  assign read = access && !pwrite;
  assign word_aligned = (paddr[1:0] == 2'b00);

  // Register state
  logic          [  NumCounters-1:0]               irq_status;
  logic          [  NumCounters-1:0]               irq_enable;
  logic          [  NumCounters-1:0][   WordW-1:0] counter;
  logic          [      NumArgs-1:0][ApbDataW-1:0] cmd_arg;
  logic          [       CycleW-1:0]               map_cycle_last;
  logic          [       CycleW-1:0]               map_cycle_high;
  logic          [     QuantumW-1:0]               quantum;
  logic                                            quiet_busy;
  quiet_status_e                                   quiet_status;

  // Command unit outputs
  logic                                            push_ok;
  logic          [  QueueCountW-1:0]               queue_count;
  logic                                            commit_queued;
  logic          [              1:0]               cmd_result;
  logic          [        ExecW-1:0]               cmd_executed;
  logic                                            cmd_refused;
  logic                                            read_done;
  logic                                            read_found;
  logic          [      RdWords-1:0][ApbDataW-1:0] rd_data;
  logic                                            ploam_ok;

  // Address decode
  logic                                            hit;
  logic          [     ApbDataW-1:0]               read_value;
  logic                                            arg_hit;
  logic                                            rd_hit;
  logic                                            overhead_hit;
  logic                                            counter_hit;
  logic          [CounterIndexW-1:0]               word_index;

  assign word_index = paddr[CounterIndexW+1:2];
  assign arg_hit = word_aligned && (paddr[ApbAddrW-1:4] == AddrCmdArg0[ApbAddrW-1:4]);
  assign rd_hit = word_aligned && (paddr[ApbAddrW-1:6] == AddrRdData0[ApbAddrW-1:6]) &&
      (32'(word_index) < RdWords);
  assign overhead_hit = word_aligned && (paddr[ApbAddrW-1:4] == AddrLiveOverhead0[ApbAddrW-1:4]);
  assign counter_hit = word_aligned && (paddr[ApbAddrW-1:6] == AddrCounter0[ApbAddrW-1:6]) &&
      (32'(word_index) < NumCounters);

  // Word selects that read zero past the last entry, so that an index beyond the array never
  // leaves its value to the synthesis tool
  logic [ApbDataW-1:0] rd_word;
  logic [   WordW-1:0] counter_word;

  always_comb begin
    rd_word = '0;
    for (int unsigned entry = 0; entry < RdWords; entry++) begin
      if (32'(word_index) == entry) rd_word = rd_data[entry];
    end
  end

  always_comb begin
    counter_word = '0;
    for (int unsigned entry = 0; entry < NumCounters; entry++) begin
      if (32'(word_index) == entry) counter_word = counter[entry];
    end
  end

  always_comb begin
    hit = 1'b1;
    read_value = '0;
    case (paddr)
      AddrId: read_value = IdValue;
      AddrStatus: begin
        read_value[0]   = init_done;
        read_value[1]   = commit_queued;
        read_value[4:2] = StatusCountW'(queue_count);
        read_value[5]   = read_done;
        read_value[6]   = read_found;
        read_value[7]   = quiet_busy;
      end
      AddrIrqStatus: read_value = ApbDataW'(irq_status);
      AddrIrqEnable: read_value = ApbDataW'(irq_enable);
      AddrCmdOp, AddrQuietReq, AddrPloamReq: read_value = '0;
      AddrCmdResult: begin
        read_value[1:0]  = cmd_result;
        read_value[15:8] = cmd_executed;
      end
      AddrQuietResult: begin
        read_value[1:0] = quiet_status;
        read_value[2]   = quiet_busy;
      end
      AddrFrame: read_value = {14'b0, last_map, frame};
      AddrResume: read_value = ApbDataW'({round_unfinished, turn_open, 6'b0, resume});
      AddrLevel: read_value = ApbDataW'(level);
      AddrMapCycles: read_value = {map_cycle_high, map_cycle_last};
      AddrQuantum: read_value = ApbDataW'(quantum);
      AddrLiveParam: read_value = {8'b0, sched.poll_interval, sched.min_grant};
      AddrLiveDeadline: read_value = ApbDataW'(sched.deadline);
      default: begin
        if (arg_hit) read_value = cmd_arg[paddr[3:2]];
        else if (rd_hit) read_value = rd_word;
        else if (overhead_hit) read_value = ApbDataW'(overhead[paddr[3:2]]);
        else if (counter_hit) read_value = ApbDataW'(counter_word);
        else hit = 1'b0;
      end
    endcase
  end

  // Writes with side effects
  logic cmd_write;
  logic quiet_write;
  logic ploam_write;
  logic error;

  assign cmd_write = write && (paddr == AddrCmdOp);
  assign quiet_write = write && (paddr == AddrQuietReq);
  assign ploam_write = write && (paddr == AddrPloamReq);

  assign error = !hit || (cmd_write && !push_ok) || (quiet_write && quiet_busy) ||
      (ploam_write && !ploam_ok);

  assign pslverr = access && error;
  assign prdata = (read && hit) ? read_value : '0;

  // Arguments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_arg <= '0;
    end else if (write && arg_hit) begin
      cmd_arg[paddr[3:2]] <= pwdata;
    end
  end

  // Events
  events_t                   events_all;
  logic    [NumCounters-1:0] event_pulse;
  logic    [        WordW:0] quiet_sum;

  assign events_all = events_rpt | events_hint | events_sweep | events_pk | events_emit;

  always_comb begin
    event_pulse                  = '0;
    event_pulse[EvDropCrc]       = events_all.drop_crc;
    event_pulse[EvDropUnprov]    = events_all.drop_unprov;
    event_pulse[EvDropNotReport] = events_all.drop_not_report;
    event_pulse[EvDropLate]      = events_all.drop_late;
    event_pulse[EvHintReject]    = events_all.hint_reject;
    event_pulse[EvHintDrop]      = events_all.hint_drop;
    event_pulse[EvQuietReject]   = (events_all.quiet_reject != '0);
    event_pulse[EvShortfall]     = events_all.shortfall;
    event_pulse[EvDeadlineMiss]  = events_all.deadline_miss;
    event_pulse[EvFallback]      = events_all.fallback;
    event_pulse[EvMapLost]       = events_all.map_lost;
    event_pulse[EvCmdRefused]    = cmd_refused;
  end

  // QUIET_REJECT adds up to two rejections a cycle and saturates on the carry
  assign quiet_sum = {1'b0, counter[EvQuietReject]} + (WordW + 1)'(events_all.quiet_reject);

  // Counters; the events in the cycle of a clearing write count after the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int unsigned index = 0; index < NumCounters; index++) begin
        if (write && counter_hit && (32'(word_index) == index)) begin
          counter[index] <= (index == EvQuietReject) ? WordW'(events_all.quiet_reject) :
              WordW'(event_pulse[index]);
        end else if (index == EvQuietReject) begin
          counter[index] <= quiet_sum[WordW] ? '1 : quiet_sum[WordW-1:0];
        end else if (event_pulse[index] && (counter[index] != '1)) begin
          counter[index] <= counter[index] + WordW'(1);
        end
      end
    end
  end

  // Interrupts; a new event wins over a clearing write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      if (write && (paddr == AddrIrqStatus)) begin
        irq_status <= (irq_status & ~pwdata[NumCounters-1:0]) | event_pulse;
      end else begin
        irq_status <= irq_status | event_pulse;
      end
      if (write && (paddr == AddrIrqEnable)) irq_enable <= pwdata[NumCounters-1:0];
      irq <= ((irq_status & irq_enable) != '0);
    end
  end

  // Map cycles and quantum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_cycle_last <= '0;
      map_cycle_high <= '0;
      quantum        <= '0;
    end else begin
      if (map_complete) map_cycle_last <= done_cycle;
      if (write && (paddr == AddrMapCycles)) begin
        map_cycle_high <= map_complete ? done_cycle : '0;
      end else if (map_complete && (done_cycle > map_cycle_high)) begin
        map_cycle_high <= done_cycle;
      end
      if (quantum_valid) quantum <= quantum_first;
    end
  end

  // Quiet-window requests
  //
  // The request goes to the window table in its access phase, unregistered, so that it is taken
  // in the frame of that cycle just like a port request. A register here would carry a write in
  // the last cycle of a frame across the strobe into the next frame.
  assign apb_qw_valid = quiet_write && !quiet_busy;
  assign apb_qw_req   = '{offset: pwdata[QuietOffsetW-1:0], words: pwdata[31:16]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_busy   <= 1'b0;
      quiet_status <= QuietAccepted;
    end else begin
      if (apb_qw_valid) begin
        quiet_busy <= 1'b1;
      end else if (apb_qw_done) begin
        quiet_busy <= 1'b0;
      end
      if (apb_qw_done) quiet_status <= apb_qw_status;
    end
  end

  olv_cfg_cmd #(
      .Config        (Config),
      .tc_request_t  (tc_request_t),
      .tc_response_t (tc_response_t),
      .onu_request_t (onu_request_t),
      .onu_response_t(onu_response_t)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (cmd_write),
      .push_op       (pwdata[OpW-1:0]),
      .push_args     (cmd_arg),
      .push_ok       (push_ok),
      .queue_count   (queue_count),
      .commit_queued (commit_queued),
      .result        (cmd_result),
      .executed      (cmd_executed),
      .refused       (cmd_refused),
      .read_done     (read_done),
      .read_found    (read_found),
      .rd_data       (rd_data),
      .phase         (phase),
      .phase_start   (phase_start),
      .strobe        (strobe),
      .init_done     (init_done),
      .drained       (drained),
      .commit_pending(commit_pending),
      .commit_done   (commit_done),
      .csw_tc_valid  (csw_tc_valid),
      .csw_tc_req    (csw_tc_req),
      .csw_tc_gnt    (csw_tc_gnt),
      .csw_tc_rvalid (csw_tc_rvalid),
      .cmd_tc_valid  (cmd_tc_valid),
      .cmd_tc_req    (cmd_tc_req),
      .cmd_tc_gnt    (cmd_tc_gnt),
      .cmd_tc_rvalid (cmd_tc_rvalid),
      .tc_rdata      (tc_rdata),
      .csw_onu_valid (csw_onu_valid),
      .csw_onu_req   (csw_onu_req),
      .csw_onu_gnt   (csw_onu_gnt),
      .csw_onu_rvalid(csw_onu_rvalid),
      .cmd_onu_valid (cmd_onu_valid),
      .cmd_onu_req   (cmd_onu_req),
      .cmd_onu_gnt   (cmd_onu_gnt),
      .cmd_onu_rvalid(cmd_onu_rvalid),
      .onu_rdata     (onu_rdata),
      .sched         (sched),
      .overhead      (overhead)
  );

  olv_cfg_ploam #(
      .Config(Config)
  ) u_ploam (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase           (phase),
      .strobe          (strobe),
      .last_map        (last_map),
      .tc_rvalid       (sweep_tc_rvalid),
      .tc_live         (tc_rdata.live),
      .onu_addr        (sweep_onu_addr),
      .onu_rvalid      (sweep_onu_rvalid),
      .onu_live_active (onu_rdata.live.active),
      .req_valid       (ploam_write),
      .req_onu         (pwdata[OnuW-1:0]),
      .req_ok          (ploam_ok),
      .sw_onu          (sw_ploam_onu),
      .sw_pending      (sw_ploam_pending),
      .sw_charge       (sw_ploam_charge),
      .sw_fixed        (sw_ploam_fixed),
      .pk_onu          (pk_ploam_onu),
      .pk_charged      (pk_ploam_charged),
      .pk_charged_fixed(pk_ploam_charged_fixed)
  );

  // Assertions
`ifndef SYNTHESIS
  olv_cfg_apb_enable_a :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  olv_cfg_apb_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  olv_cfg_apb_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // The reset is in the antecedent rather than a disable, because it releases on a clock edge
  olv_cfg_apb_no_wait_a :
  assert property (@(posedge clk) rst_n && psel && penable |-> pready);

  olv_cfg_apb_error_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access);

  olv_cfg_apb_read_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) !read |-> prdata == '0);

  // A quiet request reaches the window table in its own access phase
  olv_cfg_quiet_in_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_qw_valid |-> write && paddr == AddrQuietReq);

  olv_cfg_quiet_one_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_qw_valid |=> !apb_qw_valid);

  olv_cfg_quiet_done_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_qw_done |-> quiet_busy);

  olv_cfg_queue_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= Config.cmd_depth);

  olv_cfg_irq_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      (irq_status & irq_enable) != '0
  ));

  olv_cfg_quiet_reject_two_a :
  assert property (@(posedge clk) disable iff (!rst_n) events_all.quiet_reject <= 2'd2);

  // Counts are merged by OR, so only the packer may send quiet rejections
  olv_cfg_quiet_reject_source_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_rpt.quiet_reject == '0 && events_hint.quiet_reject == '0 &&
      events_sweep.quiet_reject == '0 && events_emit.quiet_reject == '0);

  olv_cfg_quiet_reject_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write && counter_hit && 32'(word_index) == EvQuietReject) |=>
      counter[EvQuietReject] == $past(
      sat_word(32'(counter[EvQuietReject]) + 32'(events_all.quiet_reject))
  ));
`endif

endmodule
