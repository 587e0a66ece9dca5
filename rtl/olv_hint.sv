// Schedule-hint port (co build)
//
// An accepted hint is registered once, and in the next cycle its target map is taken from the
// frame number, which by then belongs to the acceptance cycle even when that was the strobe's.
// A hint with an offset outside 2 to 4 is counted and dropped there; any other is written blind
// into the hint lane of its target map modulo 4, through a queue of hint_depth entries.

module olv_hint
  import olv_pkg::*;
#(
    parameter olv_config_t Config       = DefaultConfig,
    parameter type         tc_request_t = olv_pkg::tc_req_t
) (
    input logic clk,
    input logic rst_n,

    // Frame sequence
    input logic              enable,
    // verilator lint_off UNUSEDSIGNAL
    input logic [FrameW-1:0] frame,
    // verilator lint_on UNUSEDSIGNAL

    // Hint port
    input  logic  hint_valid,
    output logic  hint_ready,
    input  hint_t hint,

    // T-CONT SRAM
    output logic        tc_valid,
    output tc_request_t tc_req,
    input  logic        tc_gnt,

    output logic    drained,
    output events_t events
);

  localparam int unsigned Depth = (Config.hint_depth > 0) ? Config.hint_depth : 1;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned OccW = $clog2(Depth + 1) + 1;
  localparam logic [SlotW-1:0] SlotMask = SlotW'(Config.num_tcont - 1);
  localparam logic [2:0] OffsetMin = 3'd2;
  localparam logic [2:0] OffsetMax = 3'd4;
  localparam int unsigned LaneW = $clog2(HintSlots);

  typedef struct packed {
    logic [LaneW-1:0] lane;
    logic [SlotW-1:0] slot;
    hint_rec_t        rec;
  } entry_t;

  // Arrival register
  logic  taken;
  logic  arrival_valid;
  hint_t arrival;

  assign taken = hint_valid && hint_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid <= 1'b0;
    end else begin
      arrival_valid <= taken;
    end
  end

  always_ff @(posedge clk) begin
    if (taken) arrival <= hint;
  end

  // Target map
  logic              in_range;
  logic              accept;
  logic   [TagW-1:0] target;
  entry_t            incoming;

  assign in_range = (arrival.offset >= OffsetMin) && (arrival.offset <= OffsetMax);
  assign accept = arrival_valid && in_range;
  assign target = frame[TagW-1:0] + TagW'(arrival.offset);
  assign incoming = '{
          lane: target[LaneW-1:0],
          slot: arrival.alloc_id[SlotW-1:0] & SlotMask,
          rec: '{valid: 1'b1, alloc_id: arrival.alloc_id, frame: target, words: arrival.words}
      };

  // Queue
  entry_t [Depth-1:0] queue;
  logic   [Depth-1:0] queue_valid;
  logic   [ PtrW-1:0] read_ptr;
  logic   [ PtrW-1:0] write_ptr;
  logic               empty;
  logic               full;
  logic               bypass;
  logic               push;
  logic               pop;
  entry_t             head;
  logic   [ OccW-1:0] occupancy;

  assign empty = !queue_valid[read_ptr];
  assign full = queue_valid[write_ptr];
  assign bypass = accept && empty && tc_gnt;
  assign push = accept && !bypass;
  assign pop = !empty && tc_gnt;
  assign head = empty ? incoming : queue[read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= '0;
      read_ptr    <= '0;
      write_ptr   <= '0;
    end else begin
      if (pop) begin
        queue_valid[read_ptr] <= 1'b0;
        read_ptr <= step(read_ptr);
      end
      if (push) begin
        queue_valid[write_ptr] <= 1'b1;
        write_ptr <= step(write_ptr);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) queue[write_ptr] <= incoming;
  end

  // Room for the hint in the arrival register as well as a new one
  assign occupancy  = OccW'($countones(queue_valid)) + OccW'(arrival_valid);
  assign hint_ready = enable && (32'(occupancy) < Depth);

  // Blind write of the hint lane
  always_comb begin
    tc_req = '0;
    tc_req.slot = head.slot;
    tc_req.lane_we = TcLanes'(1) << (LaneHint0 + 32'(head.lane));
    tc_req.wdata.hint = {HintSlots{head.rec}};
  end

  assign tc_valid = !empty || accept;

  // Drained once nothing from an earlier frame waits; an entry is marked at the first frame change
  // after it was queued and stays marked however many frames pass
  logic [FrameW-1:0] frame_q;
  logic              frame_moved;
  logic [ Depth-1:0] queue_old;

  assign frame_moved = (frame != frame_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q   <= '0;
      queue_old <= '0;
    end else begin
      frame_q <= frame;
      if (frame_moved) queue_old <= queue_valid;
      if (push) queue_old[write_ptr] <= 1'b0;
    end
  end

  assign drained = ((queue_valid & queue_old) == '0);

  always_comb begin
    events = '0;
    events.hint_reject = arrival_valid && !in_range;
  end

  function automatic logic [PtrW-1:0] step(input logic [PtrW-1:0] pointer);
    return (32'(pointer) == Depth - 1) ? '0 : pointer + PtrW'(1);
  endfunction

  // Assertions
`ifndef SYNTHESIS
  logic        prev_waiting;
  tc_request_t prev_req;
  logic        prev_offered;
  hint_t       prev_hint;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_waiting <= 1'b0;
      prev_req     <= '0;
      prev_offered <= 1'b0;
      prev_hint    <= '0;
    end else begin
      prev_waiting <= tc_valid && !tc_gnt;
      prev_req     <= tc_req;
      prev_offered <= hint_valid && !hint_ready;
      prev_hint    <= hint;
    end
  end

  olv_hint_no_loss_a :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop);

  olv_hint_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_gnt |-> tc_valid);

  olv_hint_request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_waiting |-> tc_valid && tc_req == prev_req);

  olv_hint_port_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_offered |-> hint_valid && hint == prev_hint);
`endif

endmodule
