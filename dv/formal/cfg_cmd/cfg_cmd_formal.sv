// Formal harness of the configuration command queue behind the frame sequencer, at 4 T-CONTs and
// 2 ONUs, with one tracked command

module cfg_cmd_formal
  import olv_pkg::*;
#(
    parameter  int unsigned CmdDepth = 4,
    localparam int unsigned OpW      = 4,
    localparam int unsigned NumArgs  = 4
) (
    input logic clk,

    // Register file
    input logic                             push_valid,
    input logic [    OpW-1:0]               push_op,
    input logic [NumArgs-1:0][ApbDataW-1:0] push_args,

    // Frame start and the other units
    input logic              fs_strobe,
    input logic [FrameW-1:0] fs_frame,
    input logic              hint_drained,
    input logic              sweep_done,
    input logic              surplus_done,
    input logic              map_complete,
    input logic              deadline_hit,

    // SRAM ports: grants when allowed, any read data
    input logic       tc_allow,
    input logic       onu_allow,
    input tc_entry_t  tc_rdata,
    input onu_entry_t onu_rdata,

    // Chooses the command that is tracked
    input logic pick
);

  localparam olv_config_t Config = '{
      num_tcont: 4,
      num_onu: 2,
      frame_words: 64,
      num_profile: 4,
      cmd_depth: CmdDepth,
      hint_depth: 2,
      quiet_depth: 2,
      ploam_depth: 8,
      max_rounds: 4,
      build: BuildSr
  };
  localparam int unsigned QueueCountW = $clog2(CmdDepth + 1);
  localparam int unsigned EntryW = QueueCountW + 1;
  localparam int unsigned Arg0W = 27;

  // Reset in the first cycle
  logic [1:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = (age != 2'd0);

  // Sequencer
  phase_e phase;
  logic   phase_start;
  logic   strobe;
  logic   init_done;
  logic   drained;
  logic   commit_pending;
  logic   commit_done;

  olv_seq #(
      .Config(Config)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fs_strobe     (fs_strobe),
      .fs_frame      (fs_frame),
      .init_done     (init_done),
      .cfg_drained   (drained),
      .hint_drained  (hint_drained),
      .commit_pending(commit_pending),
      .commit_done   (commit_done),
      .sweep_done    (sweep_done),
      .surplus_done  (surplus_done),
      .map_complete  (map_complete),
      .deadline_hit  (deadline_hit),
      .phase         (phase),
      .phase_start   (phase_start),
      .strobe        (strobe),
      .abandon       (),
      .intake_en     (),
      .frame         (),
      .last_map      (),
      .pass_ctx      (),
      .cycle         ()
  );

  // Command unit
  logic                       push_ok;
  logic     [QueueCountW-1:0] queue_count;
  logic                       commit_queued;
  logic                       csw_tc_valid;
  tc_req_t                    csw_tc_req;
  logic                       csw_tc_gnt;
  logic                       csw_tc_rvalid;
  logic                       cmd_tc_valid;
  tc_req_t                    cmd_tc_req;
  logic                       cmd_tc_gnt;
  logic                       cmd_tc_rvalid;
  logic                       csw_onu_valid;
  onu_req_t                   csw_onu_req;
  logic                       csw_onu_gnt;
  logic                       csw_onu_rvalid;
  logic                       cmd_onu_valid;
  onu_req_t                   cmd_onu_req;
  logic                       cmd_onu_gnt;
  logic                       cmd_onu_rvalid;

  olv_cfg_cmd #(
      .Config(Config)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_op       (push_op),
      .push_args     (push_args),
      .push_ok       (push_ok),
      .queue_count   (queue_count),
      .commit_queued (commit_queued),
      .result        (),
      .executed      (),
      .refused       (),
      .read_done     (),
      .read_found    (),
      .rd_data       (),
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
      .sched         (),
      .overhead      ()
  );

  // SRAM ports: the sweep port ahead of the command port, reads returned ReadLatency cycles on
  logic [ReadLatency-1:0][3:0] flight;

  assign csw_tc_gnt  = csw_tc_valid && tc_allow;
  assign cmd_tc_gnt  = cmd_tc_valid && tc_allow && !csw_tc_valid;
  assign csw_onu_gnt = csw_onu_valid && onu_allow;
  assign cmd_onu_gnt = cmd_onu_valid && onu_allow && !csw_onu_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight <= '0;
    end else begin
      flight <= {
        flight[ReadLatency-2:0],
        {
          csw_tc_gnt && (csw_tc_req.lane_we == '0),
          cmd_tc_gnt && (cmd_tc_req.lane_we == '0),
          csw_onu_gnt && (csw_onu_req.lane_we == '0),
          cmd_onu_gnt && (cmd_onu_req.lane_we == '0)
        }
      };
    end
  end

  assign {csw_tc_rvalid, cmd_tc_rvalid, csw_onu_rvalid, cmd_onu_rvalid} = flight[ReadLatency-1];

  // Entries in the queue, and whether a push is taken
  logic              legal;
  logic              expect_ok;
  logic              pushed;
  logic              popped;
  logic [EntryW-1:0] entries;

  assign legal = (push_op >= OpW'(1)) && (push_op <= OpW'(8));
  assign expect_ok = legal && (32'(entries) < CmdDepth);
  assign pushed = push_valid && expect_ok;
  assign popped = u_cmd.u_queue.pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries <= '0;
    end else begin
      entries <= entries + EntryW'(pushed) - EntryW'(popped);
    end
  end

  // Tracked command: its fields and the commands still ahead of it
  logic                tracking;
  logic [     OpW-1:0] tracked_op;
  logic [   Arg0W-1:0] tracked_arg0;
  logic [ApbDataW-1:0] tracked_arg1;
  logic [   RateW-1:0] tracked_arg2;
  logic [   RateW-1:0] tracked_arg3;
  logic [  EntryW-1:0] ahead;
  logic [        31:0] tracked_place;

  assign tracked_place = (32'(u_cmd.u_queue.head) + 32'(ahead)) % CmdDepth;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (!tracking && pushed && pick) begin
      tracking     <= 1'b1;
      tracked_op   <= push_op;
      tracked_arg0 <= push_args[0][Arg0W-1:0];
      tracked_arg1 <= push_args[1];
      tracked_arg2 <= push_args[2][RateW-1:0];
      tracked_arg3 <= push_args[3][RateW-1:0];
      ahead        <= entries - EntryW'(popped);
    end else if (tracking && popped) begin
      if (ahead == '0) begin
        tracking <= 1'b0;
      end else begin
        ahead <= ahead - EntryW'(1);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Refused exactly when the op is illegal or the queue holds cmd_depth entries; a refused
      // push changes nothing
      assert (push_ok == expect_ok);
      assert (32'(entries) <= CmdDepth);
      assert (32'(queue_count) + 32'(u_cmd.u_queue.push_q) == 32'(entries));

      // A command leaves only from a valid head
      if (popped) begin
        assert (u_cmd.u_queue.head_valid);
        assert (entries != '0);
      end

      // The tracked command reaches the head after those pushed before it and leaves once
      if (tracking) begin
        assert (ahead < entries);
        if (ahead == '0) begin
          assert (u_cmd.u_queue.head_cmd.op == tracked_op);
          assert (u_cmd.u_queue.head_cmd.arg0 == tracked_arg0);
          assert (u_cmd.u_queue.head_cmd.arg1 == tracked_arg1);
          assert (u_cmd.u_queue.head_cmd.arg2 == tracked_arg2);
          assert (u_cmd.u_queue.head_cmd.arg3 == tracked_arg3);
        end
      end

      // Invariants for the induction: valid entries run from the head, the tail follows them and
      // any push in flight, the engine and the commit sweep work only on a head of their own
      // kind, and the tracked command sits ahead places behind the head
      assert (32'(u_cmd.u_queue.tail) ==
              (32'(u_cmd.u_queue.head) + 32'(queue_count) + 32'(u_cmd.u_queue.push_q)) % CmdDepth);
      if (u_cmd.u_queue.push_q) begin
        assert (32'(u_cmd.u_queue.push_slot) ==
                (32'(u_cmd.u_queue.head) + 32'(queue_count)) % CmdDepth);
      end
      for (int unsigned index = 0; index < CmdDepth; index++) begin
        assert (u_cmd.u_queue.queue_valid[index] ==
                ((index + CmdDepth - 32'(u_cmd.u_queue.head)) % CmdDepth < 32'(queue_count)));
      end
      if (!u_cmd.engine_idle) begin
        assert (u_cmd.u_queue.head_valid && !u_cmd.u_queue.head_commit &&
                !u_cmd.commit_active && !commit_done);
      end
      if (u_cmd.commit_active || commit_done) begin
        assert (commit_pending && phase == PhCommit && !u_seq.hold_q);
      end
      if (phase == PhCommit && phase_start) begin
        assert (commit_pending);
      end
      if (tracking) begin
        assert (u_cmd.u_queue.queue[tracked_place].op == tracked_op);
        assert (u_cmd.u_queue.queue[tracked_place].arg0 == tracked_arg0);
        assert (u_cmd.u_queue.queue[tracked_place].arg1 == tracked_arg1);
        assert (u_cmd.u_queue.queue[tracked_place].arg2 == tracked_arg2);
        assert (u_cmd.u_queue.queue[tracked_place].arg3 == tracked_arg3);
      end

      // Reachable: a tracked COMMIT leaves at the end of its commit phase, a tracked command
      // leaves after four others, and a full queue refuses a push
      cover (tracking && popped && ahead == '0 && tracked_op == OpW'(6) && commit_done);
      cover (tracking && popped && ahead == '0 && u_cmd.finish && u_cmd.executed > 8'd4);
      cover (push_valid && legal && !push_ok);
    end
  end

endmodule
