// T-CONT and ONU SRAMs with their arbiters
//
// Each SRAM is a set of lanes, one olv_ram_sp per field group of its entry. A write enables only
// the lanes set in lane_we, so a requester never rewrites a lane it does not own, and a request
// with no lane set reads the whole entry. The status and hint lanes have an address path of their
// own for the blind writes of the intake and the hint port, so the packer and commands, which never
// touch those lanes, are granted the other lanes in the same cycle. The sr build has no hint lanes
// and reads them as zero. Every lane has a single writer per phase, which the assertions at the end
// check, and the three ONU lanes share one RAM word, so every ONU write sets all three.

module olv_mem
  import olv_pkg::*;
#(
    parameter olv_config_t Config         = DefaultConfig,
    parameter type         tc_request_t   = olv_pkg::tc_req_t,
    parameter type         tc_response_t  = olv_pkg::tc_entry_t,
    parameter type         onu_request_t  = olv_pkg::onu_req_t,
    parameter type         onu_response_t = olv_pkg::onu_entry_t
) (
    input logic clk,
    input logic rst_n,

    // T-CONT SRAM
    input  logic         [TcReqs-1:0] tc_valid,
    input  tc_request_t  [TcReqs-1:0] tc_req,
    output logic         [TcReqs-1:0] tc_gnt,
    output logic         [TcReqs-1:0] tc_rvalid,
    output tc_response_t              tc_rdata,

    // ONU SRAM
    input  logic          [OnuReqs-1:0] onu_valid,
    input  onu_request_t  [OnuReqs-1:0] onu_req,
    output logic          [OnuReqs-1:0] onu_gnt,
    output logic          [OnuReqs-1:0] onu_rvalid,
    output onu_response_t               onu_rdata
);

  localparam int unsigned TcAddrW = (Config.num_tcont > 1) ? $clog2(Config.num_tcont) : 1;
  localparam int unsigned OnuAddrW = (Config.num_onu > 1) ? $clog2(Config.num_onu) : 1;
  localparam bit HasHints = (Config.build == BuildCo);

  // T-CONT arbitration
  localparam logic [TcLanes-1:0] BlindLanes = StatLanes | (TcLanes'({HintSlots{1'b1}}) << LaneHint0);
  localparam logic [TcReqs-1:0] BlindWriters = (TcReqs'(1) << TcReqIntake) |
      (TcReqs'(1) << TcReqHint);
  localparam logic [TcReqs-1:0] BlindFree = (TcReqs'(1) << TcReqPack) | (TcReqs'(1) << TcReqCmd);

  logic         [ TcReqs-1:0] tc_read;
  logic                       tc_blind_access;
  logic         [ TcReqs-1:0] tc_blind_gnt;
  tc_request_t                tc_blind_sel;
  logic         [ TcReqs-1:0] tc_main_valid;
  logic         [ TcReqs-1:0] tc_main_gnt;
  logic                       tc_access;
  logic                       tc_access_read;
  tc_request_t                tc_sel;
  logic         [TcLanes-1:0] tc_main_lanes;
  logic         [TcLanes-1:0] tc_lane_req;
  logic         [TcLanes-1:0] tc_lane_we;
  logic         [TcAddrW-1:0] tc_addr;
  logic         [TcAddrW-1:0] tc_blind_addr;
  tc_response_t               tc_blind_wdata;

  for (genvar index = 0; index < TcReqs; index++) begin : g_tc_read
    assign tc_read[index] = (tc_req[index].lane_we == '0);
  end

  // Blind writes, intake first
  always_comb begin
    tc_blind_gnt = '0;
    tc_blind_gnt[TcReqIntake] = tc_valid[TcReqIntake];
    tc_blind_gnt[TcReqHint] = tc_valid[TcReqHint] && !tc_valid[TcReqIntake];
  end

  assign tc_blind_access = tc_valid[TcReqIntake] || tc_valid[TcReqHint];
  assign tc_blind_sel = tc_valid[TcReqIntake] ? tc_req[TcReqIntake] : tc_req[TcReqHint];

  // Everyone else; the sweeps read and clear status and hint lanes, so they wait out a blind write
  assign tc_main_valid = tc_valid & ~BlindWriters & (tc_blind_access ? BlindFree : '1);

  olv_arb #(
      .Reqs (TcReqs),
      .req_t(tc_request_t)
  ) u_tc_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (tc_main_valid),
      .read     (tc_read),
      .req      (tc_req),
      .gnt      (tc_main_gnt),
      .rvalid   (tc_rvalid),
      .out_valid(tc_access),
      .out_read (tc_access_read),
      .out_req  (tc_sel)
  );

  assign tc_gnt = tc_main_gnt | tc_blind_gnt;

  // A read wakes every lane, a write only the lanes it sets, and a blind write takes its lanes over
  assign tc_main_lanes = {TcLanes{tc_access}} & (tc_access_read ? '1 : tc_sel.lane_we);
  assign tc_lane_req = tc_blind_access ?
      (tc_main_lanes & ~BlindLanes) | (tc_blind_sel.lane_we & BlindLanes) : tc_main_lanes;
  assign tc_lane_we = tc_blind_access ?
      (tc_sel.lane_we & ~BlindLanes) | (tc_blind_sel.lane_we & BlindLanes) : tc_sel.lane_we;
  assign tc_addr = tc_sel.slot[TcAddrW-1:0];
  assign tc_blind_addr = tc_blind_access ? tc_blind_sel.slot[TcAddrW-1:0] : tc_addr;
  assign tc_blind_wdata = tc_blind_access ? tc_blind_sel.wdata : tc_sel.wdata;

  // T-CONT lanes
  olv_ram_sp #(
      .Depth(Config.num_tcont),
      .Width($bits(tc_rdata.shadow))
  ) u_tc_shadow (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (tc_lane_req[LaneShadow]),
      .we   (tc_lane_we[LaneShadow]),
      .addr (tc_addr),
      .wdata(tc_sel.wdata.shadow),
      .rdata(tc_rdata.shadow)
  );

  olv_ram_sp #(
      .Depth(Config.num_tcont),
      .Width($bits(tc_rdata.live))
  ) u_tc_live (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (tc_lane_req[LaneLive]),
      .we   (tc_lane_we[LaneLive]),
      .addr (tc_addr),
      .wdata(tc_sel.wdata.live),
      .rdata(tc_rdata.live)
  );

  olv_ram_sp #(
      .Depth(Config.num_tcont),
      .Width($bits(tc_rdata.state))
  ) u_tc_state (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (tc_lane_req[LaneState]),
      .we   (tc_lane_we[LaneState]),
      .addr (tc_addr),
      .wdata(tc_sel.wdata.state),
      .rdata(tc_rdata.state)
  );

  for (genvar index = 0; index < 2; index++) begin : g_tc_stat
    olv_ram_sp #(
        .Depth(Config.num_tcont),
        .Width($bits(tc_rdata.stat[index]))
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (tc_lane_req[LaneStat0+index]),
        .we   (tc_lane_we[LaneStat0+index]),
        .addr (tc_blind_addr),
        .wdata(tc_blind_wdata.stat[index]),
        .rdata(tc_rdata.stat[index])
    );
  end

  if (HasHints) begin : g_tc_hint
    for (genvar index = 0; index < HintSlots; index++) begin : g_lane
      olv_ram_sp #(
          .Depth(Config.num_tcont),
          .Width($bits(tc_rdata.hint[index]))
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (tc_lane_req[LaneHint0+index]),
          .we   (tc_lane_we[LaneHint0+index]),
          .addr (tc_blind_addr),
          .wdata(tc_blind_wdata.hint[index]),
          .rdata(tc_rdata.hint[index])
      );
    end
  end else begin : g_tc_no_hint
    assign tc_rdata.hint = '0;
  end

  // ONU arbitration
  logic         [ OnuReqs-1:0] onu_read;
  logic                        onu_access;
  logic                        onu_access_read;
  onu_request_t                onu_sel;
  logic         [OnuAddrW-1:0] onu_addr;

  for (genvar index = 0; index < OnuReqs; index++) begin : g_onu_read
    assign onu_read[index] = (onu_req[index].lane_we == '0);
  end

  olv_arb #(
      .Reqs (OnuReqs),
      .req_t(onu_request_t)
  ) u_onu_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (onu_valid),
      .read     (onu_read),
      .req      (onu_req),
      .gnt      (onu_gnt),
      .rvalid   (onu_rvalid),
      .out_valid(onu_access),
      .out_read (onu_access_read),
      .out_req  (onu_sel)
  );

  assign onu_addr = onu_sel.onu[OnuAddrW-1:0];

  // The ONU entry is one word in a macro rather than three lanes, two of them small enough for
  // flip-flops. Its writers keep to their phases (the configuration sweep, the sweep engine, and
  // ONU_SET outside the sweeps), and apart from the fill after reset each one writes back the
  // fields it leaves alone as it read them.
  olv_ram_sp #(
      .Depth(Config.num_onu),
      .Width($bits(onu_response_t))
  ) u_onu_entry (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (onu_access),
      .we   (!onu_access_read),
      .addr (onu_addr),
      .wdata(onu_sel.wdata),
      .rdata(onu_rdata)
  );

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned Window = ReadLatency + 1;
  localparam int unsigned TcWhoW = $clog2(TcReqs);
  localparam int unsigned OnuWhoW = $clog2(OnuReqs);

  typedef struct packed {
    logic               valid;
    logic [TcWhoW-1:0]  who;
    logic [SlotW-1:0]   slot;
    logic [TcLanes-1:0] lanes;
  } tc_write_t;

  typedef struct packed {
    logic                valid;
    logic [OnuWhoW-1:0]  who;
    logic [OnuW-1:0]     onu;
    logic [OnuLanes-1:0] lanes;
  } onu_write_t;

  function automatic logic [TcWhoW-1:0] tc_who(input logic [TcReqs-1:0] gnt);
    tc_who = '0;
    for (int unsigned index = 0; index < TcReqs; index++) begin
      if (gnt[index]) tc_who = TcWhoW'(index);
    end
  endfunction

  function automatic logic [OnuWhoW-1:0] onu_who(input logic [OnuReqs-1:0] gnt);
    onu_who = '0;
    for (int unsigned index = 0; index < OnuReqs; index++) begin
      if (gnt[index]) onu_who = OnuWhoW'(index);
    end
  endfunction

  // Recent writes, newest first, on the main and the blind path
  localparam int unsigned Paths = 2;
  localparam int unsigned PathMain = 0;
  localparam int unsigned PathBlind = 1;

  tc_write_t  [ Paths-1:0]            tc_write;
  tc_write_t  [Window-1:0][Paths-1:0] tc_history;
  onu_write_t                         onu_write;
  onu_write_t [Window-1:0]            onu_history;

  assign tc_write[PathMain] = '{
          valid: tc_access && !tc_access_read,
          who: tc_who(tc_main_gnt),
          slot: tc_sel.slot,
          lanes: tc_sel.lane_we
      };
  assign tc_write[PathBlind] = '{
          valid: tc_blind_access,
          who: tc_who(tc_blind_gnt),
          slot: tc_blind_sel.slot,
          lanes: tc_blind_sel.lane_we
      };
  assign onu_write = '{
          valid: onu_access && !onu_access_read,
          who: onu_who(onu_gnt),
          onu: onu_sel.onu,
          lanes: onu_sel.lane_we
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_history  <= '0;
      onu_history <= '0;
    end else begin
      tc_history  <= {tc_history[Window-2:0], tc_write};
      onu_history <= {onu_history[Window-2:0], onu_write};
    end
  end

  olv_mem_tc_one_main_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tc_gnt & ~BlindWriters));

  olv_mem_tc_one_blind_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tc_gnt & BlindWriters));

  olv_mem_onu_one_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(onu_gnt));

  olv_mem_tc_phase_engines_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tc_valid[TcReqCfgSweep], tc_valid[TcReqSweep], tc_valid[TcReqPack]}
  ));

  olv_mem_onu_phase_engines_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {onu_valid[OnuReqCfgSweep], onu_valid[OnuReqSweep], onu_valid[OnuReqPack]}
  ));

  olv_mem_onu_whole_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      onu_access && !onu_access_read |-> onu_sel.lane_we == '1);

  // Beside a blind write only a requester that keeps off the blind lanes
  olv_mem_tc_blind_beside_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_access && tc_blind_access |-> (tc_main_gnt & ~BlindFree) == '0);

  for (genvar index = 0; index < TcReqs; index++) begin : g_tc_check
    olv_mem_tc_slot_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        tc_valid[index] |-> 32'(tc_req[index].slot) < Config.num_tcont);

    if (BlindWriters[index]) begin : g_blind
      olv_mem_tc_blind_lanes_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          tc_valid[index] |-> tc_req[index].lane_we != '0 &&
          (tc_req[index].lane_we & ~BlindLanes) == '0);

      olv_mem_tc_blind_winner_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          tc_gnt[index] |-> tc_blind_addr == tc_req[index].slot[TcAddrW-1:0] &&
          (tc_lane_req & BlindLanes) == tc_req[index].lane_we &&
          (tc_lane_we & BlindLanes) == tc_req[index].lane_we &&
          tc_blind_wdata === tc_req[index].wdata);
    end else begin : g_main
      if (BlindFree[index]) begin : g_free
        olv_mem_tc_free_lanes_a :
        assert property (@(posedge clk) disable iff (!rst_n)
            tc_valid[index] |-> (tc_req[index].lane_we & BlindLanes) == '0);
      end

      // The winner's address, lanes and data reach the lanes, the blind ones when they are free
      olv_mem_tc_winner_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          tc_gnt[index] |-> tc_addr == tc_req[index].slot[TcAddrW-1:0] &&
          (tc_lane_req & ~BlindLanes) == ((tc_read[index] ? '1 : tc_req[index].lane_we) &
          ~BlindLanes) && (tc_lane_we & ~BlindLanes) == (tc_req[index].lane_we & ~BlindLanes) &&
          tc_sel.wdata === tc_req[index].wdata);

      olv_mem_tc_winner_blind_lanes_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          tc_gnt[index] && !tc_blind_access |-> tc_blind_addr == tc_addr &&
          tc_lane_req == (tc_read[index] ? '1 : tc_req[index].lane_we) &&
          tc_lane_we == tc_req[index].lane_we && tc_blind_wdata === tc_req[index].wdata);

      // A waiting requester waits for a higher one or, unless it keeps off them, for a blind write
      olv_mem_tc_wait_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          tc_valid[index] && !tc_gnt[index] |->
          (tc_main_gnt & ((TcReqs'(1) << index) - TcReqs'(1))) != '0 ||
          (tc_blind_access && !BlindFree[index]));
    end
  end

  for (genvar index = 0; index < OnuReqs; index++) begin : g_onu_check
    olv_mem_onu_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        onu_valid[index] |-> 32'(onu_req[index].onu) < Config.num_onu);

    olv_mem_onu_winner_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        onu_gnt[index] |-> onu_addr == onu_req[index].onu[OnuAddrW-1:0] &&
        onu_access_read == onu_read[index] && onu_sel.wdata === onu_req[index].wdata);
  end

  olv_mem_tc_blind_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_blind_access == ((tc_valid & BlindWriters) != '0));

  olv_mem_onu_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) onu_access == (onu_valid != '0));

  olv_mem_tc_paths_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_write[PathMain].valid && tc_write[PathBlind].valid |->
      (tc_write[PathMain].lanes & tc_write[PathBlind].lanes) == '0);

  // A lane of a slot written by two requesters this close together means two owners. The one
  // exception is a status lane changing hands at a strobe that cuts the fixed sweep, where the
  // sweep's last write-back (as late as the abandon cycle, in which the intake wins) may clear a
  // record just before the intake stores the new frame's record for that slot. The opposite order
  // would lose the record, so it still fails.
  for (genvar age = 0; age < Window; age++) begin : g_owner_check
    for (genvar path = 0; path < Paths; path++) begin : g_path
      for (genvar earlier = 0; earlier < Paths; earlier++) begin : g_earlier
        olv_mem_tc_lane_owner_a :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(tc_write[path].valid && tc_history[age][earlier].valid &&
              tc_history[age][earlier].slot == tc_write[path].slot &&
              (tc_history[age][earlier].lanes & tc_write[path].lanes) != '0 &&
              tc_history[age][earlier].who != tc_write[path].who &&
              !(tc_history[age][earlier].who == TcWhoW'(TcReqSweep) &&
                tc_write[path].who == TcWhoW'(TcReqIntake) &&
                (tc_history[age][earlier].lanes & tc_write[path].lanes & ~StatLanes) == '0)));
      end
    end

    olv_mem_onu_lane_owner_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(onu_write.valid && onu_history[age].valid && onu_history[age].onu == onu_write.onu &&
          (onu_history[age].lanes & onu_write.lanes) != '0 &&
          onu_history[age].who != onu_write.who));
  end
`endif

endmodule
