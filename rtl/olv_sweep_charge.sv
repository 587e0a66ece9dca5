// Offer, room and burst-list step of the sweep engine
//
// Slots arrive in slot order after the demand update. One register stage works out each slot's
// offer for the running sweep (fixed, assured or surplus) and everything about its cost that
// does not depend on the room. The charge step then takes the slot in that register over two
// cycles: the first picks the extras from the burst-open bit and the PLOAMu query and sets the
// room after them against the offer, the second only chooses the grant, moves the room and links
// the slot into its ONU's burst list. A write-back stage behind them builds the new state lane and
// holds it, with the ONU write, until olv_sweep has both granted. That stage also shows the slot
// to the sums of the sweep, which return the counted flags the ONU write leaves for a burst that is
// still closed.

module olv_sweep_charge
  import olv_pkg::*;
#(
    parameter olv_config_t Config      = DefaultConfig,
    parameter int unsigned LinkHistory = 8
) (
    input logic clk,
    input logic rst_n,

    // Sweep control
    input sweep_mode_e                              mode,
    input logic                                     start,
    input logic                                     fixed_start,
    input logic                                     abandon,
    input logic        [      WordW-1:0]            room_init,
    input logic        [            1:0]            hint_lane,
    input logic                                     first_round,
    input logic        [  SweepTagW-1:0]            sweep_tag,
    input sched_t                                   sched,
    input logic        [MaxProfiles-1:0][WordW-1:0] overhead,

    // Slots after the demand update
    input  logic                     in_valid,
    output logic                     in_ready,
    input  logic      [   SlotW-1:0] in_slot,
    input  logic      [    OnuW-1:0] in_onu,
    input  logic                     in_eligible,
    input  tc_conf_t                 in_conf,
    input  tc_state_t                in_state,
    input  logic                     in_hint_valid,
    input  logic                     in_hint_match,
    input  logic      [   WordW-1:0] in_hint_words,
    input  onu_conf_t                in_onu_shadow,
    input  onu_conf_t                in_onu_live,
    input  onu_list_t                in_list,
    input  logic      [ TcLanes-1:0] in_lanes,
    input  events_t                  in_events,
    input  logic                     in_turn,
    input  logic                     in_passed,
    input  logic      [DeficitW-1:0] in_weighted,

    // Write-back
    output logic                    wr_valid,
    input  logic                    wr_done,
    output logic      [  SlotW-1:0] wr_slot,
    output logic      [TcLanes-1:0] wr_lanes,
    output tc_state_t               wr_state,
    output logic                    link_valid,
    input  logic                    link_done,
    output logic      [   OnuW-1:0] link_onu,
    output onu_conf_t               link_shadow,
    output onu_conf_t               link_live,
    output onu_list_t               link_list,

    // PLOAMu requests
    output logic [OnuW-1:0] ploam_onu,
    input  logic            ploam_pending,
    output logic            ploam_charge,
    output logic            ploam_fixed,

    // Slot in the write-back stage, shown to the sums
    output logic                     visit_take,
    output logic                     visit_leave,
    output logic      [    OnuW-1:0] visit_onu,
    output tc_conf_t                 visit_conf,
    output tc_state_t                visit_state,
    output logic                     visit_eligible,
    output logic                     visit_again,
    output logic      [     WordW:0] visit_extras,
    output logic      [DeficitW-1:0] visit_product,
    output logic                     visit_counted,
    output logic                     visit_counted_level,
    output logic                     visit_mark,
    input  logic                     mark_counted,
    input  logic                     mark_counted_level,

    // Results
    output logic    [Config.num_onu-1:0] open_vec,
    output logic    [Config.num_onu-1:0] fixed_open_vec,
    output logic    [         WordW-1:0] room,
    output logic                         shortfall,
    output logic                         resume_valid,
    output logic    [         SlotW-1:0] resume_slot,
    output logic                         resume_cut,
    output logic                         round_stopped,
    output logic                         round_cut,
    output events_t                      events,
    output logic                         round_over,
    output logic                         busy
);

  localparam int unsigned NumOnus = Config.num_onu;
  localparam int unsigned OnuIndexW = (NumOnus > 1) ? $clog2(NumOnus) : 1;
  localparam int unsigned ExtrasW = WordW + 1;
  localparam int unsigned LeftW = ExtrasW + 2;
  localparam int unsigned ReserveW = ExtrasW + 1;

  typedef struct packed {
    logic [SlotW-1:0]    slot;
    logic [OnuW-1:0]     onu;
    tc_conf_t            conf;
    tc_state_t           state;
    onu_conf_t           onu_shadow;
    onu_conf_t           onu_live;
    onu_list_t           list;
    logic                tag_match;
    logic                counted_level;
    logic                eligible;
    logic                passed;
    logic                first;
    logic                open;
    logic [ExtrasW-1:0]  extras_open;
    logic [ExtrasW-1:0]  extras_closed;
    logic [ExtrasW-1:0]  extras_ploam;
    logic [WordW-1:0]    words;
    logic                request;
    logic [DeficitW-1:0] product;
    logic [TcLanes-1:0]  lanes;
    events_t             events;
  } offer_stage_t;

  // The room after the extras is set against the offer here, so that the second cycle only
  // chooses among precomputed results and the room loop holds no carry chain
  typedef struct packed {
    logic               open;
    logic               ploam;
    logic [ExtrasW-1:0] extras;
    room_t              room;
    logic               fits;
    logic [WordW-1:0]   rest;
    sp_fit_t            fit;
    onu_list_t          list;
    logic               absorber;
    logic               keep_reserve;
    logic               keep_ok;
    logic [WordW-1:0]   keep_words;
  } charge_stage_t;

  typedef struct packed {
    logic [SlotW-1:0]    slot;
    logic [OnuW-1:0]     onu;
    tc_conf_t            conf;
    tc_state_t           state;
    logic                eligible;
    logic                alloc;
    logic [WordW-1:0]    data;
    logic                link;
    logic [SlotW-1:0]    next;
    onu_conf_t           onu_shadow;
    onu_conf_t           onu_live;
    onu_list_t           list;
    logic                mark;
    logic                counted;
    logic                counted_level;
    logic [TcLanes-1:0]  lanes;
    logic                again;
    logic [ExtrasW-1:0]  extras;
    logic [DeficitW-1:0] product;
    logic                burst_open;
  } post_stage_t;

  typedef struct packed {
    logic            valid;
    logic [OnuW-1:0] onu;
    onu_list_t       list;
  } link_entry_t;

  // Offer stage
  offer_stage_t                    offer_d;
  offer_stage_t                    offer_q;
  logic                            offer_valid;
  logic                            offer_take;
  logic                            offer_skip;
  tc_state_t                       fixed_state;
  logic          [      WordW-1:0] fixed_words;
  logic                            fixed_request;
  tc_state_t                       assured_state;
  logic          [      WordW-1:0] assured_words;
  logic                            hint_clear;
  logic                            hint_drop;
  sp_offer_t                       stage_offer;
  sp_offer_t                       surplus_d;
  sp_offer_t                       surplus_q;
  logic          [    ExtrasW-1:0] dbru_words;
  logic          [    ExtrasW-1:0] burst_words;

  // Charge stage
  charge_stage_t                   charge_d;
  charge_stage_t                   charge_q;
  logic                            charge_valid;
  sp_fit_t                         surplus_fit;
  logic          [      WordW-1:0] charge_want;
  logic          [      LeftW-1:0] room_left;
  logic                            fire;
  logic                            fixed_alloc;
  logic                            fixed_shortfall;
  logic          [      WordW-1:0] assured_grant;
  logic                            assured_alloc;
  logic                            assured_shortfall;
  sp_grant_t                       surplus_grant;
  logic                            alloc;
  logic          [      WordW-1:0] data;
  logic                            slot_shortfall;
  logic                            link;
  logic                            clear;
  logic                            mark;
  tc_state_t                       state_new;
  onu_list_t                       list_new;
  link_entry_t   [LinkHistory-1:0] history;

  // Reserve for a burst that can take the rest
  logic          [   ProfileW-1:0] scan_profile;
  logic                            scan_busy;
  logic          [   ReserveW-1:0] reserve_profile;
  logic          [   ReserveW-1:0] reserve;
  logic                            absorber_closed;
  logic                            absorber_open;
  logic                            reserve_hold;
  logic          [     ReserveW:0] settled_bound;
  logic                            settled_absorber;
  logic          [    LeftW+1-1:0] reserve_down;
  logic          [    LeftW+1-1:0] reserve_left;
  logic          [      LeftW-1:0] whole_need;
  logic          [      WordW-1:0] keep_need;
  logic                            whole_room;

  // Write-back stage
  post_stage_t                     post_d;
  post_stage_t                     post_q;
  logic                            post_valid;
  logic                            post_link;
  logic                            post_free;
  logic                            post_leave;

  function automatic logic [OnuIndexW-1:0] onu_index(input logic [OnuW-1:0] onu);
    return onu[OnuIndexW-1:0];
  endfunction

  // Offers
  olv_gp_fixed #(
      .Config(Config)
  ) u_fixed (
      .clk        (clk),
      .rst_n      (rst_n),
      .conf       (in_conf),
      .eligible   (in_eligible),
      .state      (in_state),
      .sched      (sched),
      .state_o    (fixed_state),
      .words      (fixed_words),
      .request    (fixed_request),
      .fit_words  (offer_q.words),
      .fit_request(offer_q.request),
      .room       (charge_q.room),
      .alloc      (fixed_alloc),
      .shortfall  (fixed_shortfall)
  );

  olv_gp_assured #(
      .Config(Config)
  ) u_assured (
      .clk       (clk),
      .rst_n     (rst_n),
      .conf      (in_conf),
      .eligible  (in_eligible),
      .state     (in_state),
      .hint_valid(in_hint_valid),
      .hint_match(in_hint_match),
      .hint_words(in_hint_words),
      .state_o   (assured_state),
      .words     (assured_words),
      .hint_clear(hint_clear),
      .hint_drop (hint_drop),
      .fit_words (offer_q.words),
      .room      (charge_q.room),
      .grant     (assured_grant),
      .alloc     (assured_alloc),
      .shortfall (assured_shortfall)
  );

  olv_sp_stage #(
      .Config(Config)
  ) u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (in_valid),
      .conf       (in_conf),
      .eligible   (in_eligible),
      .state      (in_state),
      .weighted   (in_weighted),
      .turn       (in_turn),
      .first_round(first_round),
      .sched      (sched),
      .offer      (stage_offer)
  );

  assign dbru_words  = ExtrasW'(in_conf.src == SrcReport);
  assign burst_words = dbru_words + ExtrasW'(overhead[in_onu_live.profile]);

  always_comb begin
    offer_d               = '0;
    surplus_d             = '0;
    offer_d.slot          = in_slot;
    offer_d.onu           = in_onu;
    offer_d.conf          = in_conf;
    offer_d.onu_shadow    = in_onu_shadow;
    offer_d.onu_live      = in_onu_live;
    offer_d.list          = in_list;
    offer_d.eligible      = in_eligible;

    // Counted flags of this sweep; in the fixed sweep a tag other than 0 is stale
    offer_d.tag_match     = (in_list.counted_sweep == sweep_tag);
    offer_d.counted_level = offer_d.tag_match && in_list.counted_level;
    offer_d.passed        = in_passed;
    offer_d.product       = in_weighted;
    offer_d.lanes         = in_lanes;
    offer_d.events        = in_events;
    case (mode)
      SweepFixed: begin
        offer_d.state   = fixed_state;
        offer_d.words   = fixed_words;
        offer_d.request = fixed_request;
      end
      SweepAssured: begin
        offer_d.state = assured_state;

        // The rounds bound what a slot stopped at its maximum gathers by this deficit
        offer_d.state.deficit_start = assured_state.deficit;
        offer_d.words = assured_words;
        offer_d.request = (assured_words != '0);
        offer_d.events.hint_drop = hint_drop;
        if (hint_clear) begin
          offer_d.lanes[LaneHint0+32'(hint_lane)] = 1'b1;
        end
      end
      default: begin
        offer_d.state = in_state;
        surplus_d     = in_passed ? '0 : stage_offer;
      end
    endcase
    offer_d.first = !offer_d.state.alloc;

    // The open bit is looked up as the slot enters the offer register, which keeps the 256-way
    // select off the room loop. Only the slot that fires in the same cycle can still open the
    // burst before this one is charged.
    offer_d.open = open_vec[onu_index(in_onu)] ||
        (fire && link && (onu_index(offer_q.onu) == onu_index(in_onu)));

    // Extras other than the burst's own, which needs the open bit of the charge step
    if (offer_d.first) begin
      offer_d.extras_open   = dbru_words;
      offer_d.extras_closed = burst_words;
      offer_d.extras_ploam  = burst_words + ExtrasW'(PloamWords);
    end
  end

  // The slot in the offer register enters the charge step, and the register takes the next slot
  // when the charge step fires or skips it
  assign offer_take = offer_valid && !charge_valid;

  // A surplus round ends when the room runs out or at the first slot the room cuts
  assign offer_skip = round_over;
  assign in_ready   = !offer_valid || fire || (offer_take && offer_skip);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
    end else if (abandon) begin
      offer_valid <= 1'b0;
    end else if (in_ready) begin
      offer_valid <= in_valid;
    end
  end

  // The grant step reads the surplus offer in every cycle and checks that it is well formed, so
  // that register leaves reset empty rather than at whatever the flip-flops power up with
  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      offer_q <= offer_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      surplus_q <= '0;
    end else if (in_ready && in_valid) begin
      surplus_q <= surplus_d;
    end
  end

  // Charge step, first cycle: extras and offer against the room
  assign ploam_onu = offer_q.onu;

  olv_sp_grant #(
      .Config(Config)
  ) u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .offer        (surplus_q),
      .room         (charge_d.room),
      .fit          (surplus_fit),
      .fit_q        (charge_q.fit),
      .room_q       (charge_q.room),
      .fits_q       (charge_q.fits),
      .deficit      (offer_q.state.deficit),
      .deficit_start(offer_q.state.deficit_start),
      .max_words    (offer_q.conf.max_words),
      .keep_reserve (charge_q.keep_reserve),
      .keep_ok      (charge_q.keep_ok),
      .keep_words   (charge_q.keep_words),
      .grant        (surplus_grant),
      .fire         (fire)
  );

  assign charge_want = (mode == SweepSurplus) ? surplus_fit.want : offer_q.words;

  always_comb begin
    charge_d       = '0;
    charge_d.open  = offer_q.open;
    charge_d.ploam = offer_q.first && !charge_d.open && ploam_pending;
    if (charge_d.open) begin
      charge_d.extras = offer_q.extras_open;
    end else if (ploam_pending) begin
      charge_d.extras = offer_q.extras_ploam;
    end else begin
      charge_d.extras = offer_q.extras_closed;
    end
    charge_d.room.room_ok = (ExtrasW'(room) >= charge_d.extras);
    charge_d.room.avail = charge_d.room.room_ok ? room - charge_d.extras[WordW-1:0] : '0;

    // Whether the candidate fits, and the room it leaves, come from one subtraction of both
    // extras and candidate, so that no select waits between two carry chains
    room_left = LeftW'(room) - LeftW'(charge_d.extras) - LeftW'(charge_want);
    charge_d.fits = !room_left[LeftW-1];
    charge_d.rest = room_left[WordW-1:0];
    charge_d.fit = surplus_fit;

    // While an absorber's burst is still closed, a grant that leaves less than the reserve is cut
    // down to leave exactly the reserve, unless the slot can take the whole room. The cut-down
    // grant is worked out here, so that the room loop only selects the reserve as the room left.
    reserve_down = (LeftW + 1)'(room) - (LeftW + 1)'(charge_d.extras) - (LeftW + 1)'(reserve);
    reserve_left = reserve_down - (LeftW + 1)'(charge_want);
    whole_need = LeftW'(surplus_q.rem_least) + LeftW'(charge_d.extras);
    whole_room = whole_need >= LeftW'(room);
    keep_need = (surplus_q.need != '0) ? surplus_q.need : WordW'(1);
    charge_d.keep_reserve = (mode == SweepSurplus) && reserve_hold &&
        (ReserveW'(room) >= reserve) && reserve_left[LeftW] && !whole_room;
    charge_d.keep_ok = !reserve_down[LeftW] && (reserve_down[LeftW-1:0] >= LeftW'(keep_need));
    charge_d.keep_words = reserve_down[WordW-1:0];

    // A grant to a slot that can take the whole room ends the hold
    charge_d.absorber = whole_room;

    // Heads still on their way to the SRAM, newest last
    charge_d.list = offer_q.list;
    for (int index = LinkHistory - 1; index >= 0; index--) begin
      if (history[index].valid && (history[index].onu == offer_q.onu)) begin
        charge_d.list = history[index].list;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid <= 1'b0;
    end else if (abandon) begin
      charge_valid <= 1'b0;
    end else if (offer_take && !offer_skip) begin
      charge_valid <= 1'b1;
    end else if (fire) begin
      charge_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_take) begin
      charge_q <= charge_d;
    end
  end

  // Charge step, second cycle: grant, room and list
  always_comb begin
    case (mode)
      SweepFixed: begin
        alloc          = fixed_alloc;
        data           = offer_q.words;
        slot_shortfall = fixed_shortfall;
      end
      SweepAssured: begin
        alloc          = assured_alloc;
        data           = assured_grant;
        slot_shortfall = assured_shortfall;
      end
      default: begin
        alloc          = surplus_grant.alloc;
        data           = surplus_grant.data;
        slot_shortfall = 1'b0;
      end
    endcase
  end

  // A write-back leaves the stage in the cycle after its grants, which keeps the SRAM grants off
  // the path into the queues upstream
  assign post_free = !post_valid && !post_link;
  assign fire = charge_valid && post_free;
  assign link = alloc && offer_q.first;

  // A closed burst's ONU word is written too: the fixed sweep clears the counted flags an earlier
  // frame left, and the later sweeps leave the flags of a slot that may join the sums. Either
  // write keeps the list heads as they were read, which a closed burst never moved.
  assign clear = (mode == SweepFixed) && !link && !charge_q.open && !offer_q.tag_match;
  assign mark = (mode != SweepFixed) && !link && !charge_q.open && offer_q.eligible &&
      (offer_q.conf.weight != '0);

  always_comb begin
    list_new      = charge_q.list;
    list_new.head = offer_q.slot;
    if (mode == SweepFixed) begin
      list_new.fixed_head = offer_q.slot;
    end
  end

  always_comb begin
    post_d               = '0;
    post_d.slot          = offer_q.slot;
    post_d.onu           = offer_q.onu;
    post_d.conf          = offer_q.conf;
    post_d.state         = offer_q.state;
    post_d.eligible      = offer_q.eligible;
    post_d.alloc         = alloc;
    post_d.data          = data;
    post_d.link          = link;
    post_d.onu_shadow    = offer_q.onu_shadow;
    post_d.onu_live      = offer_q.onu_live;
    post_d.list          = link ? list_new : charge_q.list;
    post_d.mark          = mark;
    post_d.counted       = offer_q.tag_match;
    post_d.counted_level = offer_q.counted_level;
    post_d.lanes         = offer_q.lanes | (TcLanes'(1) << LaneState);
    post_d.again         = surplus_grant.again;
    post_d.extras        = charge_q.extras;
    post_d.product       = offer_q.product;
    post_d.burst_open    = charge_q.open || link;
    if (mode == SweepSurplus) begin
      post_d.state.deficit = surplus_grant.deficit;
    end

    // The grant is added here rather than behind the register, because the sums and the counted
    // flags work out the slot's remainders from it in the write-back stage
    if (alloc) begin
      post_d.state.grant = sat_word(32'(offer_q.state.grant) + 32'(data));
    end

    // A slot passed over keeps its deficit and still counts towards the next weight sum
    if (offer_q.passed) begin
      post_d.state.deficit = offer_q.state.deficit;
      post_d.again = offer_q.eligible && surplus_eligible(offer_q.conf, offer_q.state);
    end

    // The first T-CONT of a burst points at itself to mark the tail
    post_d.next = charge_q.open ? charge_q.list.head : offer_q.slot;

    // A burst that opens drops its flags, which mean nothing once it is open
    post_d.list.counted_sweep = '0;
    post_d.list.counted_level = 1'b0;
  end

  // Charge step, write-back: the state add sits one cycle behind the room so that it stays off
  // the room loop. The state write and the list write are granted apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_valid <= 1'b0;
      post_link  <= 1'b0;
    end else if (abandon) begin
      post_valid <= 1'b0;
      post_link  <= 1'b0;
    end else if (fire) begin
      post_valid <= 1'b1;
      post_link  <= link || clear || mark;
    end else begin
      if (wr_done) post_valid <= 1'b0;
      if (link_done) post_link <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      post_q <= post_d;
    end
  end

  always_comb begin
    state_new = post_q.state;
    if (post_q.alloc) begin
      state_new.alloc = 1'b1;
      state_new.poll_age = '0;
      if (mode == SweepFixed) begin
        state_new.grant_fixed = post_q.data;
        state_new.alloc_fixed = 1'b1;
      end
    end
    if (post_q.link) begin
      state_new.next = post_q.next;
    end
  end

  assign wr_valid = post_valid;
  assign wr_slot = post_q.slot;
  assign wr_lanes = post_q.lanes;
  assign wr_state = state_new;
  assign link_valid = post_link;
  assign link_onu = post_q.onu;
  assign link_shadow = post_q.onu_shadow;
  assign link_live = post_q.onu_live;

  always_comb begin
    link_list = post_q.list;
    if (post_q.mark) begin
      link_list.counted_sweep = mark_counted ? sweep_tag : '0;
      link_list.counted_level = mark_counted_level;
    end
  end

  assign ploam_charge = fire && link && charge_q.ploam;
  assign ploam_fixed = (mode == SweepFixed);

  // A written slot goes on to the sums of the assured sweep and the rounds
  assign post_leave = (post_valid || post_link) && (!post_valid || wr_done) &&
      (!post_link || link_done);
  assign visit_take = wr_done && !abandon && (mode != SweepFixed);
  assign visit_leave = post_leave && !abandon;
  assign visit_onu = post_q.onu;
  assign visit_conf = post_q.conf;
  assign visit_state = state_new;
  assign visit_eligible = post_q.eligible;
  assign visit_again = post_q.again;
  assign visit_extras = post_q.extras;
  assign visit_product = post_q.product;
  assign visit_counted = post_q.counted;
  assign visit_counted_level = post_q.counted_level;
  assign visit_mark = post_q.mark;

  // Room, burst bits and shortfall. Every allocation that does not fit whole takes the room to 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room           <= '0;
      open_vec       <= '0;
      fixed_open_vec <= '0;
      shortfall      <= 1'b0;
    end else if (fixed_start) begin
      room           <= room_init;
      open_vec       <= '0;
      fixed_open_vec <= '0;
      shortfall      <= 1'b0;
    end else if (fire) begin
      if (alloc) begin
        if (charge_q.keep_reserve) room <= reserve[WordW-1:0];
        else room <= charge_q.fits ? charge_q.rest : '0;
      end
      if (link) begin
        open_vec[onu_index(offer_q.onu)] <= 1'b1;
        if (mode == SweepFixed) begin
          fixed_open_vec[onu_index(offer_q.onu)] <= 1'b1;
        end
      end
      if (slot_shortfall) begin
        shortfall <= 1'b1;
      end
    end
  end

  // Recent list writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (start || abandon) begin
      history <= '0;
    end else if (fire && link) begin
      history <= {
        history[LinkHistory-2:0], link_entry_t'{valid: 1'b1, onu: offer_q.onu, list: list_new}
      };
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      if (fire && !abandon) begin
        events.drop_unprov     <= offer_q.events.drop_unprov;
        events.drop_not_report <= offer_q.events.drop_not_report;
        events.drop_late       <= offer_q.events.drop_late;
        events.hint_drop       <= offer_q.events.hint_drop;
        events.shortfall       <= slot_shortfall;
      end
    end
  end

  // Resume pointer and end of the round
  olv_sweep_round #(
      .Config(Config)
  ) u_round (
      .clk          (clk),
      .rst_n        (rst_n),
      .mode         (mode),
      .start        (start),
      .abandon      (abandon),
      .room         (room),
      .fire         (fire),
      .slot         (offer_q.slot),
      .eligible     (surplus_q.eligible),
      .alloc        (alloc),
      .cut          (surplus_grant.cut),
      .resume_valid (resume_valid),
      .resume_slot  (resume_slot),
      .resume_cut   (resume_cut),
      .round_cut    (round_cut),
      .round_stopped(round_stopped),
      .round_over   (round_over)
  );

  assign busy = offer_valid || charge_valid || post_valid || post_link;

  // Reserve: G and the extras of the largest new burst. The live overheads and G change only in
  // a commit, so the largest is found one profile a cycle from the start of each map, well before
  // the assured sweep first reads the reserve.
  assign reserve_profile = ReserveW'(sched.min_grant) + ReserveW'(overhead[scan_profile]) +
      ReserveW'(PloamWords + 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve      <= '0;
      scan_profile <= '0;
      scan_busy    <= 1'b0;
    end else if (fixed_start) begin
      reserve      <= '0;
      scan_profile <= '0;
      scan_busy    <= 1'b1;
    end else if (scan_busy) begin
      if (reserve_profile > reserve) reserve <= reserve_profile;
      scan_profile <= scan_profile + 1'b1;
      if (32'(scan_profile) == Config.num_profile - 1) scan_busy <= 1'b0;
    end
  end

  // Absorbers after the assured sweep, and whether one has its burst open. A slot with no
  // allocation yet counts the extras that its first one costs. The hold ends at the first surplus
  // grant to a slot that can take the whole room.
  assign settled_bound = (ReserveW + 1)'(post_q.state.grant) + (ReserveW + 1)'(reserve) -
      (state_new.alloc ? '0 : (ReserveW + 1)'(post_q.extras));
  assign settled_absorber = post_q.eligible && surplus_eligible(
      post_q.conf, post_q.state
  ) && ((ReserveW + 1)'(post_q.state.demand) >= settled_bound) &&
      ((ReserveW + 1)'(post_q.conf.max_words) >= settled_bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      absorber_closed <= 1'b0;
      absorber_open   <= 1'b0;
    end else if (fixed_start) begin
      absorber_closed <= 1'b0;
      absorber_open   <= 1'b0;
    end else begin
      if (visit_take && mode == SweepAssured && settled_absorber) begin
        if (post_q.burst_open) absorber_open <= 1'b1;
        else absorber_closed <= 1'b1;
      end
      if (fire && mode == SweepSurplus && alloc && charge_q.absorber) begin
        absorber_open <= 1'b1;
      end
    end
  end

  assign reserve_hold = absorber_closed && !absorber_open;

  // Assertions
`ifndef SYNTHESIS
  logic [Config.num_tcont-1:0]            linked;
  logic [         NumOnus-1:0][SlotW-1:0] last_link;
  logic [         NumOnus-1:0]            open_before;
  logic [           ExtrasW:0]            cost;
  logic                                   open_now;
  logic [           SlotW-1:0]            onu_last_link;
  logic [           ExtrasW:0]            cut_bound;

  assign cost = (ExtrasW + 1)'(charge_q.extras) + (ExtrasW + 1)'(data);
  assign open_now = open_vec[onu_index(offer_q.onu)];
  assign onu_last_link = last_link[onu_index(offer_q.onu)];
  assign cut_bound = (ExtrasW + 1)'(charge_q.extras) + (ExtrasW + 1)'(sched.min_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked      <= '0;
      last_link   <= '0;
      open_before <= '0;
    end else begin
      open_before <= open_vec;
      if (fixed_start) begin
        linked <= '0;
      end else if (fire && link) begin
        linked[offer_q.slot]              <= 1'b1;
        last_link[onu_index(offer_q.onu)] <= offer_q.slot;
      end
    end
  end

  olv_sweep_charge_cost_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && alloc |-> cost <= (ExtrasW + 1)'(room) && charge_q.room.room_ok);

  olv_sweep_charge_no_wrap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && alloc |-> data <= charge_q.room.avail);

  olv_sweep_charge_room_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && alloc |=> (ExtrasW + 1)'(room) == (ExtrasW + 1)'($past(
      room
  )) - $past(
      cost
  ));

  olv_sweep_charge_room_falls_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(fixed_start) |-> room <= $past(room));

  // A cut takes the room to 0, a slot is passed by only when less than its extras and the minimum
  // grant is left, and a held slot allocates nothing
  olv_sweep_charge_cut_left_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && mode == SweepSurplus && surplus_grant.cut |=> room == '0);

  olv_sweep_charge_unfit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && mode == SweepSurplus && surplus_grant.unfit |-> !alloc && !link && !post_d.again
          && ((ExtrasW + 1)'(room) < cut_bound || charge_q.keep_reserve)
          && post_d.state.deficit == surplus_q.allowance);

  olv_sweep_charge_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && mode == SweepSurplus && surplus_grant.held |-> !alloc && !link
          && post_d.state.deficit == surplus_q.allowance);

  olv_sweep_charge_open_in_sweep_a :
  assert property (@(posedge clk) disable iff (!rst_n) (open_vec & ~open_before) != '0 |-> $past(
      fire && link
  ));

  olv_sweep_charge_fixed_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) (fixed_open_vec & ~open_vec) == '0);

  olv_sweep_charge_open_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> open_now == charge_q.open);

  // Every slot joins a list once per map, after the head it points at, so a walk from any head
  // ends at a self-pointer within num_tcont steps
  olv_sweep_charge_link_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) fire && link |-> !linked[offer_q.slot]);

  olv_sweep_charge_link_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && link && charge_q.open |-> linked[charge_q.list.head] &&
      charge_q.list.head != offer_q.slot && charge_q.list.head == onu_last_link);

  // Flag writes leave the heads alone and find the burst still closed
  olv_sweep_charge_flags_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid && (post_q.mark || !post_q.link) |-> !open_vec[onu_index(
      post_q.onu
  )]);

  olv_sweep_charge_flag_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && (clear || mark) |-> !link && post_d.list.head == charge_q.list.head
          && post_d.list.fixed_head == charge_q.list.fixed_head);

  olv_sweep_charge_clear_fixed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> !(clear && mark) && (!clear || mode == SweepFixed) && (!mark || mode != SweepFixed));

  olv_sweep_charge_tail_self_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && link && !charge_q.open |-> post_d.next == offer_q.slot);

  olv_sweep_charge_ploam_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ploam_charge |-> !charge_q.open && offer_q.first);

  olv_sweep_charge_passed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && offer_q.passed |-> mode == SweepSurplus && !alloc && !surplus_grant.cut
          && post_d.state.deficit == offer_q.state.deficit);

  olv_sweep_charge_probe_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && surplus_q.probe |-> first_round && !offer_q.passed);

  olv_sweep_charge_skip_surplus_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_take && offer_skip |-> mode == SweepSurplus);

  olv_sweep_charge_write_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (post_valid && !wr_done || post_link && !link_done) && !abandon |=> $stable(
      post_q
  ));

  // The reserve is G plus the extras of the largest live burst once the scan is over, and no
  // sweep that reads it runs before then
  logic [WordW-1:0] overhead_largest;

  always_comb begin
    overhead_largest = '0;
    for (int profile = 0; profile < Config.num_profile; profile++) begin
      if (overhead[profile] > overhead_largest) overhead_largest = overhead[profile];
    end
  end

  olv_sweep_charge_reserve_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !scan_busy && !fixed_start && mode != SweepFixed && (visit_take || charge_valid) |->
          reserve == ReserveW'(sched.min_grant) + ReserveW'(overhead_largest) +
          ReserveW'(PloamWords + 1));

  // A grant cut down for the reserve leaves exactly the reserve and lets the round go on
  olv_sweep_charge_keep_down_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && mode == SweepSurplus && alloc && charge_q.keep_reserve |-> !surplus_grant.cut
          ##1 room == reserve[WordW-1:0] && room != '0);

  olv_sweep_charge_done_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!wr_done || post_valid) && (!link_done || post_link));
`endif

endmodule
