// Commit and initialization sweeps
//
// The commit phase copies every shadow lane of both SRAMs to its live lane, with reads and writes
// interleaved on the sweep ports and a short FIFO between them, and gives a slot whose identity
// changes a fresh state lane. After reset the same ports write every slot to its reset state, and
// init_done rises once those writes have settled.

module olv_cfg_commit
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig,
    parameter type tc_request_t = olv_pkg::tc_req_t,
    parameter type tc_response_t = olv_pkg::tc_entry_t,
    parameter type onu_request_t = olv_pkg::onu_req_t,
    parameter type onu_response_t = olv_pkg::onu_entry_t
) (
    input logic clk,
    input logic rst_n,

    // Frame sequence
    input  phase_e phase,
    input  logic   phase_start,
    output logic   init_done,
    output logic   commit_start,
    output logic   commit_active,
    output logic   commit_done,

    // T-CONT SRAM
    output logic         csw_tc_valid,
    output tc_request_t  csw_tc_req,
    input  logic         csw_tc_gnt,
    input  logic         csw_tc_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  tc_response_t tc_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // ONU SRAM
    output logic          csw_onu_valid,
    output onu_request_t  csw_onu_req,
    input  logic          csw_onu_gnt,
    input  logic          csw_onu_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  onu_response_t onu_rdata
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned TcCountW = SlotW + 1;
  localparam int unsigned OnuCountW = OnuW + 1;
  localparam int unsigned SweepDepth = 3;
  localparam int unsigned SweepPtrW = 2;
  localparam int unsigned SweepCountW = 3;
  localparam int unsigned SettleCycles = ReadLatency + 1;
  localparam int unsigned SettleW = 2;
  localparam int unsigned PollPhaseW = 3;
  // A slot whose identity changes gets a fresh state lane only. Its status and hint lanes may
  // already hold a record or hint accepted in this frame, which the sweeps check against the live
  // Alloc-ID when they consume it, so the commit leaves them to their own writers.
  localparam logic [TcLanes-1:0] ResetLanes = TcLanes'(1 << LaneState);

  // Shadow copy read by the commit sweep, with the reset decision
  typedef struct packed {
    logic     renew;
    tc_conf_t conf;
  } tc_copy_t;

  // Parts of the ONU entry that the commit sweep writes back as it reads them
  typedef struct packed {
    onu_conf_t shadow;
    onu_list_t list;
  } onu_copy_t;

  function automatic logic [SweepPtrW-1:0] next_sweep_ptr(input logic [SweepPtrW-1:0] ptr);
    return (32'(ptr) == SweepDepth - 1) ? '0 : ptr + SweepPtrW'(1);
  endfunction

  // The pointers never pass the last entry; the guard keeps the read inside the array all the same
  function automatic logic [SweepPtrW-1:0] sweep_index(input logic [SweepPtrW-1:0] ptr);
    return (32'(ptr) < SweepDepth) ? ptr : '0;
  endfunction

  // Poll ages start from the slot's low bits
  function automatic tc_state_t reset_state(input logic [PollPhaseW-1:0] slot_low);
    tc_state_t state;
    state          = '0;
    state.poll_age = PollW'(slot_low);
    return state;
  endfunction

  // Sweep state
  logic                       init_active;
  logic                       init_writes_done;
  logic     [    SettleW-1:0] settle;
  logic                       commit_end;

  // T-CONT sweep
  tc_copy_t [ SweepDepth-1:0] tc_fifo;
  logic     [  SweepPtrW-1:0] tc_fifo_head;
  logic     [  SweepPtrW-1:0] tc_fifo_tail;
  logic     [SweepCountW-1:0] tc_fifo_count;
  logic     [SweepCountW-1:0] tc_in_flight;
  logic     [   TcCountW-1:0] tc_next_read;
  logic     [   TcCountW-1:0] tc_next_write;
  logic                       tc_reads_left;
  logic                       tc_writes_left;
  logic                       tc_init_write;
  logic                       tc_copy_write;
  logic                       tc_copy_read;
  tc_copy_t                   tc_copy;
  logic                       identity_change;

  assign tc_reads_left = (32'(tc_next_read) < Config.num_tcont);
  assign tc_writes_left = (32'(tc_next_write) < Config.num_tcont);
  assign tc_copy = tc_fifo[sweep_index(tc_fifo_head)];
  assign identity_change = (tc_rdata.shadow.valid != tc_rdata.live.valid) ||
      (tc_rdata.shadow.alloc_id != tc_rdata.live.alloc_id) ||
      (tc_rdata.shadow.onu != tc_rdata.live.onu) || (tc_rdata.shadow.src != tc_rdata.live.src);

  // Writes go first so that read results never pile up
  assign tc_init_write = init_active && tc_writes_left;
  assign tc_copy_write = commit_active && (tc_fifo_count != '0);
  assign tc_copy_read = commit_active && !tc_copy_write && tc_reads_left &&
      (32'(tc_in_flight) < SweepDepth);

  assign csw_tc_valid = tc_init_write || tc_copy_write || tc_copy_read;

  always_comb begin
    csw_tc_req = '0;
    csw_tc_req.slot = SlotW'(tc_copy_read ? tc_next_read : tc_next_write);
    csw_tc_req.wdata.state = reset_state(tc_next_write[PollPhaseW-1:0]);
    if (tc_init_write) begin
      csw_tc_req.lane_we = '1;
    end else if (tc_copy_write) begin
      csw_tc_req.lane_we = (TcLanes'(1) << LaneLive) | (tc_copy.renew ? ResetLanes : '0);
      csw_tc_req.wdata.live = tc_copy.conf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_fifo       <= '0;
      tc_fifo_head  <= '0;
      tc_fifo_tail  <= '0;
      tc_fifo_count <= '0;
      tc_in_flight  <= '0;
      tc_next_read  <= '0;
      tc_next_write <= '0;
    end else begin
      if (commit_start) begin
        tc_next_read  <= '0;
        tc_next_write <= '0;
      end else if (csw_tc_gnt) begin
        if (tc_copy_read) tc_next_read <= tc_next_read + TcCountW'(1);
        else tc_next_write <= tc_next_write + TcCountW'(1);
      end

      if (csw_tc_rvalid) begin
        tc_fifo[tc_fifo_tail] <= '{renew: identity_change, conf: tc_rdata.shadow};
        tc_fifo_tail <= next_sweep_ptr(tc_fifo_tail);
      end
      if (tc_copy_write && csw_tc_gnt) tc_fifo_head <= next_sweep_ptr(tc_fifo_head);

      tc_fifo_count <= tc_fifo_count + SweepCountW'(csw_tc_rvalid) -
          SweepCountW'(tc_copy_write && csw_tc_gnt);
      tc_in_flight <= tc_in_flight + SweepCountW'(tc_copy_read && csw_tc_gnt) -
          SweepCountW'(tc_copy_write && csw_tc_gnt);
    end
  end

  // ONU sweep; the list half of the entry is written back with the live copy, since the two
  // share one RAM
  onu_copy_t [ SweepDepth-1:0] onu_fifo;
  onu_copy_t                   onu_copy;
  logic      [  SweepPtrW-1:0] onu_fifo_head;
  logic      [  SweepPtrW-1:0] onu_fifo_tail;
  logic      [SweepCountW-1:0] onu_fifo_count;
  logic      [SweepCountW-1:0] onu_in_flight;
  logic      [  OnuCountW-1:0] onu_next_read;
  logic      [  OnuCountW-1:0] onu_next_write;
  logic                        onu_reads_left;
  logic                        onu_writes_left;
  logic                        onu_init_write;
  logic                        onu_copy_write;
  logic                        onu_copy_read;

  assign onu_copy = onu_fifo[sweep_index(onu_fifo_head)];

  assign onu_reads_left = (32'(onu_next_read) < Config.num_onu);
  assign onu_writes_left = (32'(onu_next_write) < Config.num_onu);

  assign onu_init_write = init_active && onu_writes_left;
  assign onu_copy_write = commit_active && (onu_fifo_count != '0);
  assign onu_copy_read = commit_active && !onu_copy_write && onu_reads_left &&
      (32'(onu_in_flight) < SweepDepth);

  assign csw_onu_valid = onu_init_write || onu_copy_write || onu_copy_read;

  always_comb begin
    csw_onu_req = '0;
    csw_onu_req.onu = OnuW'(onu_copy_read ? onu_next_read : onu_next_write);
    if (onu_init_write) begin
      csw_onu_req.lane_we = '1;
    end else if (onu_copy_write) begin
      csw_onu_req.lane_we = '1;
      csw_onu_req.wdata.shadow = onu_copy.shadow;
      csw_onu_req.wdata.live = onu_copy.shadow;
      csw_onu_req.wdata.list = onu_copy.list;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      onu_fifo       <= '0;
      onu_fifo_head  <= '0;
      onu_fifo_tail  <= '0;
      onu_fifo_count <= '0;
      onu_in_flight  <= '0;
      onu_next_read  <= '0;
      onu_next_write <= '0;
    end else begin
      if (commit_start) begin
        onu_next_read  <= '0;
        onu_next_write <= '0;
      end else if (csw_onu_gnt) begin
        if (onu_copy_read) onu_next_read <= onu_next_read + OnuCountW'(1);
        else onu_next_write <= onu_next_write + OnuCountW'(1);
      end

      if (csw_onu_rvalid) begin
        onu_fifo[onu_fifo_tail] <= '{shadow: onu_rdata.shadow, list: onu_rdata.list};
        onu_fifo_tail <= next_sweep_ptr(onu_fifo_tail);
      end
      if (onu_copy_write && csw_onu_gnt) onu_fifo_head <= next_sweep_ptr(onu_fifo_head);

      onu_fifo_count <= onu_fifo_count + SweepCountW'(csw_onu_rvalid) -
          SweepCountW'(onu_copy_write && csw_onu_gnt);
      onu_in_flight <= onu_in_flight + SweepCountW'(onu_copy_read && csw_onu_gnt) -
          SweepCountW'(onu_copy_write && csw_onu_gnt);
    end
  end

  // Sweep control
  assign commit_start = phase_start && (phase == PhCommit);
  assign commit_end = commit_active && !tc_writes_left && !onu_writes_left;
  assign init_writes_done = init_active && !tc_writes_left && !onu_writes_left;

  // The first command may write a slot the sweep has just written, so init_done waits out the
  // SRAM's write history to keep a single writer per lane in that window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active   <= 1'b1;
      settle        <= '0;
      init_done     <= 1'b0;
      commit_active <= 1'b0;
      commit_done   <= 1'b0;
    end else begin
      if (init_writes_done) init_active <= 1'b0;
      if (!init_active && !init_done) begin
        settle <= settle + SettleW'(1);
        if (32'(settle) == SettleCycles - 1) init_done <= 1'b1;
      end

      commit_done <= commit_end;
      if (commit_start) commit_active <= 1'b1;
      else if (commit_end) commit_active <= 1'b0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_cfg_cmd_init_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_active && commit_active));

  olv_cfg_cmd_tc_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tc_init_write, tc_copy_write, tc_copy_read}
  ));

  olv_cfg_cmd_onu_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {onu_init_write, onu_copy_write, onu_copy_read}
  ));

  olv_cfg_cmd_tc_fifo_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(tc_fifo_count) <= SweepDepth && tc_fifo_count <= tc_in_flight);

  olv_cfg_cmd_onu_fifo_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(onu_fifo_count) <= SweepDepth && onu_fifo_count <= onu_in_flight);

  olv_cfg_cmd_tc_rvalid_a :
  assert property (@(posedge clk) disable iff (!rst_n) csw_tc_rvalid |-> commit_active);

  olv_cfg_cmd_onu_rvalid_a :
  assert property (@(posedge clk) disable iff (!rst_n) csw_onu_rvalid |-> commit_active);

  olv_cfg_cmd_tc_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_end |-> tc_in_flight == '0 && onu_in_flight == '0);
`endif

endmodule
