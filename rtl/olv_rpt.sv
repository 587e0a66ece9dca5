// Allocation-status intake
//
// Every record is registered once on arrival and tagged in the next cycle with the frame parity,
// which by then belongs to the arrival cycle even when that cycle was the strobe's. The tagged
// record is written blind into the status lane of its parity in that same cycle. The T-CONT SRAM
// grants the intake's blind write whenever it is requested, so nothing is held here.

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

    output events_t events
);

  localparam logic [SlotW-1:0] SlotMask = SlotW'(Config.num_tcont - 1);
  localparam logic [BufOccW-1:0] BufOccMax = BufOccW'((1 << WordW) - 1);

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

  // Blind write of the status lane of the arrival parity
  logic accept;

  assign accept   = arrival_valid && intake_en;
  assign tc_valid = accept;

  always_comb begin
    tc_req = '0;
    tc_req.slot = arrival_rec.alloc_id[SlotW-1:0] & SlotMask;
    tc_req.lane_we = TcLanes'(1) << (LaneStat0 + 32'(frame_parity));
    tc_req.wdata.stat = {arrival_rec, arrival_rec};
  end

  always_comb begin
    events = '0;
    events.drop_crc = accept && arrival_crc;
  end

  // Assertions
`ifndef SYNTHESIS
  logic      model_arrived;
  status_t   model_status;
  logic      model_accept;
  stat_rec_t model_rec;
  events_t   model_events;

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
  assign model_rec = '{
          valid: 1'b1,
          alloc_id: model_status.alloc_id,
          frame: model_status.frame[TagW-1:0],
          dbru: model_status.dbru && !model_status.crc_fail,
          bufocc: (32'(model_status.bufocc) > 32'hffff) ? '1 : WordW'(model_status.bufocc),
          words: model_status.words
      };

  always_comb begin
    model_events          = '0;
    model_events.drop_crc = model_accept && model_status.crc_fail;
  end

  // Nothing is queued, so the SRAM must take the write in its cycle
  olv_rpt_granted_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_valid |-> tc_gnt);

  olv_rpt_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_gnt |-> tc_valid);

  olv_rpt_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_valid == model_accept);

  olv_rpt_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_valid |-> tc_req.slot == SlotW'(32'(model_status.alloc_id) % Config.num_tcont) &&
      tc_req.lane_we == (TcLanes'(1) << (LaneStat0 + 32'(frame_parity))) &&
      tc_req.wdata.stat[frame_parity] == model_rec);

  olv_rpt_drop_crc_a :
  assert property (@(posedge clk) disable iff (!rst_n) events == model_events);
`endif

endmodule
