// Formal harness of the allocation-status intake at 4 T-CONTs, with one tracked record and an
// arbiter that may hold back the grant while the queue has room

module rpt_formal
  import olv_pkg::*;
(
    input logic clk,

    input logic    intake_en,
    input logic    frame_parity,
    input logic    st_valid,
    input status_t status,
    input logic    tc_gnt,

    // Chooses the record that is tracked
    input logic pick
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
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned WaitW = 3;

  // Reset in the first cycle
  logic [1:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = (age != 2'd0);

  // Intake
  logic    tc_valid;
  tc_req_t tc_req;
  logic    drained;
  events_t events;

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
      .drained     (drained),
      .events      (events)
  );

  // Records accepted and not yet written, before this cycle's arrival
  logic             arrived;
  logic             arrived_crc;
  logic             accept;
  logic             write;
  logic [WaitW-1:0] waiting;
  logic [WaitW-1:0] outstanding;
  logic [WaitW-1:0] old;
  logic             parity_q;
  logic             parity_change;

  assign accept = arrived && intake_en;
  assign write = tc_valid && tc_gnt;
  assign outstanding = waiting + WaitW'(accept);
  assign parity_change = (frame_parity != parity_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived  <= 1'b0;
      waiting  <= '0;
      old      <= '0;
      parity_q <= 1'b0;
    end else begin
      arrived  <= st_valid;
      waiting  <= outstanding - WaitW'(write);
      parity_q <= frame_parity;
      // Records queued before a parity change are the old ones, and they leave first
      if (parity_change) begin
        old <= waiting - WaitW'(write && waiting != '0);
      end else begin
        old <= old - WaitW'(write && old != '0);
      end
    end
    arrived_crc <= status.crc_fail;
  end

  // Arbiter: a grant only to a request, held back only while the queue has room
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!tc_gnt || tc_valid);
      assume (tc_gnt || !tc_valid || outstanding <= QueueDepth);
    end
  end

  // Expected write of a record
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

  // Tracked record: picked on arrival, followed from its acceptance to its write
  logic                  candidate;
  stat_rec_t             tracked_rec;
  logic      [SlotW-1:0] tracked_slot;
  logic                  tracked_parity;
  logic                  tracking;
  logic                  live;
  logic      [WaitW-1:0] ahead;
  logic      [WaitW-1:0] live_ahead;
  logic                  live_parity;
  logic                  tracked_write;

  assign live = (candidate && accept) || tracking;
  assign live_ahead = tracking ? ahead : waiting;
  assign live_parity = tracking ? tracked_parity : frame_parity;
  assign tracked_write = live && write && (live_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate <= 1'b0;
      tracking  <= 1'b0;
    end else begin
      candidate <= st_valid && pick && !live && !candidate;
      if (st_valid && pick && !live && !candidate) begin
        tracked_rec  <= status_rec;
        tracked_slot <= status_slot;
      end
      tracking <= live && !tracked_write;
      if (live && !tracked_write) begin
        ahead          <= live_ahead - WaitW'(write);
        tracked_parity <= live_parity;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // A request exactly while a record waits, and never more waiting than the queue holds
      assert (tc_valid == (outstanding != '0));
      assert (32'(waiting) <= QueueDepth);
      assert (!(u_rpt.push && u_rpt.full && !u_rpt.pop));

      // The tracked record is written once, after the ones accepted before it, in the status
      // lane of its arrival parity and with its fields
      if (live) begin
        assert (live_ahead < outstanding);
      end
      if (tracked_write) begin
        assert (tc_req.slot == tracked_slot);
        assert (tc_req.lane_we == (TcLanes'(1) << (LaneStat0 + 32'(live_parity))));
        assert (tc_req.wdata.stat[live_parity] == tracked_rec);
      end

      // Drained exactly when no record from an earlier frame waits
      assert (old <= waiting);
      assert (drained == (old == '0));

      // A failed CRC counts once, on acceptance, and nothing else counts here
      assert (events.drop_crc == (accept && arrived_crc));
      assert ((events & ~events_t'('{drop_crc: 1'b1, default: 1'b0})) == '0);

      // Reachable: a tracked record behind two others, one written straight away, and a full queue
      // across a parity change
      cover (tracked_write && tracking && !accept && 32'(u_rpt.queue_valid) == 3);
      cover (tracked_write && !tracking);
      cover (!drained && parity_change && 32'(waiting) == QueueDepth);
    end
  end

endmodule
