// Allocation-status intake
//
// Every record is registered once on arrival and tagged in the next cycle with the frame parity,
// which by then belongs to the arrival cycle even when that cycle was the strobe's. The tagged
// record is written blind into the status lane of its parity, straight away when the queue is
// empty and granted, or through a two-entry queue otherwise. Intake has the top SRAM priority,
// so the queue only covers a grant that the arbiter could not give.

module olv_rpt
  import olv_pkg::*;
#(
    parameter olv_config_t Config       = DefaultConfig,
    parameter type         tc_request_t = olv_pkg::tc_req_t
) (
    input logic clk,
    input logic rst_n,

    // Frame sequence
    input logic intake_en,
    input logic frame_parity,

    // Upstream framer
    input logic    st_valid,
    input status_t status,

    // T-CONT SRAM
    output logic        tc_valid,
    output tc_request_t tc_req,
    input  logic        tc_gnt,

    output logic    drained,
    output events_t events
);

  localparam int unsigned Depth = 2;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam logic [SlotW-1:0] SlotMask = SlotW'(Config.num_tcont - 1);
  localparam logic [BufOccW-1:0] BufOccMax = BufOccW'((1 << WordW) - 1);

  typedef struct packed {
    logic             parity;
    logic [SlotW-1:0] slot;
    stat_rec_t        rec;
  } entry_t;

  // Arrival register
  logic      arrival_valid;
  logic      arrival_crc;
  stat_rec_t arrival_rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid <= 1'b0;
    end else begin
      arrival_valid <= st_valid;
    end
  end

  // A failed CRC keeps the word count for monitoring but drops the report
  always_ff @(posedge clk) begin
    if (st_valid) begin
      arrival_crc <= status.crc_fail;
      arrival_rec <= '{
          valid: 1'b1,
          alloc_id: status.alloc_id,
          frame: status.frame[TagW-1:0],
          dbru: status.dbru && !status.crc_fail,
          bufocc: (status.bufocc > BufOccMax) ? '1 : status.bufocc[WordW-1:0],
          words: status.words
      };
    end
  end

  // Tag with the parity of the arrival frame
  logic   accept;
  entry_t incoming;

  assign accept = arrival_valid && intake_en;
  assign incoming = '{
          parity: frame_parity,
          slot: arrival_rec.alloc_id[SlotW-1:0] & SlotMask,
          rec: arrival_rec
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
        read_ptr <= read_ptr + PtrW'(1);
      end
      if (push) begin
        queue_valid[write_ptr] <= 1'b1;
        write_ptr <= write_ptr + PtrW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) queue[write_ptr] <= incoming;
  end

  // Blind write of the status lane
  always_comb begin
    tc_req = '0;
    tc_req.slot = head.slot;
    tc_req.lane_we = TcLanes'(1) << (LaneStat0 + 32'(head.parity));
    tc_req.wdata.stat = {head.rec, head.rec};
  end

  assign tc_valid = !empty || accept;

  // Drained once nothing from an earlier frame waits; an entry is marked at the first parity change
  // after it was queued and stays marked however many frames pass
  logic             parity_q;
  logic [Depth-1:0] queue_old;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q  <= 1'b0;
      queue_old <= '0;
    end else begin
      parity_q <= frame_parity;
      if (frame_parity != parity_q) queue_old <= queue_valid;
      if (push) queue_old[write_ptr] <= 1'b0;
    end
  end

  assign drained = ((queue_valid & queue_old) == '0);

  always_comb begin
    events = '0;
    events.drop_crc = accept && arrival_crc;
  end

  // Assertions
`ifndef SYNTHESIS
  logic        prev_waiting;
  tc_request_t prev_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_waiting <= 1'b0;
      prev_req     <= '0;
    end else begin
      prev_waiting <= tc_valid && !tc_gnt;
      prev_req     <= tc_req;
    end
  end

  olv_rpt_no_loss_a :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop);

  olv_rpt_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_gnt |-> tc_valid);

  olv_rpt_request_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_waiting |-> tc_valid && tc_req == prev_req);

  // Reference model: the records accepted and not yet written, oldest first
  localparam int unsigned ModelDepth = Depth + 1;
  localparam int unsigned ModelPtrW = $clog2(ModelDepth);

  logic                        model_arrived;
  status_t                     model_status;
  logic                        model_accept;
  logic                        model_write;
  entry_t                      model_incoming;
  entry_t                      model_ring     [ModelDepth];
  entry_t                      model_head;
  logic        [ModelPtrW-1:0] model_read;
  logic        [ModelPtrW-1:0] model_put;
  logic                        model_push;
  logic                        model_pop;
  int unsigned                 model_count;
  int unsigned                 model_old;
  logic                        model_parity;
  logic        [    WordW-1:0] model_bufocc;
  events_t                     model_events;

  function automatic logic [ModelPtrW-1:0] model_next(input logic [ModelPtrW-1:0] ptr);
    return (32'(ptr) == ModelDepth - 1) ? '0 : ptr + ModelPtrW'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_arrived <= 1'b0;
    end else begin
      model_arrived <= st_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (st_valid) model_status <= status;
  end

  assign model_accept = model_arrived && intake_en;
  assign model_bufocc = (32'(model_status.bufocc) > 32'hffff) ? '1 : WordW'(model_status.bufocc);
  assign model_write = tc_valid && tc_gnt;
  assign model_incoming = '{
          parity: frame_parity,
          slot: SlotW'(32'(model_status.alloc_id) % Config.num_tcont),
          rec: '{
              valid: 1'b1,
              alloc_id: model_status.alloc_id,
              frame: model_status.frame[TagW-1:0],
              dbru: model_status.dbru && !model_status.crc_fail,
              bufocc: model_bufocc,
              words: model_status.words
          }
      };
  assign model_head = (model_count == 0) ? model_incoming : model_ring[model_read];
  assign model_push = model_accept && !(model_write && model_count == 0);
  assign model_pop = model_write && model_count != 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_read   <= '0;
      model_put    <= '0;
      model_count  <= 0;
      model_old    <= 0;
      model_parity <= 1'b0;
    end else begin
      if (model_pop) model_read <= model_next(model_read);
      if (model_push) model_put <= model_next(model_put);
      model_count  <= model_count + 32'(model_push) - 32'(model_pop);
      model_parity <= frame_parity;
      // Records waiting at a parity change are old, and they are written first
      if (frame_parity != model_parity) begin
        model_old <= model_count - 32'(model_pop);
      end else begin
        model_old <= model_old - 32'(model_write && model_old != 0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (model_push) model_ring[model_put] <= model_incoming;
  end

  olv_rpt_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_valid == (model_count != 0 || model_accept));

  olv_rpt_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= Depth);

  olv_rpt_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_write |-> tc_req.slot == model_head.slot &&
      tc_req.lane_we == (TcLanes'(1) << (LaneStat0 + 32'(model_head.parity))) &&
      tc_req.wdata.stat[model_head.parity] == model_head.rec);

  olv_rpt_drained_a :
  assert property (@(posedge clk) disable iff (!rst_n) drained == (model_old == 0));

  always_comb begin
    model_events          = '0;
    model_events.drop_crc = model_accept && model_status.crc_fail;
  end

  olv_rpt_drop_crc_a :
  assert property (@(posedge clk) disable iff (!rst_n) events == model_events);
`endif

endmodule
