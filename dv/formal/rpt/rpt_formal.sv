// Formal harness of the allocation-status intake at 4 T-CONTs, granted as the memory's blind path
// grants it

module rpt_formal
  import olv_pkg::*;
(
    input logic clk,

    input logic    intake_en,
    input logic    frame_parity,
    input logic    st_valid,
    input status_t status
);

  localparam olv_config_t Config = '{
      num_tcont: 4,
      num_onu: 2,
      frame_words: 64,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 2,
      ploam_depth: 8,
      max_rounds: 4,
      build: BuildSr
  };

  // Reset in the first cycle
  logic [1:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = (age != 2'd0);

  // Intake, granted whenever it asks
  logic    tc_valid;
  tc_req_t tc_req;
  logic    tc_gnt;
  events_t events;

  assign tc_gnt = tc_valid;

  olv_rpt #(
      .Config(Config)
  ) u_rpt (
      .clk         (clk),
      .rst_n       (rst_n),
      .intake_en   (intake_en),
      .frame_parity(frame_parity),
      .st_valid    (st_valid),
      .status      (status),
      .tc_valid    (tc_valid),
      .tc_req      (tc_req),
      .tc_gnt      (tc_gnt),
      .events      (events)
  );

  // Expected record of an arrival
  stat_rec_t             status_rec;
  logic      [SlotW-1:0] status_slot;

  assign status_rec = '{
          valid: 1'b1,
          alloc_id: status.alloc_id,
          frame: status.frame[TagW-1:0],
          dbru: status.dbru && !status.crc_fail,
          bufocc: (32'(status.bufocc) > 65535) ? 16'hffff : status.bufocc[WordW-1:0],
          words: status.words
      };
  assign status_slot = SlotW'(32'(status.alloc_id) % Config.num_tcont);

  // The arrival of the last cycle, accepted or not in this one
  logic                  arrived;
  logic                  arrived_crc;
  stat_rec_t             arrived_rec;
  logic      [SlotW-1:0] arrived_slot;
  logic                  accept;
  logic                  write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived <= 1'b0;
    end else begin
      arrived <= st_valid;
    end
    arrived_crc  <= status.crc_fail;
    arrived_rec  <= status_rec;
    arrived_slot <= status_slot;
  end

  assign accept = arrived && intake_en;
  assign write  = tc_valid && tc_gnt;

  logic parity_q;
  logic write_q;

  always_ff @(posedge clk) begin
    parity_q <= frame_parity;
    write_q  <= rst_n && write;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // A write exactly for an accepted record, in the cycle after its arrival
      assert (write == accept);

      // To its slot, in the status lane of the parity of this cycle only, with its fields
      if (write) begin
        assert (tc_req.slot == arrived_slot);
        assert (tc_req.lane_we == (TcLanes'(1) << (LaneStat0 + 32'(frame_parity))));
        assert (tc_req.wdata.stat[frame_parity] == arrived_rec);
      end

      // A failed CRC counts once, on acceptance, and nothing else counts here
      assert (events.drop_crc == (accept && arrived_crc));
      assert ((events & ~events_t'('{drop_crc: 1'b1, default: 1'b0})) == '0);

      // Reachable: back-to-back writes, a write across a parity change into each lane, and a
      // dropped report
      cover (write && write_q);
      cover (write && frame_parity != parity_q && frame_parity);
      cover (write && frame_parity != parity_q && !frame_parity);
      cover (write && arrived_crc && arrived_rec.bufocc == 16'hffff);
    end
  end

endmodule
