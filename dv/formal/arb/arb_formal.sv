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

  // Requesters in range and keeping to their lanes, as the block's own assertions require of them
  localparam logic [TcLanes-1:0] BlindLanes = (TcLanes'(2'b11) << LaneStat0) |
      (TcLanes'({HintSlots{1'b1}}) << LaneHint0);

  function automatic bit blind_writer(input int index);
    return index == TcReqIntake || index == TcReqHint;
  endfunction

  function automatic bit blind_free(input int index);
    return index == TcReqPack || index == TcReqCmd;
  endfunction

  always @(posedge clk) begin
    for (int unsigned index = 0; index < TcReqs; index++) begin
      assume (!tc_valid[index] || 32'(tc_req[index].slot) < Config.num_tcont);
      if (blind_writer(index)) begin
        assume (!tc_valid[index] ||
                (tc_req[index].lane_we != '0 && (tc_req[index].lane_we & ~BlindLanes) == '0));
      end
      if (blind_free(index)) begin
        assume (!tc_valid[index] || (tc_req[index].lane_we & BlindLanes) == '0);
      end
    end
    for (int unsigned index = 0; index < OnuReqs; index++) begin
      assume (!onu_valid[index] || 32'(onu_req[index].onu) < Config.num_onu);
    end
  end

  // Expected winners: intake ahead of hints on the blind lanes, and the lowest-numbered of the
  // rest on the others, which only a requester that keeps off the blind lanes may take beside a
  // blind write
  logic     [ TcReqs-1:0] tc_expect;
  logic     [ TcReqs-1:0] tc_expect_main;
  tc_req_t                tc_winner;
  tc_req_t                tc_blind_winner;
  logic                   tc_blind;
  logic                   tc_winner_read;
  logic     [OnuReqs-1:0] onu_expect;
  onu_req_t               onu_winner;
  logic                   onu_winner_read;

  always_comb begin
    tc_blind = tc_valid[TcReqIntake] || tc_valid[TcReqHint];
    tc_blind_winner = tc_valid[TcReqIntake] ? tc_req[TcReqIntake] : tc_req[TcReqHint];
    tc_expect_main = '0;
    tc_winner = '0;
    for (int index = TcReqs - 1; index >= 0; index--) begin
      if (tc_valid[index] && !blind_writer(index) && (!tc_blind || blind_free(index))) begin
        tc_expect_main = TcReqs'(1) << index;
        tc_winner = tc_req[index];
      end
    end
    tc_expect = tc_expect_main;
    if (tc_valid[TcReqIntake]) tc_expect[TcReqIntake] = 1'b1;
    else if (tc_valid[TcReqHint]) tc_expect[TcReqHint] = 1'b1;
    tc_winner_read = (tc_expect_main != '0) && (tc_winner.lane_we == '0);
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
      tc_flight  <= {tc_flight[ReadLatency-2:0], tc_expect_main & {TcReqs{tc_winner_read}}};
      onu_flight <= {onu_flight[ReadLatency-2:0], onu_expect & {OnuReqs{onu_winner_read}}};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // One access per cycle and path, only to a requester, in the order above, never idle
      assert ((tc_expect_main & (tc_expect_main - 1'b1)) == '0);
      assert ((tc_gnt & ~tc_valid) == '0);
      assert (tc_gnt == tc_expect);
      assert ((onu_gnt & (onu_gnt - 1'b1)) == '0);
      assert ((onu_gnt & ~onu_valid) == '0);
      assert (onu_gnt == onu_expect);

      // The winners' requests reach the RAM: the blind winner's address and lanes on the blind
      // lanes, the other winner's on the rest and, with no blind write, on every lane
      assert (u_mem.tc_access == (tc_expect_main != '0));
      if (tc_expect_main != '0) begin
        assert (u_mem.tc_addr == tc_winner.slot[TcAddrW-1:0]);
        assert ((u_mem.tc_lane_req & ~BlindLanes) ==
                ((tc_winner_read ? '1 : tc_winner.lane_we) & ~BlindLanes));
        assert ((u_mem.tc_lane_we & ~BlindLanes) == (tc_winner.lane_we & ~BlindLanes));
        assert (u_mem.tc_sel.wdata == tc_winner.wdata);
      end
      if (tc_blind) begin
        assert (u_mem.tc_blind_addr == tc_blind_winner.slot[TcAddrW-1:0]);
        assert ((u_mem.tc_lane_req & BlindLanes) == tc_blind_winner.lane_we);
        assert ((u_mem.tc_lane_we & BlindLanes) == tc_blind_winner.lane_we);
        assert (u_mem.tc_blind_wdata == tc_blind_winner.wdata);
      end else begin
        assert (u_mem.tc_blind_addr == u_mem.tc_addr);
        assert ((u_mem.tc_lane_req & BlindLanes) ==
                ((tc_expect_main == '0) ? '0 :
                 ((tc_winner_read ? '1 : tc_winner.lane_we) & BlindLanes)));
        assert ((tc_expect_main == '0) ||
                ((u_mem.tc_lane_we & BlindLanes) == (tc_winner.lane_we & BlindLanes)));
        assert ((tc_expect_main == '0) || (u_mem.tc_blind_wdata == tc_winner.wdata));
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
      cover (tc_gnt[TcReqPack] && tc_gnt[TcReqIntake] && tc_valid[TcReqHint]);
      cover (tc_gnt[TcReqCmd] && tc_gnt[TcReqHint] && tc_valid[TcReqSweep]);
      cover (onu_valid[OnuReqCmd] && onu_valid[OnuReqCfgSweep]);
      cover (tc_rvalid[TcReqCmd] && tc_gnt[TcReqCmd]);
      cover (onu_rvalid[OnuReqPack] && onu_gnt[OnuReqCmd]);
    end
  end

endmodule
