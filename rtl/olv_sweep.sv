// Sweep engine: the fixed sweep, the assured sweep and the sweeps of the surplus rounds
//
// A sweep reads every slot's T-CONT entry in slot order, runs the demand update and the hint check
// as the entry lands, then reads the entry of the slot's ONU and passes the slot to
// olv_sweep_charge, which makes the grant, charges the room and links the burst lists, and then to
// olv_sweep_sums, which gathers what the next surplus round is sized from. Write-backs take
// priority over reads on each SRAM port and reads run ahead of them with several slots in flight,
// so a sweep costs two SRAM cycles per slot. Any request that loses arbitration is simply asked
// again.

module olv_sweep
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

    // Sequence
    input phase_e                   phase,
    input logic                     phase_start,
    input logic                     abandon,
    input logic                     round_start,
    input logic                     finishing,
    input logic                     probing,
    input logic      [QuantumW-1:0] quantum,
    input logic      [QuantumW-1:0] level,
    input logic      [QuantumW-1:0] level_finish,
    input logic      [   SlotW-1:0] first_slot,
    input logic                     turn_open,
    input logic                     unfinished,
    input pass_ctx_t                pass_ctx,
    input sched_t                   sched,

    // Room at the start of the map
    input logic [MaxProfiles-1:0][WordW-1:0] overhead,
    input logic [      WordW-1:0]            prefix,

    // T-CONT SRAM
    output logic         tc_valid,
    output tc_request_t  tc_req,
    input  logic         tc_gnt,
    input  logic         tc_rvalid,
    // The shadow lane and the lanes of other frames are read along and left unused
    // verilator lint_off UNUSEDSIGNAL
    input  tc_response_t tc_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // ONU SRAM
    output logic          onu_valid,
    output onu_request_t  onu_req,
    input  logic          onu_gnt,
    input  logic          onu_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  onu_response_t onu_rdata,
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
    output logic                      done,
    output logic    [      WordW-1:0] room,
    output logic    [ WeightSumW-1:0] weight_sum,
    output logic    [        SlotW:0] open_count,
    output logic    [      WordW-1:0] pending_extras,
    output logic    [DeficitSumW-1:0] deficit_sum,
    output logic    [LevelWordsW-1:0] level_words,
    output logic    [ WeightSumW-1:0] level_weight,
    output logic    [      WordW-1:0] level_extras,
    output logic                      shortfall,
    output logic                      resume_valid,
    output logic    [      SlotW-1:0] resume_slot,
    output logic                      resume_cut,
    output logic                      round_stopped,
    output events_t                   events
);

  localparam int unsigned NumSlots = Config.num_tcont;
  localparam logic [SlotW-1:0] SlotMask = SlotW'(NumSlots - 1);
  localparam logic [OnuW-1:0] OnuMask = OnuW'(Config.num_onu - 1);
  localparam logic [WordW-1:0] FrameWords = WordW'(Config.frame_words);

  // Queue depths, the least that keep one slot every two cycles without contention, given that a
  // read may go out in the cycle a slot leaves the join queue
  localparam int unsigned JoinDepth = 2;
  localparam int unsigned JoinCountW = $clog2(JoinDepth + 1);

  // Older slots that can sit between a slot's ONU read and its charge step (the join queue less
  // one and the charge step), plus the ONU write still on its way. The counted flags, written a
  // stage later, need a history of the same depth.
  localparam int unsigned LinkHistory = JoinDepth + 1;

  typedef enum logic {
    SweepIdle,
    SweepRun
  } sweep_state_e;

  // A slot as it lands, after the demand update and the hint check; the record and the hint are
  // spent here, so only their outcome travels on
  typedef struct packed {
    logic [SlotW-1:0] slot;
    tc_conf_t         conf;
    tc_state_t        state;
    logic             rec_clear;
    logic             drop_unprov;
    logic             drop_not_report;
    logic             drop_late;
    logic             hint_valid;
    logic             hint_match;
    logic [WordW-1:0] hint_words;
    logic             turn;
    logic             passed;
  } landed_t;

  typedef struct packed {
    landed_t       tc;
    onu_response_t onu;
    logic          eligible;
  } join_t;

  // Control
  sweep_state_e                   sweep_state;
  sweep_mode_e                    mode;
  logic                           fixed_start;
  logic                           assured_start;
  logic                           start;
  logic                           first_round;
  logic          [ SweepTagW-1:0] sweep_tag;
  logic                           round_finishing;
  logic                           turn_pending;
  logic          [     SlotW-1:0] finish_slot;
  logic          [ WeightedW-1:0] join_weighted;
  logic                           weigh_ready;
  logic          [JoinCountW+1:0] weigh_pending;
  logic          [    CountW-1:0] issue_left;
  logic          [     SlotW-1:0] read_slot;
  logic          [     SlotW-1:0] return_slot;
  logic                           stop;
  logic                           round_over;
  logic                           drained;
  logic          [     WordW-1:0] room_init;
  logic          [      TagW-1:0] map_tag;
  logic                           stat_index;
  logic          [           1:0] hint_index;

  // T-CONT port
  logic                           read_want;
  logic                           write_want;
  logic                           read_fire;
  logic                           write_fire;
  logic          [JoinCountW-1:0] tc_outstanding;
  logic          [JoinCountW-1:0] tc_outstanding_next;
  logic          [JoinCountW-1:0] tc_discard;
  logic                           tc_land;
  landed_t                        land_in;
  tc_state_t                      demand_state;
  logic                           rec_clear;
  logic                           drop_unprov;
  logic                           drop_not_report;
  logic                           drop_late;
  hint_rec_t                      hint_in;
  logic          [      OnuW-1:0] fetch_head;
  logic                           fetch_empty;
  logic                           fetch_bypass;
  logic          [      OnuW-1:0] land_onu;
  logic                           fetch_full;
  logic          [JoinCountW-1:0] fetch_count;

  // ONU port
  logic                           onu_read_want;
  logic                           onu_write_want;
  logic                           onu_read_fire;
  logic                           onu_write_fire;
  logic          [JoinCountW-1:0] onu_outstanding;
  logic          [JoinCountW-1:0] onu_outstanding_next;
  logic          [JoinCountW-1:0] onu_discard;
  logic                           onu_land;
  landed_t                        join_head;
  logic                           join_empty;
  logic                           join_full;
  logic          [JoinCountW-1:0] join_count;
  onu_response_t                  onu_in;
  onu_response_t                  onu_head;
  onu_response_t                  onu_join;
  logic                           onu_ready;
  logic                           onu_empty;
  logic                           onu_full;
  logic          [JoinCountW-1:0] onu_count;
  logic                           join_pop;

  // Join stage
  join_t                          join_d;
  logic                           join_valid;
  logic          [   TcLanes-1:0] join_lanes;
  events_t                        join_events;
  logic                           charge_ready;
  logic                           charge_busy;
  logic                           round_cut;
  logic          [      OnuW-1:0] visit_onu;
  tc_conf_t                       visit_conf;
  tc_state_t                      visit_state;
  logic                           visit_eligible;
  logic                           visit_again;
  logic          [       WordW:0] visit_extras;
  logic          [  DeficitW-1:0] visit_product;
  logic                           visit_take;
  logic                           visit_leave;
  logic                           visit_counted;
  logic                           visit_counted_level;
  logic                           visit_mark;
  logic                           mark_counted;
  logic                           mark_counted_level;
  logic                           sums_busy;

  // Write-back
  logic                           wr_valid;
  logic          [     SlotW-1:0] wr_slot;
  logic          [   TcLanes-1:0] wr_lanes;
  tc_state_t                      wr_state;
  logic                           link_valid;
  logic          [      OnuW-1:0] link_onu;
  onu_conf_t                      link_shadow;
  onu_conf_t                      link_live;
  onu_list_t                      link_list;

  // Sweep control
  assign fixed_start = phase_start && (phase == PhFixed) && !abandon;
  assign assured_start = phase_start && (phase == PhAssured) && !abandon;
  assign start = fixed_start || assured_start || (round_start && !abandon);
  assign room_init = (prefix < FrameWords) ? FrameWords - prefix : '0;
  assign map_tag = pass_ctx.frame + TagW'(1);
  assign stat_index = !pass_ctx.frame[0];
  assign hint_index = map_tag[1:0];

  // Each sweep of a map counts ONUs under its own tag: 0 in the fixed sweep, 1 in the assured
  // sweep, then one more for every round
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_tag <= '0;
    end else if (fixed_start) begin
      sweep_tag <= '0;
    end else if (assured_start) begin
      sweep_tag <= SweepTagW'(1);
    end else if (start) begin
      sweep_tag <= sweep_tag + SweepTagW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_state     <= SweepIdle;
      mode            <= SweepFixed;
      first_round     <= 1'b0;
      round_finishing <= 1'b0;
      turn_pending    <= 1'b0;
      finish_slot     <= '0;
      done            <= 1'b0;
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
          mode            <= SweepSurplus;
          first_round     <= probing;
          round_finishing <= finishing;
          turn_pending    <= turn_open && finishing;
          finish_slot     <= first_slot & SlotMask;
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
      ((JoinCountW + 1)'(tc_outstanding) + (JoinCountW + 1)'(join_count) <
       (JoinCountW + 1)'(JoinDepth) + (JoinCountW + 1)'(join_pop));
  assign write_want = wr_valid;
  assign tc_valid = read_want || write_want;
  assign write_fire = tc_gnt && write_want;
  assign read_fire = tc_gnt && !write_want;

  always_comb begin
    tc_req = '0;
    if (write_want) begin
      tc_req.lane_we     = wr_lanes;
      tc_req.slot        = wr_slot;
      tc_req.wdata.state = wr_state;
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
      read_slot   <= '0;
      return_slot <= '0;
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
  assign tc_outstanding_next = tc_outstanding + JoinCountW'(read_fire) - JoinCountW'(tc_rvalid);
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
        tc_discard <= tc_discard - JoinCountW'(1);
      end
    end
  end

  // Demand update and hint check as the entry lands
  olv_rpt_demand #(
      .Config(Config)
  ) u_demand (
      .clk            (clk),
      .rst_n          (rst_n),
      .conf           (tc_rdata.live),
      .state          (tc_rdata.state),
      .rec            (tc_rdata.stat[stat_index]),
      .ctx            (pass_ctx),
      .min_grant      (sched.min_grant),
      .state_o        (demand_state),
      .rec_clear      (rec_clear),
      .drop_unprov    (drop_unprov),
      .drop_not_report(drop_not_report),
      .drop_late      (drop_late)
  );

  assign hint_in = tc_rdata.hint[hint_index];

  // Weighted quantum
  olv_sweep_weigh #(
      .Depth(JoinDepth)
  ) u_weigh (
      .clk          (clk),
      .rst_n        (rst_n),
      .mode         (mode),
      .start        (start),
      .fixed_start  (fixed_start),
      .assured_start(assured_start),
      .abandon      (abandon),
      .quantum      (quantum),
      .level        (level),
      .level_finish (level_finish),
      .first_slot   (first_slot),
      .turn_open    (turn_open),
      .unfinished   (unfinished),
      .land         (tc_land),
      .land_slot    (return_slot),
      .land_weight  (tc_rdata.live.weight),
      .pop          (join_pop),
      .weighted     (join_weighted),
      .ready        (weigh_ready),
      .pending      (weigh_pending)
  );

  always_comb begin
    land_in = '0;
    land_in.slot = return_slot;
    land_in.conf = tc_rdata.live;
    land_in.state = tc_rdata.state;
    land_in.hint_valid = hint_in.valid;
    land_in.hint_match = (hint_in.frame == map_tag) && tc_rdata.live.hint_en &&
        (hint_in.alloc_id == tc_rdata.live.alloc_id);
    land_in.hint_words = hint_in.words;

    // Every surplus sweep reads all slots from 0, so that the weight sum counts every slot. A
    // finishing round passes over the slots below the resume pointer and serves a slot cut at
    // the pointer its deficit alone.
    land_in.passed = (mode == SweepSurplus) && round_finishing && (return_slot < finish_slot);
    land_in.turn = (mode == SweepSurplus) && turn_pending && (return_slot == finish_slot);

    if (mode == SweepFixed) begin
      land_in.state           = demand_state;
      land_in.rec_clear       = rec_clear;
      land_in.drop_unprov     = drop_unprov;
      land_in.drop_not_report = drop_not_report;
      land_in.drop_late       = drop_late;
    end
  end

  // The ONU index waits apart for its read, unless the read goes out as the entry lands; the rest
  // of the slot goes to the join queue
  assign fetch_bypass = tc_land && fetch_empty;
  assign land_onu = tc_rdata.live.onu & OnuMask;

  olv_sweep_fifo #(
      .Depth (JoinDepth),
      .data_t(logic [OnuW-1:0])
  ) u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .push     (tc_land && !(fetch_bypass && onu_read_fire)),
      .push_data(land_onu),
      .pop      (onu_read_fire && !fetch_empty),
      .head     (fetch_head),
      .empty    (fetch_empty),
      .full     (fetch_full),
      .count    (fetch_count)
  );

  olv_sweep_fifo #(
      .Depth (JoinDepth),
      .data_t(landed_t)
  ) u_join (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .push     (tc_land),
      .push_data(land_in),
      .pop      (join_pop),
      .head     (join_head),
      .empty    (join_empty),
      .full     (join_full),
      .count    (join_count)
  );

  // ONU reads, list writes first
  assign onu_write_want = link_valid;
  assign onu_read_want = !fetch_empty || fetch_bypass;
  assign onu_valid = onu_write_want || onu_read_want;
  assign onu_write_fire = onu_gnt && onu_write_want;
  assign onu_read_fire = onu_gnt && !onu_write_want;

  always_comb begin
    onu_req = '0;
    if (onu_write_want) begin
      onu_req.lane_we      = '1;
      onu_req.onu          = link_onu;
      onu_req.wdata.shadow = link_shadow;
      onu_req.wdata.live   = link_live;
      onu_req.wdata.list   = link_list;
    end else begin
      onu_req.onu = fetch_empty ? land_onu : fetch_head;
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

  assign onu_in = onu_rdata;

  olv_sweep_fifo #(
      .Depth (JoinDepth),
      .data_t(onu_response_t)
  ) u_onu (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .push     (onu_land && !(onu_empty && join_pop)),
      .push_data(onu_in),
      .pop      (join_pop && !onu_empty),
      .head     (onu_head),
      .empty    (onu_empty),
      .full     (onu_full),
      .count    (onu_count)
  );

  // Join of the two reads; an ONU entry that finds its slot waiting joins as it lands
  assign onu_ready  = !onu_empty || onu_land;
  assign onu_join   = onu_empty ? onu_in : onu_head;

  // The charge step takes a slot straight from the heads of the two queues
  assign join_valid = !join_empty && onu_ready;
  assign join_pop   = join_valid && charge_ready;

  always_comb begin
    join_d          = '0;
    join_d.tc       = join_head;
    join_d.onu      = onu_join;
    join_d.eligible = join_head.conf.valid && onu_join.live.active;
  end

  always_comb begin
    join_lanes = '0;
    join_lanes[LaneStat0+32'(stat_index)] = join_d.tc.rec_clear;
    join_events = '0;
    join_events.drop_unprov = join_d.tc.drop_unprov;
    join_events.drop_not_report = join_d.tc.drop_not_report;
    join_events.drop_late = join_d.tc.drop_late;
  end

  // Offer, room and lists
  olv_sweep_charge #(
      .Config     (Config),
      .LinkHistory(LinkHistory)
  ) u_charge (
      .clk                (clk),
      .rst_n              (rst_n),
      .mode               (mode),
      .start              (start),
      .fixed_start        (fixed_start),
      .abandon            (abandon),
      .room_init          (room_init),
      .hint_lane          (hint_index),
      .first_round        (first_round),
      .sweep_tag          (sweep_tag),
      .sched              (sched),
      .overhead           (overhead),
      .in_valid           (join_valid),
      .in_ready           (charge_ready),
      .in_slot            (join_d.tc.slot),
      .in_onu             (join_d.tc.conf.onu & OnuMask),
      .in_eligible        (join_d.eligible),
      .in_conf            (join_d.tc.conf),
      .in_state           (join_d.tc.state),
      .in_hint_valid      (join_d.tc.hint_valid),
      .in_hint_match      (join_d.tc.hint_match),
      .in_hint_words      (join_d.tc.hint_words),
      .in_onu_shadow      (join_d.onu.shadow),
      .in_onu_live        (join_d.onu.live),
      .in_list            (join_d.onu.list),
      .in_lanes           (join_lanes),
      .in_events          (join_events),
      .in_turn            (join_d.tc.turn),
      .in_passed          (join_d.tc.passed),
      .in_weighted        (DeficitW'(join_weighted)),
      .wr_valid           (wr_valid),
      .wr_done            (write_fire),
      .wr_slot            (wr_slot),
      .wr_lanes           (wr_lanes),
      .wr_state           (wr_state),
      .link_valid         (link_valid),
      .link_done          (onu_write_fire),
      .link_onu           (link_onu),
      .link_shadow        (link_shadow),
      .link_live          (link_live),
      .link_list          (link_list),
      .ploam_onu          (ploam_onu),
      .ploam_pending      (ploam_pending),
      .ploam_charge       (ploam_charge),
      .ploam_fixed        (ploam_fixed),
      .visit_take         (visit_take),
      .visit_leave        (visit_leave),
      .visit_onu          (visit_onu),
      .visit_conf         (visit_conf),
      .visit_state        (visit_state),
      .visit_eligible     (visit_eligible),
      .visit_again        (visit_again),
      .visit_extras       (visit_extras),
      .visit_product      (visit_product),
      .visit_counted      (visit_counted),
      .visit_counted_level(visit_counted_level),
      .visit_mark         (visit_mark),
      .mark_counted       (mark_counted),
      .mark_counted_level (mark_counted_level),
      .open_vec           (open_vec),
      .fixed_open_vec     (fixed_open_vec),
      .room               (room),
      .shortfall          (shortfall),
      .resume_valid       (resume_valid),
      .resume_slot        (resume_slot),
      .resume_cut         (resume_cut),
      .round_stopped      (round_stopped),
      .round_cut          (round_cut),
      .events             (events),
      .round_over         (round_over),
      .busy               (charge_busy)
  );

  // Sums for the next round
  olv_sweep_sums #(
      .Config      (Config),
      .CountHistory(LinkHistory)
  ) u_sums (
      .clk                (clk),
      .rst_n              (rst_n),
      .mode               (mode),
      .start              (start),
      .round_cut          (round_cut),
      .min_grant          (sched.min_grant),
      .visit_take         (visit_take),
      .visit_leave        (visit_leave),
      .visit_onu          (visit_onu),
      .visit_conf         (visit_conf),
      .visit_state        (visit_state),
      .visit_eligible     (visit_eligible),
      .visit_again        (visit_again),
      .visit_extras       (visit_extras),
      .visit_product      (visit_product),
      .visit_counted      (visit_counted),
      .visit_counted_level(visit_counted_level),
      .visit_mark         (visit_mark),
      .mark_counted       (mark_counted),
      .mark_counted_level (mark_counted_level),
      .open_vec           (open_vec),
      .weight_sum         (weight_sum),
      .open_count         (open_count),
      .pending_extras     (pending_extras),
      .deficit_sum        (deficit_sum),
      .level_words        (level_words),
      .level_weight       (level_weight),
      .level_extras       (level_extras),
      .busy               (sums_busy)
  );

  // The sweep is done once its last write has been granted
  assign drained = ((issue_left == '0) || stop) && (tc_outstanding == '0) &&
      (onu_outstanding == '0) && join_empty && onu_empty && !charge_busy && !sums_busy &&
      !wr_valid && !link_valid;

  // Assertions
`ifndef SYNTHESIS
  logic         [CountW-1:0] slots_written;
  logic                      write_waited;
  tc_request_t               write_before;
  logic                      link_waited;
  onu_request_t              link_before;
  logic                      ran_before;
  logic                      done_before;
  logic                      fixed_swept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_written <= '0;
      write_waited  <= 1'b0;
      write_before  <= '0;
      link_waited   <= 1'b0;
      link_before   <= '0;
      ran_before    <= 1'b0;
      done_before   <= 1'b0;
      fixed_swept   <= 1'b0;
    end else begin
      if (start) begin
        slots_written <= '0;
      end else if (write_fire) begin
        slots_written <= slots_written + CountW'(1);
      end
      write_waited <= write_want && !tc_gnt && !abandon;
      write_before <= tc_req;
      link_waited  <= onu_write_want && !onu_gnt && !abandon;
      link_before  <= onu_req;
      ran_before   <= (sweep_state == SweepRun);
      done_before  <= done;
      if (fixed_start) begin
        fixed_swept <= 1'b0;
      end else if (done && mode == SweepFixed) begin
        fixed_swept <= 1'b1;
      end
    end
  end

  // The ONU words hold no counted flags from an earlier map only after a whole fixed sweep, and
  // no two sweeps of a map share a tag
  olv_sweep_tag_after_fixed_a :
  assert property (@(posedge clk) disable iff (!rst_n) assured_start |-> fixed_swept);

  olv_sweep_tag_unique_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !fixed_start && !assured_start |-> sweep_tag != '0 && sweep_tag != '1);

  olv_sweep_one_tc_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_fire && write_fire));

  olv_sweep_one_onu_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(onu_read_fire && onu_write_fire));

  // A write that lost arbitration asks again with the same data
  olv_sweep_write_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_waited |-> write_want && tc_req == write_before);

  // A write-back clears only the status lane of the frame before the pass. The exception is a
  // write that a cut fixed sweep makes in the abandon cycle, after the frame has turned.
  olv_sweep_stat_lane_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire && !abandon |->
      (tc_req.lane_we & StatLanes & ~(TcLanes'(1) << (LaneStat0 + 32'(stat_index)))) == '0);

  olv_sweep_link_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_waited |-> onu_write_want && onu_req == link_before);

  olv_sweep_tc_return_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_rvalid |-> tc_outstanding != '0);

  olv_sweep_onu_return_a :
  assert property (@(posedge clk) disable iff (!rst_n) onu_rvalid |-> onu_outstanding != '0);

  olv_sweep_onu_pairs_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      JoinCountW'(onu_count + fetch_count) <= join_count);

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

  olv_sweep_join_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (JoinCountW + 1)'(tc_outstanding) + (JoinCountW + 1)'(join_count) <=
      (JoinCountW + 1)'(JoinDepth));

  olv_sweep_fetch_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_land |-> !fetch_full || (onu_read_fire && !fetch_empty));

  // The product of every slot in the join queue is queued, registered or being formed, and the
  // slot at the head has it by the time its ONU entry is back, whether or not it leaves then
  olv_sweep_weigh_pairs_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      weigh_pending == (JoinCountW + 2)'(join_count));

  olv_sweep_weigh_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) join_valid |-> weigh_ready);

  olv_sweep_join_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_land |-> !join_full || join_pop);

  olv_sweep_onu_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      onu_land |-> !onu_full || (join_pop && !onu_empty));

  olv_sweep_written_at_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !wr_valid && !link_valid);

  olv_sweep_fixed_all_slots_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && mode != SweepSurplus |-> slots_written == CountW'(NumSlots));

  // Every sweep starts at slot 0, and a round that reached its last slot wrote every slot
  olv_sweep_from_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> read_slot == '0);

  olv_sweep_whole_round_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && mode == SweepSurplus && !round_stopped |-> slots_written == CountW'(NumSlots));

  olv_sweep_passed_finishing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_land && land_in.passed |-> round_finishing && !land_in.turn);
`endif

endmodule
