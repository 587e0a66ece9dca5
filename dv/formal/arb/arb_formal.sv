// Formal harness of the two SRAM arbiters as the memory block uses them, at 4 T-CONTs and 2 ONUs

module arb_formal
  import olv_pkg::*;
(
    input logic clk,

    input logic     [ TcReqs-1:0] tc_valid,
    input tc_req_t  [ TcReqs-1:0] tc_req,
    input logic     [OnuReqs-1:0] onu_valid,
    input onu_req_t [OnuReqs-1:0] onu_req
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
      build: BuildCo
  };
  localparam int unsigned TcAddrW = $clog2(Config.num_tcont);
  localparam int unsigned OnuAddrW = $clog2(Config.num_onu);

  // Reset in the first cycle
  logic [1:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = (age != 2'd0);

  // Memory block
  logic       [ TcReqs-1:0] tc_gnt;
  logic       [ TcReqs-1:0] tc_rvalid;
  tc_entry_t                tc_rdata;
  logic       [OnuReqs-1:0] onu_gnt;
  logic       [OnuReqs-1:0] onu_rvalid;
  onu_entry_t               onu_rdata;

  olv_mem #(
      .Config(Config)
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

  // Requesters in range, as the block's own assertions require of them
  always @(posedge clk) begin
    for (int unsigned index = 0; index < TcReqs; index++) begin
      assume (!tc_valid[index] || 32'(tc_req[index].slot) < Config.num_tcont);
    end
    for (int unsigned index = 0; index < OnuReqs; index++) begin
      assume (!onu_valid[index] || 32'(onu_req[index].onu) < Config.num_onu);
    end
  end

  // Expected winners: the lowest-numbered requester
  logic     [ TcReqs-1:0] tc_expect;
  tc_req_t                tc_winner;
  logic                   tc_winner_read;
  logic     [OnuReqs-1:0] onu_expect;
  onu_req_t               onu_winner;
  logic                   onu_winner_read;

  always_comb begin
    tc_expect = '0;
    tc_winner = '0;
    for (int index = TcReqs - 1; index >= 0; index--) begin
      if (tc_valid[index]) begin
        tc_expect = TcReqs'(1) << index;
        tc_winner = tc_req[index];
      end
    end
    tc_winner_read = (tc_winner.lane_we == '0);
  end

  always_comb begin
    onu_expect = '0;
    onu_winner = '0;
    for (int index = OnuReqs - 1; index >= 0; index--) begin
      if (onu_valid[index]) begin
        onu_expect = OnuReqs'(1) << index;
        onu_winner = onu_req[index];
      end
    end
    onu_winner_read = (onu_winner.lane_we == '0);
  end

  // Granted reads in flight
  logic [ReadLatency-1:0][ TcReqs-1:0] tc_flight;
  logic [ReadLatency-1:0][OnuReqs-1:0] onu_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tc_flight  <= '0;
      onu_flight <= '0;
    end else begin
      tc_flight  <= {tc_flight[ReadLatency-2:0], tc_expect & {TcReqs{tc_winner_read}}};
      onu_flight <= {onu_flight[ReadLatency-2:0], onu_expect & {OnuReqs{onu_winner_read}}};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // One access per cycle, only to a requester, lowest number first, never idle when asked
      assert ((tc_gnt & (tc_gnt - 1'b1)) == '0);
      assert ((tc_gnt & ~tc_valid) == '0);
      assert (tc_gnt == tc_expect);
      assert ((onu_gnt & (onu_gnt - 1'b1)) == '0);
      assert ((onu_gnt & ~onu_valid) == '0);
      assert (onu_gnt == onu_expect);

      // The winner's request reaches the RAM: its address, and its lanes or every lane to read
      assert (u_mem.tc_access == (tc_valid != '0));
      if (tc_valid != '0) begin
        assert (u_mem.tc_addr == tc_winner.slot[TcAddrW-1:0]);
        assert (u_mem.tc_lane_req == (tc_winner_read ? '1 : tc_winner.lane_we));
        assert (u_mem.tc_sel.wdata == tc_winner.wdata);
      end
      assert (u_mem.onu_access == (onu_valid != '0));
      if (onu_valid != '0) begin
        assert (u_mem.onu_addr == onu_winner.onu[OnuAddrW-1:0]);
        assert (u_mem.onu_access_read == onu_winner_read);
        assert (u_mem.onu_sel.wdata == onu_winner.wdata);
      end

      // Read data returns to exactly the requester that read, ReadLatency cycles on
      assert (tc_rvalid == tc_flight[ReadLatency-1]);
      assert (onu_rvalid == onu_flight[ReadLatency-1]);

      // Reachable: a low requester waits behind a higher one, and reads come back on both RAMs
      cover (tc_valid[TcReqCmd] && tc_valid[TcReqIntake] && tc_valid[TcReqPack]);
      cover (onu_valid[OnuReqCmd] && onu_valid[OnuReqCfgSweep]);
      cover (tc_rvalid[TcReqCmd] && tc_gnt[TcReqCmd]);
      cover (onu_rvalid[OnuReqPack] && onu_gnt[OnuReqCmd]);
    end
  end

endmodule
