// Sweep engine: the fixed sweep, the assured sweep and the sweeps of the surplus rounds
//
// A sweep reads every slot's T-CONT entry in slot order, then the entry of the slot's ONU, runs
// the demand update in the fixed sweep and passes the slot to olv_sweep_charge, which makes the
// grant, charges the room and links the burst lists. Write-backs take priority over reads on
// each SRAM port and reads run ahead of them with several slots in flight, so a sweep costs two
// SRAM cycles per slot. Any request that loses arbitration is simply asked again.

module olv_sweep
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    input logic clk,
    input logic rst_n,

    // Sequence
    input phase_e                phase,
    input logic                  phase_start,
    input logic                  abandon,
    input logic                  round_start,
    input logic      [      1:0] round,
    input logic      [WordW-1:0] quantum,
    input logic      [SlotW-1:0] first_slot,
    input logic                  turn_open,
    input pass_ctx_t             pass_ctx,
    input sched_t                sched,

    // Room at the start of the map
    input logic [MaxProfiles-1:0][WordW-1:0] overhead,
    input logic [      WordW-1:0]            prefix,

    // T-CONT SRAM
    output logic      tc_valid,
    output tc_req_t   tc_req,
    input  logic      tc_gnt,
    input  logic      tc_rvalid,
    // The shadow lane and the lanes of other frames are read along and left unused
    // verilator lint_off UNUSEDSIGNAL
    input  tc_entry_t tc_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // ONU SRAM
    output logic       onu_valid,
    output onu_req_t   onu_req,
    input  logic       onu_gnt,
    input  logic       onu_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  onu_entry_t onu_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // PLOAMu requests
    output logic [OnuW-1:0] ploam_onu,
    input  logic            ploam_pending,
    output logic            ploam_charge,
    output logic            ploam_fixed,

    // Burst-open bits for the packer
    output logic [Config.num_onu-1:0] open_vec,
    output logic [Config.num_onu-1:0] fixed_open_vec,

    // Results of each sweep
    output logic                     done,
    output logic    [     WordW-1:0] room,
    output logic    [WeightSumW-1:0] weight_sum,
    output logic                     shortfall,
    output logic                     resume_valid,
    output logic    [     SlotW-1:0] resume_slot,
    output logic                     resume_cut,
    output events_t                  events
);

  localparam int unsigned NumSlots = Config.num_tcont;
  localparam logic [SlotW-1:0] SlotMask = SlotW'(NumSlots - 1);
  localparam logic [OnuW-1:0] OnuMask = OnuW'(Config.num_onu - 1);
  localparam logic [WordW-1:0] FrameWords = WordW'(Config.frame_words);

  // Queue depths, the least that keep one slot every two cycles without contention
  localparam int unsigned FetchDepth = 3;
  localparam int unsigned JoinDepth = 3;
  localparam int unsigned WriteDepth = 2;
  localparam int unsigned LinkDepth = 2;
  localparam int unsigned FetchCountW = $clog2(FetchDepth + 1);
  localparam int unsigned JoinCountW = $clog2(JoinDepth + 1);
  localparam int unsigned WriteCountW = $clog2(WriteDepth + 1);
  localparam int unsigned LinkCountW = $clog2(LinkDepth + 1);

  // Older slots that can sit between a slot's ONU read and its charge step (the join queue less
  // one, two stages here and two in olv_sweep_charge), plus list writes still on their way (the
  // write-back stage and the link queue)
  localparam int unsigned LinkHistory = JoinDepth + 4 + LinkDepth;

  typedef enum logic {
    SweepIdle,
    SweepRun
  } sweep_state_e;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    tc_conf_t         conf;
    tc_state_t        state;
    stat_rec_t        rec;
    hint_rec_t        hint;
  } fetch_t;

  typedef struct packed {
    onu_conf_t live;
    onu_list_t list;
  } onu_fetch_t;

  typedef struct packed {
    fetch_t     tc;
    onu_fetch_t onu;
  } join_t;

  typedef struct packed {
    logic [SlotW-1:0]   slot;
    logic [OnuW-1:0]    onu;
    logic               eligible;
    tc_conf_t           conf;
    tc_state_t          state;
    hint_rec_t          hint;
    onu_conf_t          onu_live;
    onu_list_t          list;
    logic [TcLanes-1:0] lanes;
    events_t            events;
    logic               turn;
  } demand_stage_t;

  typedef struct packed {
    logic [SlotW-1:0]   slot;
    logic [TcLanes-1:0] lanes;
    tc_state_t          state;
  } tc_write_t;

  typedef struct packed {
    logic [OnuW-1:0] onu;
    onu_conf_t       live;
    onu_list_t       list;
  } onu_write_t;

  // Control
  sweep_state_e                    sweep_state;
  sweep_mode_e                     mode;
  logic                            fixed_start;
  logic                            assured_start;
  logic                            start;
  logic                            first_round;
  logic                            turn_pending;
  logic          [      SlotW-1:0] turn_slot;
  logic          [      WordW-1:0] round_quantum;
  logic          [     CountW-1:0] issue_left;
  logic          [      SlotW-1:0] read_slot;
  logic          [      SlotW-1:0] return_slot;
  logic          [      SlotW-1:0] start_slot;
  logic                            stop;
  logic                            round_over;
  logic                            drained;
  logic          [      WordW-1:0] room_init;
  logic          [       TagW-1:0] map_tag;
  logic                            stat_index;
  logic          [            1:0] hint_index;

  // T-CONT port
  logic                            read_want;
  logic                            write_want;
  logic                            read_fire;
  logic                            write_fire;
  logic          [FetchCountW-1:0] tc_outstanding;
  logic          [FetchCountW-1:0] tc_outstanding_next;
  logic          [FetchCountW-1:0] tc_discard;
  logic                            tc_land;
  fetch_t                          fetch_in;
  fetch_t                          fetch_head;
  logic                            fetch_empty;
  logic                            fetch_full;
  logic          [FetchCountW-1:0] fetch_count;

  // ONU port
  logic                            onu_read_want;
  logic                            onu_write_want;
  logic                            onu_read_fire;
  logic                            onu_write_fire;
  logic          [ JoinCountW-1:0] onu_outstanding;
  logic          [ JoinCountW-1:0] onu_outstanding_next;
  logic          [ JoinCountW-1:0] onu_discard;
  logic                            onu_land;
  fetch_t                          join_head;
  logic                            join_empty;
  logic                            join_full;
  logic          [ JoinCountW-1:0] join_count;
  onu_fetch_t                      onu_in;
  onu_fetch_t                      onu_head;
  logic                            onu_empty;
  logic                            onu_full;
  logic          [ JoinCountW-1:0] onu_count;
  logic                            join_pop;

  // Demand stages
  join_t                           join_q;
  logic                            join_valid;
  logic                            join_ready;
  demand_stage_t                   demand_d;
  demand_stage_t                   demand_q;
  logic                            demand_valid;
  logic                            demand_ready;
  tc_state_t                       demand_state;
  logic                            rec_clear;
  logic                            drop_unprov;
  logic                            drop_not_report;
  logic                            drop_late;
  logic                            charge_ready;
  logic                            charge_busy;

  // Write-back
  logic                            wr_valid;
  logic                            wr_ready;
  logic          [      SlotW-1:0] wr_slot;
  logic          [    TcLanes-1:0] wr_lanes;
  tc_state_t                       wr_state;
  logic                            link_valid;
  logic          [       OnuW-1:0] link_onu;
  onu_conf_t                       link_live;
  onu_list_t                       link_list;
  tc_write_t                       write_head;
  logic                            write_empty;
  logic                            write_full;
  logic          [WriteCountW-1:0] write_count;
  onu_write_t                      link_head;
  logic                            link_empty;
  logic                            link_full;
  logic          [ LinkCountW-1:0] link_count;

  // Sweep control
  assign fixed_start = phase_start && (phase == PhFixed) && !abandon;
  assign assured_start = phase_start && (phase == PhAssured) && !abandon;
  assign start = fixed_start || assured_start || (round_start && !abandon);
  assign start_slot = round_start ? (first_slot & SlotMask) : '0;
  assign room_init = (prefix < FrameWords) ? FrameWords - prefix : '0;
  assign map_tag = pass_ctx.frame + TagW'(1);
  assign stat_index = !pass_ctx.frame[0];
  assign hint_index = map_tag[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_state   <= SweepIdle;
      mode          <= SweepFixed;
      first_round   <= 1'b0;
      round_quantum <= '0;
      turn_pending  <= 1'b0;
      turn_slot     <= '0;
      done          <= 1'b0;
    end else begin
      done <= 1'b0;
      if (abandon) begin
        sweep_state <= SweepIdle;
      end else if (start) begin
        sweep_state <= SweepRun;
        if (fixed_start) begin
          mode <= SweepFixed;
        end else if (assured_start) begin
          mode <= SweepAssured;
        end else begin
          mode          <= SweepSurplus;
          first_round   <= (round == '0);
          round_quantum <= quantum;
          turn_pending  <= turn_open && (round == '0);
          turn_slot     <= start_slot;
        end
      end else if (sweep_state == SweepRun && drained) begin
        sweep_state <= SweepIdle;
        done        <= 1'b1;
      end
    end
  end

  // Read issue, which stops early when a surplus round is over
  assign stop = round_over;

  assign read_want = (sweep_state == SweepRun) && (issue_left != '0) && !stop &&
      ((FetchCountW + 1)'(tc_outstanding) + (FetchCountW + 1)'(fetch_count) <
       (FetchCountW + 1)'(FetchDepth));
  assign write_want = !write_empty;
  assign tc_valid = read_want || write_want;
  assign write_fire = tc_gnt && write_want;
  assign read_fire = tc_gnt && !write_want;

  always_comb begin
    tc_req = '0;
    if (write_want) begin
      tc_req.lane_we     = write_head.lanes;
      tc_req.slot        = write_head.slot;
      tc_req.wdata.state = write_head.state;
    end else begin
      tc_req.slot = read_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_left  <= '0;
      read_slot   <= '0;
      return_slot <= '0;
    end else if (abandon) begin
      issue_left <= '0;
    end else if (start) begin
      issue_left  <= CountW'(NumSlots);
      read_slot   <= start_slot;
      return_slot <= start_slot;
    end else begin
      if (read_fire) begin
        issue_left <= issue_left - CountW'(1);
        read_slot  <= (read_slot + SlotW'(1)) & SlotMask;
      end
      if (tc_land) begin
        return_slot <= (return_slot + SlotW'(1)) & SlotMask;
      end
    end
  end

  // Reads still out at an abandon come back later and are dropped
  assign tc_outstanding_next = tc_outstanding + FetchCountW'(read_fire) - FetchCountW'(tc_rvalid);
  assign tc_land = tc_rvalid && (tc_discard == '0) && !abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_outstanding <= '0;
      tc_discard     <= '0;
    end else begin
      tc_outstanding <= tc_outstanding_next;
      if (abandon) begin
        tc_discard <= tc_outstanding_next;
      end else if (tc_rvalid && (tc_discard != '0)) begin
        tc_discard <= tc_discard - FetchCountW'(1);
      end
    end
  end

  // T-CONT entries as read
  always_comb begin
    fetch_in       = '0;
    fetch_in.slot  = return_slot;
    fetch_in.conf  = tc_rdata.live;
    fetch_in.state = tc_rdata.state;
    fetch_in.rec   = tc_rdata.stat[stat_index];
    fetch_in.hint  = tc_rdata.hint[hint_index];
  end

  olv_sweep_fifo #(
      .Depth (FetchDepth),
      .data_t(fetch_t)
  ) u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .push     (tc_land),
      .push_data(fetch_in),
      .pop      (onu_read_fire),
      .head     (fetch_head),
      .empty    (fetch_empty),
      .full     (fetch_full),
      .count    (fetch_count)
  );

  // ONU reads, list writes first
  assign onu_write_want = !link_empty;
  assign onu_read_want = !fetch_empty && !join_full;
  assign onu_valid = onu_write_want || onu_read_want;
  assign onu_write_fire = onu_gnt && onu_write_want;
  assign onu_read_fire = onu_gnt && !onu_write_want;

  always_comb begin
    onu_req = '0;
    if (onu_write_want) begin
      onu_req.lane_we[OnuLaneLive] = 1'b1;
      onu_req.lane_we[OnuLaneList] = 1'b1;
      onu_req.onu                  = link_head.onu;
      onu_req.wdata.live           = link_head.live;
      onu_req.wdata.list           = link_head.list;
    end else begin
      onu_req.onu = fetch_head.conf.onu & OnuMask;
    end
  end

  assign onu_outstanding_next = onu_outstanding + JoinCountW'(onu_read_fire) -
      JoinCountW'(onu_rvalid);
  assign onu_land = onu_rvalid && (onu_discard == '0) && !abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      onu_outstanding <= '0;
      onu_discard     <= '0;
    end else begin
      onu_outstanding <= onu_outstanding_next;
      if (abandon) begin
        onu_discard <= onu_outstanding_next;
      end else if (onu_rvalid && (onu_discard != '0)) begin
        onu_discard <= onu_discard - JoinCountW'(1);
      end
    end
  end

  olv_sweep_fifo #(
      .Depth (JoinDepth),
      .data_t(fetch_t)
  ) u_join (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .push     (onu_read_fire),
      .push_data(fetch_head),
      .pop      (join_pop),
      .head     (join_head),
      .empty    (join_empty),
      .full     (join_full),
      .count    (join_count)
  );

  assign onu_in = '{live: onu_rdata.live, list: onu_rdata.list};

  olv_sweep_fifo #(
      .Depth (JoinDepth),
      .data_t(onu_fetch_t)
  ) u_onu (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .push     (onu_land),
      .push_data(onu_in),
      .pop      (join_pop),
      .head     (onu_head),
      .empty    (onu_empty),
      .full     (onu_full),
      .count    (onu_count)
  );

  // Join of the two reads
  assign demand_ready = !demand_valid || charge_ready;
  assign join_ready = !join_valid || demand_ready;
  assign join_pop = !join_empty && !onu_empty && join_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid <= 1'b0;
    end else if (abandon) begin
      join_valid <= 1'b0;
    end else if (join_ready) begin
      join_valid <= join_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (join_pop) begin
      join_q <= '{tc: join_head, onu: onu_head};
    end
  end

  // Demand update
  olv_rpt_demand #(
      .Config(Config)
  ) u_demand (
      .conf           (join_q.tc.conf),
      .state          (join_q.tc.state),
      .rec            (join_q.tc.rec),
      .ctx            (pass_ctx),
      .min_grant      (sched.min_grant),
      .state_o        (demand_state),
      .rec_clear      (rec_clear),
      .drop_unprov    (drop_unprov),
      .drop_not_report(drop_not_report),
      .drop_late      (drop_late)
  );

  always_comb begin
    demand_d = '0;
    demand_d.slot = join_q.tc.slot;
    demand_d.onu = join_q.tc.conf.onu & OnuMask;
    demand_d.eligible = join_q.tc.conf.valid && join_q.onu.live.active;
    demand_d.conf = join_q.tc.conf;
    demand_d.state = join_q.tc.state;
    demand_d.hint = join_q.tc.hint;
    demand_d.onu_live = join_q.onu.live;
    demand_d.list = join_q.onu.list;

    // A slot cut at the end of the last surplus pass is served its deficit alone when round 1
    // comes back to it
    demand_d.turn = (mode == SweepSurplus) && turn_pending &&
        (join_q.tc.slot == turn_slot) && (join_q.tc.state.deficit != '0);
    if (mode == SweepFixed) begin
      demand_d.state                  = demand_state;
      demand_d.events.drop_unprov     = drop_unprov;
      demand_d.events.drop_not_report = drop_not_report;
      demand_d.events.drop_late       = drop_late;
      if (rec_clear) begin
        demand_d.lanes[LaneStat0+32'(stat_index)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_valid <= 1'b0;
    end else if (abandon) begin
      demand_valid <= 1'b0;
    end else if (demand_ready) begin
      demand_valid <= join_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (demand_ready && join_valid) begin
      demand_q <= demand_d;
    end
  end

  // Offer, room and lists
  olv_sweep_charge #(
      .Config     (Config),
      .LinkHistory(LinkHistory)
  ) u_charge (
      .clk           (clk),
      .rst_n         (rst_n),
      .mode          (mode),
      .start         (start),
      .fixed_start   (fixed_start),
      .abandon       (abandon),
      .room_init     (room_init),
      .map_tag       (map_tag),
      .quantum       (round_quantum),
      .first_round   (first_round),
      .sched         (sched),
      .overhead      (overhead),
      .in_valid      (demand_valid),
      .in_ready      (charge_ready),
      .in_slot       (demand_q.slot),
      .in_onu        (demand_q.onu),
      .in_eligible   (demand_q.eligible),
      .in_conf       (demand_q.conf),
      .in_state      (demand_q.state),
      .in_hint       (demand_q.hint),
      .in_onu_live   (demand_q.onu_live),
      .in_list       (demand_q.list),
      .in_lanes      (demand_q.lanes),
      .in_events     (demand_q.events),
      .in_turn       (demand_q.turn),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr_slot       (wr_slot),
      .wr_lanes      (wr_lanes),
      .wr_state      (wr_state),
      .link_valid    (link_valid),
      .link_onu      (link_onu),
      .link_live     (link_live),
      .link_list     (link_list),
      .ploam_onu     (ploam_onu),
      .ploam_pending (ploam_pending),
      .ploam_charge  (ploam_charge),
      .ploam_fixed   (ploam_fixed),
      .open_vec      (open_vec),
      .fixed_open_vec(fixed_open_vec),
      .room          (room),
      .weight_sum    (weight_sum),
      .shortfall     (shortfall),
      .resume_valid  (resume_valid),
      .resume_slot   (resume_slot),
      .resume_cut    (resume_cut),
      .events        (events),
      .round_over    (round_over),
      .busy          (charge_busy)
  );

  // Write-back queues
  assign wr_ready = !write_full && !link_full;

  olv_sweep_fifo #(
      .Depth (WriteDepth),
      .data_t(tc_write_t)
  ) u_write (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .push     (wr_valid && wr_ready),
      .push_data('{slot: wr_slot, lanes: wr_lanes, state: wr_state}),
      .pop      (write_fire),
      .head     (write_head),
      .empty    (write_empty),
      .full     (write_full),
      .count    (write_count)
  );

  olv_sweep_fifo #(
      .Depth (LinkDepth),
      .data_t(onu_write_t)
  ) u_link (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .push     (link_valid && wr_ready),
      .push_data('{onu: link_onu, live: link_live, list: link_list}),
      .pop      (onu_write_fire),
      .head     (link_head),
      .empty    (link_empty),
      .full     (link_full),
      .count    (link_count)
  );

  // The sweep is done once its last write has been granted
  assign drained = ((issue_left == '0) || stop) && (tc_outstanding == '0) &&
      (onu_outstanding == '0) && fetch_empty && join_empty && onu_empty && !join_valid &&
      !demand_valid && !charge_busy && write_empty && link_empty;

  // Assertions
`ifndef SYNTHESIS
  logic       [CountW-1:0] slots_written;
  logic                    write_waited;
  tc_write_t               write_before;
  logic                    link_waited;
  onu_write_t              link_before;
  logic                    ran_before;
  logic                    done_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_written <= '0;
      write_waited  <= 1'b0;
      write_before  <= '0;
      link_waited   <= 1'b0;
      link_before   <= '0;
      ran_before    <= 1'b0;
      done_before   <= 1'b0;
    end else begin
      if (start) begin
        slots_written <= '0;
      end else if (write_fire) begin
        slots_written <= slots_written + CountW'(1);
      end
      write_waited <= write_want && !tc_gnt && !abandon;
      write_before <= write_head;
      link_waited  <= onu_write_want && !onu_gnt && !abandon;
      link_before  <= link_head;
      ran_before   <= (sweep_state == SweepRun);
      done_before  <= done;
    end
  end

  olv_sweep_one_tc_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_fire && write_fire));

  olv_sweep_one_onu_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(onu_read_fire && onu_write_fire));

  // A write that lost arbitration asks again with the same data
  olv_sweep_write_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_waited |-> write_want && write_head == write_before);

  olv_sweep_link_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_waited |-> onu_write_want && link_head == link_before);

  olv_sweep_tc_return_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_rvalid |-> tc_outstanding != '0);

  olv_sweep_onu_return_a :
  assert property (@(posedge clk) disable iff (!rst_n) onu_rvalid |-> onu_outstanding != '0);

  olv_sweep_onu_pairs_a :
  assert property (@(posedge clk) disable iff (!rst_n) onu_count <= join_count);

  olv_sweep_idle_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_state == SweepIdle |-> !tc_valid && !onu_valid);

  olv_sweep_start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> sweep_state == SweepIdle);

  olv_sweep_done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> ran_before && sweep_state == SweepIdle && !done_before);

  olv_sweep_slots_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) slots_written <= CountW'(NumSlots));

  olv_sweep_fetch_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (FetchCountW + 1)'(tc_outstanding) + (FetchCountW + 1)'(fetch_count) <=
      (FetchCountW + 1)'(FetchDepth));

  olv_sweep_fetch_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_land |-> !fetch_full || onu_read_fire);

  olv_sweep_onu_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) onu_land |-> !onu_full || join_pop);

  olv_sweep_written_at_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> write_count == '0 && link_count == '0);

  olv_sweep_fixed_all_slots_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && mode != SweepSurplus |-> slots_written == CountW'(NumSlots));
`endif

endmodule
