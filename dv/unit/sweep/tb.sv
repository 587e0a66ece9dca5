// Unit test of the sweep engine on the real SRAMs, checked against a model of the allocation rules

module tb;
  import olv_pkg::*;
  import sp_ref::slot_t;
  import sp_ref::visit_t;

  localparam int unsigned NumTcont = 32;
  localparam int unsigned NumOnu = 8;
  localparam int unsigned FrameWords = 700;
  localparam int unsigned OnuIndexW = $clog2(NumOnu);
  localparam int unsigned MaxDeficit = int'(sp_ref::UnitMax);
  localparam int unsigned MaxWord = (1 << WordW) - 1;

  // Cycles a sweep may take beyond two per slot when nothing else uses the SRAMs
  localparam int unsigned SweepSlack = 24;
  localparam int unsigned SweepTimeout = 40 * NumTcont + 1000;

`ifdef OLV_BUILD_CO
  localparam build_e Build = BuildCo;
`else
  localparam build_e Build = BuildSr;
`endif
  localparam bit HasHints = (Build == BuildCo);

  localparam olv_config_t Config = '{
      num_tcont: NumTcont,
      num_onu: NumOnu,
      frame_words: FrameWords,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: 8,
      max_rounds: 4,
      build: Build
  };

  typedef struct packed {
    int drop_unprov;
    int drop_not_report;
    int drop_late;
    int hint_drop;
    int shortfall;
  } counts_t;

  // Clock and cycle count
  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // SRAMs
  logic       [     TcReqs-1:0]            tc_valid;
  tc_req_t    [     TcReqs-1:0]            tc_req;
  logic       [     TcReqs-1:0]            tc_gnt;
  logic       [     TcReqs-1:0]            tc_rvalid;
  tc_entry_t                               tc_rdata;
  logic       [    OnuReqs-1:0]            onu_valid;
  onu_req_t   [    OnuReqs-1:0]            onu_req;
  logic       [    OnuReqs-1:0]            onu_gnt;
  logic       [    OnuReqs-1:0]            onu_rvalid;
  onu_entry_t                              onu_rdata;

  // Testbench requesters: intake traffic, preload and readback
  logic                                    intake_valid;
  tc_req_t                                 intake_req;
  logic                                    load_valid;
  tc_req_t                                 load_req;
  logic                                    peek_valid;
  tc_req_t                                 peek_req;
  logic                                    onu_load_valid;
  onu_req_t                                onu_load_req;
  logic                                    onu_peek_valid;
  onu_req_t                                onu_peek_req;

  // Lost arbitration, forced on the sweep's own requests
  logic                                    tc_stall;
  logic                                    onu_stall;

  // Sweep engine
  phase_e                                  phase;
  logic                                    phase_start;
  logic                                    abandon;
  logic                                    round_start;
  logic                                    finishing;
  logic                                    probing;
  logic       [   QuantumW-1:0]            quantum;
  logic       [      SlotW-1:0]            first_slot;
  logic                                    turn_open;
  logic                                    unfinished;
  logic       [   QuantumW-1:0]            level;
  logic       [   QuantumW-1:0]            level_finish;
  pass_ctx_t                               pass_ctx;
  sched_t                                  sched;
  logic       [MaxProfiles-1:0][WordW-1:0] overhead;
  logic       [      WordW-1:0]            prefix;
  logic                                    sweep_tc_valid;
  tc_req_t                                 sweep_tc_req;
  logic                                    sweep_onu_valid;
  onu_req_t                                sweep_onu_req;
  logic       [       OnuW-1:0]            ploam_onu;
  logic                                    ploam_pending;
  logic                                    ploam_charge;
  logic                                    ploam_fixed;
  logic       [     NumOnu-1:0]            open_vec;
  logic       [     NumOnu-1:0]            fixed_open_vec;
  logic                                    done;
  logic       [      WordW-1:0]            room;
  logic       [ WeightSumW-1:0]            weight_sum;
  logic       [        SlotW:0]            open_count;
  logic       [      WordW-1:0]            pending_extras;
  logic       [DeficitSumW-1:0]            deficit_sum;
  logic       [LevelWordsW-1:0]            level_words;
  logic       [ WeightSumW-1:0]            level_weight;
  logic       [      WordW-1:0]            level_extras;
  logic                                    shortfall;
  logic                                    resume_valid;
  logic       [      SlotW-1:0]            resume_slot;
  logic                                    resume_cut;
  logic                                    round_stopped;
  events_t                                 events;

  always_comb begin
    tc_valid                = '0;
    tc_req                  = '0;
    tc_valid[TcReqIntake]   = intake_valid;
    tc_req[TcReqIntake]     = intake_req;
    tc_valid[TcReqCfgSweep] = load_valid;
    tc_req[TcReqCfgSweep]   = load_req;
    tc_valid[TcReqSweep]    = sweep_tc_valid && !tc_stall;
    tc_req[TcReqSweep]      = sweep_tc_req;
    tc_valid[TcReqCmd]      = peek_valid;
    tc_req[TcReqCmd]        = peek_req;
  end

  always_comb begin
    onu_valid                 = '0;
    onu_req                   = '0;
    onu_valid[OnuReqCfgSweep] = onu_load_valid;
    onu_req[OnuReqCfgSweep]   = onu_load_req;
    onu_valid[OnuReqSweep]    = sweep_onu_valid && !onu_stall;
    onu_req[OnuReqSweep]      = sweep_onu_req;
    onu_valid[OnuReqCmd]      = onu_peek_valid;
    onu_req[OnuReqCmd]        = onu_peek_req;
  end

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

  olv_sweep #(
      .Config(Config)
  ) u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .phase_start   (phase_start),
      .abandon       (abandon),
      .round_start   (round_start),
      .finishing     (finishing),
      .probing       (probing),
      .quantum       (quantum),
      .first_slot    (first_slot),
      .turn_open     (turn_open),
      .unfinished    (unfinished),
      .level         (level),
      .level_finish  (level_finish),
      .pass_ctx      (pass_ctx),
      .sched         (sched),
      .overhead      (overhead),
      .prefix        (prefix),
      .tc_valid      (sweep_tc_valid),
      .tc_req        (sweep_tc_req),
      .tc_gnt        (tc_gnt[TcReqSweep]),
      .tc_rvalid     (tc_rvalid[TcReqSweep]),
      .tc_rdata      (tc_rdata),
      .onu_valid     (sweep_onu_valid),
      .onu_req       (sweep_onu_req),
      .onu_gnt       (onu_gnt[OnuReqSweep]),
      .onu_rvalid    (onu_rvalid[OnuReqSweep]),
      .onu_rdata     (onu_rdata),
      .ploam_onu     (ploam_onu),
      .ploam_pending (ploam_pending),
      .ploam_charge  (ploam_charge),
      .ploam_fixed   (ploam_fixed),
      .open_vec      (open_vec),
      .fixed_open_vec(fixed_open_vec),
      .done          (done),
      .room          (room),
      .weight_sum    (weight_sum),
      .open_count    (open_count),
      .pending_extras(pending_extras),
      .deficit_sum   (deficit_sum),
      .level_words   (level_words),
      .level_weight  (level_weight),
      .level_extras  (level_extras),
      .shortfall     (shortfall),
      .resume_valid  (resume_valid),
      .resume_slot   (resume_slot),
      .resume_cut    (resume_cut),
      .round_stopped (round_stopped),
      .events        (events)
  );

  // PLOAMu table: one armed request per ONU at most, charged once
  logic [NumOnu-1:0] ploam_armed;
  logic [NumOnu-1:0] ploam_charged;

  assign ploam_pending = ploam_armed[ploam_onu[OnuIndexW-1:0]] &&
      !ploam_charged[ploam_onu[OnuIndexW-1:0]];

  // Expected contents of both SRAMs; the model and the intake traffic both write here
  tc_entry_t  image_tc       [NumTcont];
  onu_entry_t image_onu      [  NumOnu];

  // What the engine did during the current sweep
  counts_t    seen;
  int         seen_charges   [       $];
  int         seen_resumes   [       $];
  int         done_count;
  int         done_cycle;
  int         sweep_writes;
  bit         contend;
  int         stall_percent;
  int         intake_percent;

  always @(posedge clk) begin
    if (rst_n) begin
      if (events.drop_unprov) seen.drop_unprov++;
      if (events.drop_not_report) seen.drop_not_report++;
      if (events.drop_late) seen.drop_late++;
      if (events.hint_drop) seen.hint_drop++;
      if (events.shortfall) seen.shortfall++;
      if (ploam_charge) begin
        seen_charges.push_back(int'(ploam_onu) * 2 + int'(ploam_fixed));
        ploam_charged[ploam_onu[OnuIndexW-1:0]] <= 1'b1;
      end
      if (resume_valid) seen_resumes.push_back(int'(resume_slot) * 2 + int'(resume_cut));
      if (done) begin
        done_count++;
        done_cycle = cycle;
      end
      if (tc_gnt[TcReqSweep] && tc_req[TcReqSweep].lane_we != '0) sweep_writes++;
      if (events.drop_crc || events.hint_reject || events.quiet_reject || events.deadline_miss ||
          events.fallback || events.map_lost) begin
        errors++;
        $error("sweep raised an event it does not own: %b", events);
      end

      // Intake has the highest priority, so its write lands in this cycle
      if (intake_valid) begin
        if (!tc_gnt[TcReqIntake]) begin
          errors++;
          $error("intake write not granted");
        end
        image_tc[intake_req.slot] = apply_tc(image_tc[intake_req.slot], intake_req);
      end
    end
  end

  function automatic tc_entry_t apply_tc(input tc_entry_t entry, input tc_req_t request);
    tc_entry_t result;
    result = entry;
    if (request.lane_we[LaneShadow]) result.shadow = request.wdata.shadow;
    if (request.lane_we[LaneLive]) result.live = request.wdata.live;
    if (request.lane_we[LaneState]) result.state = request.wdata.state;
    for (int index = 0; index < 2; index++) begin
      if (request.lane_we[LaneStat0+index]) result.stat[index] = request.wdata.stat[index];
    end
    for (int index = 0; index < HintSlots; index++) begin
      if (request.lane_we[LaneHint0+index]) result.hint[index] = request.wdata.hint[index];
    end
    return result;
  endfunction

  // Random stimulus; a light load leaves room after the first surplus round
  int demand_top;
  bit craft_rounds;
  int craft_extras;
  bit craft_steady;
  bit craft_record;

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic logic [RateW-1:0] random_rate(input int max_words);
    if (chance(30)) return '0;
    if (chance(40)) return RateW'(pick(1, 1023));
    return RateW'(pick(0, max_words * 256));
  endfunction

  function automatic tc_conf_t random_conf(input int slot);
    tc_conf_t conf;
    conf.valid = chance(85);
    conf.alloc_id = AllocW'((pick(0, (1 << AllocW) - 1) & ~(NumTcont - 1)) | slot);
    conf.onu = OnuW'(pick(0, NumOnu - 1));
    conf.src = src_e'(pick(0, 2));
    conf.hint_en = chance(60);
    conf.fixed_rate = random_rate(25);
    conf.assured_rate = random_rate(60);
    conf.max_words = chance(5) ? WordW'(MaxWord) : WordW'(pick(0, 400));
    conf.weight = chance(20) ? '0 : WeightW'(pick(1, 255));
    return conf;
  endfunction

  function automatic tc_state_t random_state();
    tc_state_t state;
    int grant;
    state.demand = chance(5) ? WordW'(MaxWord) : WordW'(pick(0, demand_top));
    state.rpt_age = AgeW'(pick(0, 7));
    state.poll_age = chance(10) ? PollW'(pick(250, 255)) : PollW'(pick(0, 14));
    state.fixed_frac = FracW'(pick(0, 255));
    state.assured_frac = FracW'(pick(0, 255));
    state.deficit = chance(60) ? '0 :
        chance(10) ? DeficitW'(pick(MaxDeficit - 500, MaxDeficit)) :
        chance(20) ? DeficitW'(-pick(1, 128 * 40)) : DeficitW'(pick(0, 2000));
    state.deficit_start = chance(10) ? DeficitW'(-pick(1, 128 * 40)) : DeficitW'(pick(0, 2000));
    state.hist0 = WordW'(pick(0, 300));
    state.hist1 = WordW'(pick(0, 300));
    state.hist2 = WordW'(pick(0, 300));
    grant = pick(0, 300);
    state.grant = WordW'(grant);
    state.grant_fixed = WordW'(pick(0, grant));
    state.alloc = chance(50);
    state.alloc_fixed = chance(50);
    state.next = SlotW'(pick(0, NumTcont - 1));
    return state;
  endfunction

  function automatic stat_rec_t random_rec(input tc_conf_t conf, input int frame);
    stat_rec_t rec;
    int age;
    age = chance(80) ? pick(1, 2) : pick(0, 255);
    rec.valid = chance(60);
    rec.alloc_id = chance(85) ? conf.alloc_id : AllocW'(pick(0, (1 << AllocW) - 1));
    rec.frame = TagW'(frame - age);
    rec.dbru = chance(60);
    rec.bufocc = chance(5) ? WordW'(MaxWord) : WordW'(pick(0, demand_top + 200));
    rec.words = WordW'(pick(0, 400));
    return rec;
  endfunction

  function automatic hint_rec_t random_hint(input tc_conf_t conf, input int target);
    hint_rec_t hint;
    if (!HasHints) return '0;
    hint.valid = chance(50);
    hint.alloc_id = chance(85) ? conf.alloc_id : AllocW'(pick(0, (1 << AllocW) - 1));
    hint.frame = chance(90) ? TagW'(target) : TagW'(target - 4);
    hint.words = WordW'(pick(0, demand_top + 100));
    return hint;
  endfunction

  function automatic logic [TcLanes-1:0] lane_bit(input int lane);
    return TcLanes'(1) << lane;
  endfunction

  // A blind write of another requester into a lane the sweep never touches in this pass
  function automatic tc_req_t random_intake();
    tc_req_t request;
    int      slot;
    int      frame;
    int      lane;
    slot = pick(0, NumTcont - 1);
    frame = int'(pass_ctx.frame);
    request = '0;
    request.slot = SlotW'(slot);
    if (!HasHints || chance(50)) begin
      lane = int'(pass_ctx.frame[0]);
      request.lane_we = lane_bit(LaneStat0 + lane);
      request.wdata.stat[lane] = random_rec(image_tc[slot].live, frame + 1);
    end else begin
      lane = (frame + pick(2, 4)) & 3;
      request.lane_we = lane_bit(LaneHint0 + lane);
      request.wdata.hint[lane] = random_hint(image_tc[slot].live, frame + 4);
    end
    return request;
  endfunction

  always @(negedge clk) begin
    tc_stall     = 1'b0;
    onu_stall    = 1'b0;
    intake_valid = 1'b0;
    if (contend) begin
      tc_stall  = chance(stall_percent);
      onu_stall = chance(stall_percent);
      if (chance(intake_percent)) begin
        intake_valid = 1'b1;
        intake_req   = random_intake();
      end
    end
  end

  // Scenarios reached, so that a test cannot pass without exercising them
  typedef struct packed {
    int polls;
    int probes;
    int hints_used;
    int charges;
    int shortfalls;
    int rounds;
    int later_rounds;
    int early_ends;
    int cuts;
    int open_turns;
    int back_to_back;
    int held;
    int held_passed;
    int cut_grants;
    int unfit;
    int reserve_passes;
    int gathered;
    int kept_rest;
    int kept_excess;
    int kept_small_excess;
    int kept_large_excess;
    int cut_on_record;
    int probe_drains;
    int level_passing;
    int level_short;
    int level_finish_slots;
    int level_open_turns;
    int extras_held;
    int finishing_rounds;
    int passed_slots;
    int extras_same_onu;
    int extras_opened_later;
    int extras_ploam;
    int extras_passed;
    int extras_over_room;
    int extras_fresh;
  } reach_t;

  reach_t  reach;

  // Model of the allocation rules, written from the specification
  int      m_room;
  int      m_weight;
  int      m_count;
  int      m_extras;
  longint  m_deficit_sum;
  longint  m_level_words;
  longint  m_level_weight;
  int      m_level_extras;
  longint  m_level;
  int      m_last_alloc_onu;
  int      m_last_alloc_slot;
  bit      m_counted         [NumOnu];
  bit      m_counted_level   [NumOnu];
  int      m_last_join       [NumOnu];
  bit      m_shortfall;
  bit      m_open            [NumOnu];
  bit      m_absorber_closed;
  bit      m_absorber_open;
  bit      m_fixed_open      [NumOnu];
  bit      m_armed           [NumOnu];
  bit      m_charged         [NumOnu];
  int      m_resume;
  bit      m_turn_open;
  bit      m_unfinished;
  longint  m_saved_quantum;
  counts_t wanted;
  int      wanted_charges    [     $];
  int      wanted_resumes    [     $];

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int onu_of(input int slot);
    return int'(image_tc[slot].live.onu) % NumOnu;
  endfunction

  function automatic bit eligible(input int slot);
    return image_tc[slot].live.valid && image_onu[onu_of(slot)].live.active;
  endfunction

  // Cost of an allocation beyond its data words
  function automatic int extras_of(input int slot);
    tc_entry_t entry;
    int        onu;
    int        words;
    entry = image_tc[slot];
    onu   = onu_of(slot);
    if (entry.state.alloc) return 0;
    words = (entry.live.src == SrcReport) ? 1 : 0;
    if (!m_open[onu]) begin
      words += int'(overhead[image_onu[onu].live.profile]);
      if (m_armed[onu] && !m_charged[onu]) words += PloamWords;
    end
    return words;
  endfunction

  // Pending extras of a slot as it joins the weight sum: its DBRu word while it has no
  // allocation, and the burst's overhead and PLOAMu words for the first slot of its ONU to join
  // while the burst is closed
  function automatic void join_extras(input int slot, input bit passed);
    int onu;
    int words;
    onu   = onu_of(slot);
    words = 0;
    if (!image_tc[slot].state.alloc && !m_open[onu] && m_last_join[onu] == slot - 1) begin
      reach.extras_same_onu++;
    end
    m_last_join[onu] = slot;
    if (!image_tc[slot].state.alloc && image_tc[slot].live.src == SrcReport) words += 1;
    if (!m_counted[onu] && !m_open[onu]) begin
      words += int'(overhead[image_onu[onu].live.profile]);
      if (m_armed[onu] && !m_charged[onu]) begin
        words += PloamWords;
        reach.extras_ploam++;
      end
      m_counted[onu] = 1'b1;
    end
    if (passed && words > 0) reach.extras_passed++;
    m_extras = min2(m_extras + words, MaxWord);
  endfunction

  // Extras of a slot whose candidate at level L passes the minimum-grant test, with the burst's
  // overhead once per ONU, for its first such slot while the burst is closed
  function automatic void level_join_extras(input int slot);
    int onu;
    int words;
    onu   = onu_of(slot);
    words = 0;
    if (!image_tc[slot].state.alloc && image_tc[slot].live.src == SrcReport) words += 1;
    if (!m_counted_level[onu] && !m_open[onu]) begin
      words += int'(overhead[image_onu[onu].live.profile]);
      if (m_armed[onu] && !m_charged[onu]) words += PloamWords;
      m_counted_level[onu] = 1'b1;
    end
    m_level_extras = min2(m_level_extras + words, MaxWord);
  endfunction

  function automatic void clear_extras();
    m_extras = 0;
    m_level_extras = 0;
    m_deficit_sum = 0;
    m_level_words = 0;
    m_level_weight = 0;
    for (int onu = 0; onu < NumOnu; onu++) begin
      m_counted[onu]       = 1'b0;
      m_counted_level[onu] = 1'b0;
      m_last_join[onu]     = -2;
    end
  endfunction

  // A slot as the surplus rules see it
  function automatic slot_t view_of(input int slot);
    slot_t view;
    tc_entry_t entry;
    entry = image_tc[slot];
    view.eligible = eligible(slot);
    view.monitor = entry.live.src == SrcMonitor;
    view.weight = entry.live.weight;
    view.demand = entry.state.demand;
    view.maximum = entry.live.max_words;
    view.words = entry.state.grant;
    view.allocated = entry.state.alloc;
    view.poll_age = entry.state.poll_age;
    view.deficit = int'($signed(entry.state.deficit));
    view.deficit_start = int'($signed(entry.state.deficit_start));
    return view;
  endfunction

  // L + Q_f, the level of the slots at or past the resume pointer of an unfinished round
  function automatic longint model_level_finish();
    return m_unfinished ? longint'(sp_ref::saturate(m_level + m_saved_quantum)) : m_level;
  endfunction

  function automatic void allocate(input int slot, input int data, input bit fixed);
    tc_entry_t entry;
    int        onu;
    int        cost;
    entry = image_tc[slot];
    onu   = onu_of(slot);
    cost  = extras_of(slot) + data;
    if (cost > m_room) begin
      errors++;
      $error("model: slot %0d charged %0d with %0d words of room", slot, cost, m_room);
    end
    m_room -= cost;
    if (!fixed && m_last_alloc_onu == onu && m_last_alloc_slot == slot - 1) reach.back_to_back++;
    m_last_alloc_onu  = onu;
    m_last_alloc_slot = slot;
    if (!entry.state.alloc) begin
      if (m_open[onu]) begin
        entry.state.next = image_onu[onu].list.head;
      end else begin
        entry.state.next = SlotW'(slot);
        if (m_armed[onu] && !m_charged[onu]) begin
          m_charged[onu] = 1'b1;
          wanted_charges.push_back(onu * 2 + int'(fixed));
          reach.charges++;
        end
        m_open[onu] = 1'b1;
        if (fixed) m_fixed_open[onu] = 1'b1;
        if (m_counted[onu]) reach.extras_opened_later++;
      end
      image_onu[onu].list.head = SlotW'(slot);
      if (fixed) image_onu[onu].list.fixed_head = SlotW'(slot);
    end
    entry.state.grant = WordW'(min2(int'(entry.state.grant) + data, MaxWord));
    entry.state.alloc = 1'b1;
    entry.state.poll_age = '0;
    if (fixed) begin
      entry.state.grant_fixed = WordW'(data);
      entry.state.alloc_fixed = 1'b1;
    end
    image_tc[slot] = entry;
  endfunction

  // Whole words of a credit; the fraction is kept
  function automatic int credit_words(input int frac, input int rate, output int new_frac);
    int credit;
    credit   = frac + rate;
    new_frac = credit % 256;
    return min2(credit / 256, MaxWord);
  endfunction

  // Demand, steps 1 to 5
  function automatic void model_demand(input int slot);
    tc_entry_t entry;
    stat_rec_t rec;
    int        lane;
    int        sent;
    int        age;
    int        demand;
    int        sent_then;
    bit        applied;
    entry = image_tc[slot];
    lane = (int'(pass_ctx.frame) + 1) % 2;
    rec = entry.stat[lane];
    demand = int'(entry.state.demand);
    applied = 1'b0;

    case (pass_ctx.last_map)
      MapNormal: sent = int'(entry.state.grant);
      MapFallback: sent = int'(entry.state.grant_fixed);
      default: sent = 0;
    endcase
    entry.state.hist2 = entry.state.hist1;
    entry.state.hist1 = entry.state.hist0;
    entry.state.hist0 = WordW'(sent);

    if (rec.valid) begin
      entry.stat[lane] = '0;
      if (!entry.live.valid || entry.live.alloc_id != rec.alloc_id) begin
        wanted.drop_unprov++;
      end else begin
        age = (int'(pass_ctx.frame) - int'(rec.frame) + 256) % 256;
        if (age != 1 && age != 2) begin
          wanted.drop_late++;
        end else if (entry.live.src == SrcReport) begin
          if (rec.dbru) begin
            demand = int'(rec.bufocc) - int'(entry.state.hist0);
            if (age == 2) demand -= int'(entry.state.hist1);
            demand = max2(demand, 0);
            entry.state.rpt_age = '0;
            applied = 1'b1;
          end
        end else if (entry.live.src == SrcMonitor) begin
          if (rec.dbru) wanted.drop_not_report++;
          sent_then = (age == 1) ? int'(entry.state.hist1) : int'(entry.state.hist2);
          if (sent_then > 0) begin
            if (int'(rec.words) >= sent_then) begin
              demand = min2(sent_then + max2(sent_then / 2, int'(sched.min_grant)), MaxWord);
            end else begin
              demand = int'(rec.words);
            end
            entry.state.rpt_age = '0;
            applied = 1'b1;
          end
        end else begin
          if (rec.dbru) wanted.drop_not_report++;
        end
      end
    end

    if (!applied) begin
      if (entry.live.src == SrcReport) demand = max2(demand - int'(entry.state.hist0), 0);
      entry.state.rpt_age = AgeW'(min2(int'(entry.state.rpt_age) + 1, 7));
      if (entry.state.rpt_age > MaxAge) demand = 0;
    end
    if (entry.live.src == SrcFixed || !entry.live.valid) demand = 0;
    entry.state.demand = WordW'(demand);
    entry.state.poll_age = PollW'(min2(int'(entry.state.poll_age) + 1, 255));

    entry.state.grant = '0;
    entry.state.grant_fixed = '0;
    entry.state.alloc = 1'b0;
    entry.state.alloc_fixed = 1'b0;
    entry.state.next = '0;
    image_tc[slot] = entry;
  endfunction

  function automatic void forget_credit(input int slot);
    image_tc[slot].state.fixed_frac = '0;
    image_tc[slot].state.assured_frac = '0;
    image_tc[slot].state.deficit = '0;
  endfunction

  // Reserve for a burst that can take the rest: G and the extras of the largest new burst
  function automatic int reserve_words();
    int largest = 0;
    for (int profile = 0; profile < Config.num_profile; profile++)
    largest = max2(largest, int'(overhead[profile]));
    return int'(sched.min_grant) + largest + PloamWords + 1;
  endfunction

  // An absorber can take a room of the reserve whole, its next allocation's extras included
  function automatic bit absorber(input int slot);
    slot_t view = view_of(slot);
    longint extras = longint'(extras_of(slot));
    return sp_ref::open_for_surplus(view) &&
        longint'(sp_ref::demand_left(view)) + extras >= reserve_words() &&
        longint'(sp_ref::maximum_left(view)) + extras >= reserve_words();
  endfunction

  // Whether a slot can take the whole room left, its next allocation's extras included
  function automatic bit whole_room(input int slot);
    slot_t view = view_of(slot);
    longint extras = longint'(extras_of(slot));
    return longint'(sp_ref::demand_left(view)) + extras >= longint'(m_room) &&
        longint'(sp_ref::maximum_left(view)) + extras >= longint'(m_room);
  endfunction

  function automatic void model_fixed();
    m_room = max2(FrameWords - int'(prefix), 0);
    m_shortfall = 1'b0;
    m_absorber_closed = 1'b0;
    m_absorber_open = 1'b0;
    m_weight = 0;
    m_count = 0;
    for (int onu = 0; onu < NumOnu; onu++) begin
      m_open[onu] = 1'b0;
      m_fixed_open[onu] = 1'b0;
    end
    for (int slot = 0; slot < NumTcont; slot++) begin
      int frac;
      int words;
      bit poll;
      tc_state_t state;
      model_demand(slot);
      if (!eligible(slot)) begin
        forget_credit(slot);
        continue;
      end
      words = credit_words(int'(image_tc[slot].state.fixed_frac),
                           int'(image_tc[slot].live.fixed_rate), frac);
      image_tc[slot].state.fixed_frac = FracW'(frac);
      state = image_tc[slot].state;
      poll = image_tc[slot].live.src == SrcReport && words == 0 &&
          (state.poll_age >= sched.poll_interval || (state.demand > 0 && state.rpt_age >= 2));
      if (poll) reach.polls++;
      if (words > 0 || poll) begin
        if (m_room >= extras_of(slot) + words) begin
          allocate(slot, words, 1'b1);
        end else if (words > 0) begin
          m_shortfall = 1'b1;
          wanted.shortfall++;
        end
      end
    end
  endfunction

  function automatic void model_assured();
    int lane;
    int target;
    lane = (int'(pass_ctx.frame) + 1) % 4;
    target = (int'(pass_ctx.frame) + 1) % 256;
    m_weight = 0;
    m_count = 0;
    clear_extras();
    for (int slot = 0; slot < NumTcont; slot++) begin
      hint_rec_t hint;
      tc_conf_t  conf;
      int        frac;
      int        credit;
      int        want;
      int        grant;
      int        extras;
      int        demand;
      int        granted;
      conf = image_tc[slot].live;
      hint = image_tc[slot].hint[lane];
      if (HasHints && hint.valid) begin
        image_tc[slot].hint[lane] = '0;
        if (eligible(
                slot
            ) && conf.hint_en && hint.alloc_id == conf.alloc_id && int'(hint.frame) == target) begin
          reach.hints_used++;
          if (hint.words > image_tc[slot].state.demand) image_tc[slot].state.demand = hint.words;
        end else begin
          wanted.hint_drop++;
        end
      end
      if (!eligible(slot)) begin
        forget_credit(slot);
        image_tc[slot].state.deficit_start = image_tc[slot].state.deficit;
        continue;
      end
      image_tc[slot].state.deficit_start = image_tc[slot].state.deficit;
      credit = credit_words(int'(image_tc[slot].state.assured_frac), int'(conf.assured_rate), frac);
      image_tc[slot].state.assured_frac = FracW'(frac);
      demand = int'(image_tc[slot].state.demand);
      granted = int'(image_tc[slot].state.grant);
      want = min2(credit, min2(max2(demand - granted, 0), max2(int'(conf.max_words) - granted, 0)));
      if (want > 0) begin
        extras = extras_of(slot);
        grant  = (m_room < extras) ? 0 : min2(want, m_room - extras);
        if (grant > 0) allocate(slot, grant, 1'b0);
        if (grant < want) begin
          m_shortfall = 1'b1;
          wanted.shortfall++;
        end
      end
      if (sp_ref::open_for_surplus(view_of(slot))) model_level_sums(slot);
      if (absorber(slot)) begin
        if (m_open[onu_of(slot)]) m_absorber_open = 1'b1;
        else m_absorber_closed = 1'b1;
      end
    end
  endfunction

  // The sums of a slot that joins W, among them its candidate at level L, or at L + Q_f when it
  // is at or past the resume pointer of an unfinished round and its turn is not open
  function automatic void model_level_sums(input int slot);
    slot_t           view;
    longint unsigned at_level;
    longint unsigned words;
    longint signed   allowance;
    bit              finish_side;
    view = view_of(slot);
    m_weight += int'(view.weight);
    m_count++;
    join_extras(slot, 1'b0);
    m_deficit_sum += longint'(view.deficit);
    finish_side = m_unfinished && slot >= m_resume && !(slot == m_resume && m_turn_open);
    if (finish_side) reach.level_finish_slots++;
    if (m_unfinished && slot == m_resume && m_turn_open) reach.level_open_turns++;
    at_level = finish_side ? model_level_finish() : m_level;
    allowance = sp_ref::allowance_at(view.deficit, view.weight, at_level);
    words = sp_ref::raised_candidate(view, allowance, int'(sched.min_grant));
    if (sp_ref::passes(view, words, int'(sched.min_grant))) begin
      reach.level_passing++;
      m_level_words += longint'(sp_ref::level_share(view, allowance, words));
      level_join_extras(slot);
    end
    if (words < sp_ref::demand_left(view) && words < sp_ref::maximum_left(view)) begin
      reach.level_short++;
      m_level_weight += longint'(view.weight);
    end
  endfunction

  // One surplus round at one quantum; false when the room stopped it before its last slot (a
  // cut, or no room left), which ends the surplus rounds and leaves the round unfinished. A
  // finishing round passes over the slots below the resume pointer. The round also gathers the
  // sums of the next one: W and n over the slots still open but those passed by for want of room,
  // and E over those of them whose candidate on their deficit alone passes the minimum-grant test.
  // The rounds end the moment a grant or a probe brings the room to 0.
  function automatic bit model_round(input bit probe_round, input bit finish_round,
                                     input longint unsigned round_quantum);
    bit turn;
    bit drained;
    int first;
    int next_weight;
    int next_count;
    int min_grant;
    drained = 1'b0;
    first = finish_round ? m_resume : 0;
    next_weight = 0;
    next_count = 0;
    min_grant = int'(sched.min_grant);
    turn = m_turn_open && finish_round;
    m_turn_open = 1'b0;
    clear_extras();
    for (int slot = 0; slot < NumTcont; slot++) begin
      slot_t  view;
      visit_t result;
      bit     open_turn;
      bit     unfit;
      bit     takes_whole;
      if (drained) begin
        reach.early_ends++;
        m_weight = next_weight;
        m_count  = next_count;
        return 1'b0;
      end
      view  = view_of(slot);
      unfit = 1'b0;

      if (slot < first) begin
        reach.passed_slots++;
      end else begin
        open_turn = turn && slot == first;
        result = sp_ref::visit(
            view,
            round_quantum,
            min_grant,
            int'(sched.poll_interval),
            probe_round,
            open_turn,
            m_room,
            extras_of(
                slot)
        );

        // While an absorber's burst is closed and none is open, a grant that would leave less
        // than the reserve is cut down to leave it, and a probe is not made, unless the slot can
        // take the whole room. A grant cut down below the minimum grant test passes the slot by.
        takes_whole = whole_room(slot);
        if (result.alloc && m_absorber_closed && !m_absorber_open &&
            m_room >= reserve_words() && (result.cut || m_room - extras_of(
                slot
            ) - int'(result.data) < reserve_words()) && !takes_whole) begin
          int reduced = m_room - extras_of(slot) - reserve_words();
          reach.reserve_passes++;
          result.cut  = 1'b0;
          result.kept = sp_ref::KeptNone;
          if (!result.probe && reduced > 0 && sp_ref::passes(view, reduced, min_grant)) begin
            result.data    = reduced;
            result.deficit = result.allowance - 256 * reduced;
          end else begin
            result.alloc = 1'b0;
            result.data  = 0;
            if (!result.probe) begin
              result.unfit   = 1'b1;
              result.deficit = result.allowance;
            end
          end
        end
        if (result.probe && result.alloc) reach.probes++;
        if (result.held) reach.held++;
        case (result.kept)
          sp_ref::KeptRest: reach.kept_rest++;
          sp_ref::KeptExcess: reach.kept_excess++;
          sp_ref::KeptStartSmallExcess: reach.kept_small_excess++;
          sp_ref::KeptStartLargeExcess: reach.kept_large_excess++;
          default: ;
        endcase
        if (open_turn && result.open) reach.open_turns++;
        if (result.cut && result.alloc) reach.cut_grants++;
        unfit = result.unfit;
        if (unfit) reach.unfit++;
        if (!result.open && !result.probe && view.weight > 0 && sp_ref::maximum_left(
                view
            ) == 0 && sp_ref::demand_left(
                view
            ) > 0) begin
          reach.gathered++;
        end
        if (result.cut && result.alloc && result.data < min_grant) reach.cut_on_record++;
        if (result.alloc) allocate(slot, int'(result.data), 1'b0);
        if (result.alloc && takes_whole) m_absorber_open = 1'b1;
        image_tc[slot].state.deficit = DeficitW'(result.deficit);
        drained = result.alloc && !result.cut && m_room == 0;
        if (result.probe && result.alloc && m_room == 0) reach.probe_drains++;

        // The resume pointer moves past a grant, or onto a cut slot
        if (result.open && (result.alloc || result.cut)) begin
          m_resume = result.cut ? slot : (slot + 1) % NumTcont;
          wanted_resumes.push_back(m_resume * 2 + int'(result.cut));
        end
        if (result.cut) begin
          reach.cuts++;
          m_turn_open = 1'b1;
          m_weight = 0;
          m_count = next_count;
          return 1'b0;
        end
      end

      view = view_of(slot);
      if (sp_ref::open_for_surplus(view) && !unfit) begin
        next_weight += int'(view.weight);
        next_count++;
        if (sp_ref::owes_next_round(view, min_grant)) begin
          if (!view.allocated) reach.extras_held++;
          join_extras(slot, slot < first);
        end
      end
    end
    m_weight = next_weight;
    m_count  = next_count;
    return 1'b1;
  endfunction

  // SRAM access through the testbench's own requesters
  task automatic load_tc(input int slot);
    @(negedge clk);
    load_valid = 1'b1;
    load_req   = '{lane_we: '1, slot: SlotW'(slot), wdata: image_tc[slot]};
    @(posedge clk);
    while (!tc_gnt[TcReqCfgSweep]) @(posedge clk);
    @(negedge clk);
    load_valid = 1'b0;
  endtask

  task automatic load_onu(input int onu);
    @(negedge clk);
    onu_load_valid = 1'b1;
    onu_load_req   = '{lane_we: '1, onu: OnuW'(onu), wdata: image_onu[onu]};
    @(posedge clk);
    while (!onu_gnt[OnuReqCfgSweep]) @(posedge clk);
    @(negedge clk);
    onu_load_valid = 1'b0;
  endtask

  task automatic preload();
    for (int slot = 0; slot < NumTcont; slot++) load_tc(slot);
    for (int onu = 0; onu < NumOnu; onu++) load_onu(onu);
    repeat (ReadLatency + 2) @(negedge clk);
  endtask

  task automatic peek_tc(input int slot, output tc_entry_t entry);
    @(negedge clk);
    peek_valid = 1'b1;
    peek_req   = '{lane_we: '0, slot: SlotW'(slot), wdata: '0};
    @(posedge clk);
    while (!tc_gnt[TcReqCmd]) @(posedge clk);
    @(negedge clk);
    peek_valid = 1'b0;
    while (!tc_rvalid[TcReqCmd]) @(negedge clk);
    entry = tc_rdata;
  endtask

  task automatic peek_onu(input int onu, output onu_entry_t entry);
    @(negedge clk);
    onu_peek_valid = 1'b1;
    onu_peek_req   = '{lane_we: '0, onu: OnuW'(onu), wdata: '0};
    @(posedge clk);
    while (!onu_gnt[OnuReqCmd]) @(posedge clk);
    @(negedge clk);
    onu_peek_valid = 1'b0;
    while (!onu_rvalid[OnuReqCmd]) @(negedge clk);
    entry = onu_rdata;
  endtask

  function automatic tc_entry_t as_stored(input tc_entry_t entry);
    tc_entry_t result;
    result = entry;
    if (!HasHints) result.hint = '0;
    return result;
  endfunction

  // Every lane of every entry against the expected image
  task automatic check_image(input string what);
    int mismatches;
    mismatches = 0;
    for (int slot = 0; slot < NumTcont; slot++) begin
      tc_entry_t entry;
      tc_entry_t expected;
      peek_tc(slot, entry);
      expected = as_stored(image_tc[slot]);
      if (entry !== expected) begin
        mismatches++;
        if (mismatches <= 4) begin
          $error("%s: slot %0d differs", what, slot);
          if (entry.state !== expected.state) begin
            $display("  state    got %p", entry.state);
            $display("  state    exp %p", expected.state);
          end
          if (entry.stat !== expected.stat) $display("  status lanes differ");
          if (entry.hint !== expected.hint) $display("  hint lanes differ");
          if (entry.live !== expected.live || entry.shadow !== expected.shadow) begin
            $display("  configuration lanes differ");
          end
        end
      end
    end
    for (int onu = 0; onu < NumOnu; onu++) begin
      onu_entry_t entry;
      onu_entry_t kept;
      peek_onu(onu, entry);

      // The list word of a closed burst also carries the engine's own bookkeeping, which no port
      // shows, so only the configuration and the list heads are compared. The rest is kept as the
      // engine left it, as the SRAM would keep it.
      if (entry.shadow !== image_onu[onu].shadow || entry.live !== image_onu[onu].live ||
          entry.list.head !== image_onu[onu].list.head ||
          entry.list.fixed_head !== image_onu[onu].list.fixed_head) begin
        mismatches++;
        $error("%s: ONU %0d got %p expected %p", what, onu, entry, image_onu[onu]);
      end
      kept = entry;
      kept.shadow = image_onu[onu].shadow;
      kept.live = image_onu[onu].live;
      kept.list.head = image_onu[onu].list.head;
      kept.list.fixed_head = image_onu[onu].list.fixed_head;
      image_onu[onu] = kept;
    end
    errors += mismatches;
    checks++;
  endtask

  function automatic string show_counts(input counts_t counts);
    return $sformatf(
        "unprov %0d not-report %0d late %0d hint %0d shortfall %0d",
        counts.drop_unprov,
        counts.drop_not_report,
        counts.drop_late,
        counts.hint_drop,
        counts.shortfall
    );
  endfunction

  function automatic bit same_list(input int first[$], input int second[$]);
    if (first.size() != second.size()) return 1'b0;
    foreach (first[index]) begin
      if (first[index] != second[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_counts(input string what);
    if (seen != wanted) begin
      errors++;
      $error("%s: events %s, expected %s", what, show_counts(seen), show_counts(wanted));
    end
    if (!same_list(seen_charges, wanted_charges)) begin
      errors++;
      $error("%s: PLOAMu charges %p, expected %p", what, seen_charges, wanted_charges);
    end
    if (!same_list(seen_resumes, wanted_resumes)) begin
      errors++;
      $error("%s: resume pointers %p, expected %p", what, seen_resumes, wanted_resumes);
    end
  endfunction

  // The sums of the first fresh round after an assured sweep, and 0 after a round sweep
  function automatic void check_level_sums(input string what, input bit assured);
    longint want_deficits;
    longint want_words;
    longint want_weight;
    int     want_extras;
    want_deficits = assured ? m_deficit_sum : 0;
    want_words = assured ? m_level_words : 0;
    want_weight = assured ? m_level_weight : 0;
    want_extras = assured ? m_level_extras : 0;
    checks++;
    if (longint'($signed(deficit_sum)) != want_deficits || longint'(level_words) != want_words ||
        longint'(level_weight) != want_weight || int'(level_extras) != want_extras) begin
      errors++;
      $error("%s: S %0d F %0d W_L %0d E_L %0d, expected %0d %0d %0d %0d", what, deficit_sum,
             level_words, level_weight, level_extras, want_deficits, want_words, want_weight,
             want_extras);
      if (assured) begin
        $display("  at L %0d, L + Q_f %0d, unfinished %b, P %0d, turn open %b, G %0d", m_level,
                 model_level_finish(), m_unfinished, m_resume, m_turn_open, sched.min_grant);
      end
    end
  endfunction

  function automatic void check_results(input string what, input bit with_weight);
    logic [NumOnu-1:0] open_expected;
    logic [NumOnu-1:0] fixed_expected;
    for (int onu = 0; onu < NumOnu; onu++) begin
      open_expected[onu]  = m_open[onu];
      fixed_expected[onu] = m_fixed_open[onu];
    end
    if (int'(room) != m_room) begin
      errors++;
      $error("%s: room %0d, expected %0d", what, room, m_room);
    end
    if (shortfall !== m_shortfall) begin
      errors++;
      $error("%s: shortfall %b, expected %b", what, shortfall, m_shortfall);
    end
    checks += 4;
    if (with_weight && int'(weight_sum) != m_weight) begin
      errors++;
      $error("%s: weight sum %0d, expected %0d", what, weight_sum, m_weight);
    end
    if (with_weight && int'(open_count) != m_count) begin
      errors++;
      $error("%s: open count %0d, expected %0d", what, open_count, m_count);
    end
    if (with_weight && int'(pending_extras) != m_extras) begin
      errors++;
      $error("%s: pending extras %0d, expected %0d", what, pending_extras, m_extras);
    end
    if (open_vec !== open_expected || fixed_open_vec !== fixed_expected) begin
      errors++;
      $error("%s: open %b fixed %b, expected %b and %b", what, open_vec, fixed_open_vec,
             open_expected, fixed_expected);
    end
    check_counts(what);
    checks++;
  endfunction

  // Sweep control as the frame sequencer and the surplus unit drive it
  int worst_cycles;
  int sweeps_timed;
  bit started;
  bit start_turn;
  bit fresh_seen;
  int fresh_rounds;
  int m_assured_room;
  int rule_hits[4];
  int steady_left[$];

  // The surplus unit's registers that the sweep reads: the resume pointer and its open turn
  // follow the sweep's own updates, and the round start closes the turn
  always @(posedge clk) begin
    if (rst_n && phase == PhSurplus) begin
      if (resume_valid) begin
        first_slot <= resume_slot;
        turn_open  <= resume_cut;
      end else if (round_start) begin
        turn_open <= 1'b0;
      end
    end
  end

  // The level registers and the unfinished flag, as the surplus unit holds them
  function automatic void drive_level();
    level        = QuantumW'(m_level);
    level_finish = QuantumW'(model_level_finish());
    unfinished   = m_unfinished;
    first_slot   = SlotW'(m_resume);
    turn_open    = m_turn_open;
  endfunction

  function automatic void clear_seen();
    seen   = '{default: 0};
    wanted = '{default: 0};
    seen_charges.delete();
    wanted_charges.delete();
    seen_resumes.delete();
    wanted_resumes.delete();
    done_count = 0;
  endfunction

  task automatic pulse_start(input sweep_mode_e mode, input bit probe_round, input bit finish_round,
                             input longint unsigned round_quantum, input int first);
    @(negedge clk);
    case (mode)
      SweepFixed: begin
        phase = PhFixed;
        phase_start = 1'b1;
      end
      SweepAssured: begin
        phase = PhAssured;
        phase_start = 1'b1;
      end
      default: begin
        phase       = PhSurplus;
        round_start = 1'b1;
        turn_open   = start_turn;
        finishing   = finish_round;
        probing     = probe_round;
        quantum     = QuantumW'(round_quantum);
        first_slot  = SlotW'(first);
      end
    endcase
    @(negedge clk);
    phase_start = 1'b0;
    round_start = 1'b0;
  endtask

  task automatic run_sweep(input string what, input sweep_mode_e mode, input bit probe_round,
                           input bit finish_round, input longint unsigned round_quantum,
                           input int first, input bit timed);
    int start_cycle;
    int cycles;
    contend = (stall_percent > 0 || intake_percent > 0);
    if (started) begin
      started = 1'b0;
      craft_rounds = 1'b0;
    end else begin
      pulse_start(mode, probe_round, finish_round, round_quantum, first);
    end
    start_cycle = int'(cycle) - 1;
    while (done_count == 0 && int'(cycle) - start_cycle < SweepTimeout) @(negedge clk);
    contend = 1'b0;
    if (done_count == 0) begin
      errors++;
      $error("%s: no done after %0d cycles", what, SweepTimeout);
      return;
    end
    cycles = done_cycle - start_cycle;
    repeat (4) @(negedge clk);
    if (done_count != 1) begin
      errors++;
      $error("%s: done pulsed %0d times", what, done_count);
    end
    if (timed) begin
      sweeps_timed++;
      worst_cycles = max2(worst_cycles, cycles);
      if (cycles > 2 * NumTcont + SweepSlack) begin
        errors++;
        $error("%s: %0d cycles for %0d slots", what, cycles, NumTcont);
      end
    end
  endtask

  task automatic fixed_sweep(input string name, input bit timed);
    clear_seen();
    model_fixed();
    run_sweep({name, " fixed"}, SweepFixed, 1'b0, 1'b0, 0, 0, timed);
    reach.shortfalls += wanted.shortfall;
    check_results({name, " fixed"}, 1'b0);
    check_image({name, " fixed"});
  endtask

  // A quantum that the surplus unit would not choose, to reach held slots and cuts
  function automatic longint unsigned odd_quantum();
    case (pick(
        0, 4
    ))
      0: return 0;
      1: return longint'(pick(1, 255));
      2: return longint'(pick(256, 16 * 256));
      3: return sp_ref::UnitMax - longint'(pick(0, 3));
      default: return longint'($urandom_range(int'(sp_ref::UnitMax)));
    endcase
  endfunction

  // One pass: fixed sweep, assured sweep and the surplus rounds, each checked in full. The rounds
  // take the quanta that the surplus unit would give them, and now and then another.
  task automatic run_pass(input string name);
    bit timed;
    longint unsigned sized_first;
    sp_ref::first_rule_e sized_rule;
    timed = (stall_percent == 0 && intake_percent == 0);

    drive_level();
    fixed_sweep(name, timed);

    clear_seen();
    model_assured();
    run_sweep({name, " assured"}, SweepAssured, 1'b0, 1'b0, 0, 0, timed);
    reach.shortfalls += wanted.shortfall;
    check_results({name, " assured"}, 1'b1);
    check_level_sums({name, " assured"}, 1'b1);
    check_image({name, " assured"});
    sized_first = sp_ref::first_quantum(
        m_level,
        m_room,
        m_extras,
        m_weight,
        m_deficit_sum,
        m_level_words,
        m_level_weight,
        m_level_extras
    );
    m_assured_room = m_room;

    // The case is taken at the level the sums were gathered at, before a finishing round moves it
    sized_rule =
        sp_ref::first_rule(m_level, m_assured_room, m_level_words, m_level_weight, m_level_extras);

    if (m_shortfall || m_room == 0) return;
    fresh_seen   = 1'b0;
    fresh_rounds = 0;
    for (int round_index = 0; fresh_rounds < Config.max_rounds; round_index++) begin
      longint unsigned round_quantum;
      int              first;
      bit              whole;
      bit              finish_round;
      bit              probe_round;
      string           what;
      if (round_index > 0 && (m_weight == 0 || m_room == 0)) break;
      finish_round = round_index == 0 && m_unfinished;
      probe_round = !finish_round && !fresh_seen;
      what = $sformatf("%s round %0d%s", name, round_index + 1, finish_round ? " finishing" : "");
      reach.rounds++;
      if (round_index > 0) reach.later_rounds++;
      if (finish_round) reach.finishing_rounds++;
      else fresh_seen = 1'b1;
      if (!finish_round) fresh_rounds++;
      clear_seen();
      if (finish_round) round_quantum = m_saved_quantum;
      else if (probe_round) round_quantum = sized_first;
      else round_quantum = sp_ref::later_quantum(m_room, m_extras, m_weight, m_count);
      if (!finish_round && fresh_rounds == Config.max_rounds) begin
        round_quantum = sp_ref::last_round_quantum(round_quantum, int'(sched.min_grant));
      end
      if (!finish_round && !craft_steady && chance(15)) round_quantum = odd_quantum();
      if (probe_round && craft_record) round_quantum = sp_ref::UnitMax;
      if (probe_round) begin
        rule_hits[sized_rule]++;
      end
      if (!finish_round) begin
        if (m_extras > m_room) reach.extras_over_room++;
        if (m_extras > 0) reach.extras_fresh++;
      end

      // The round start sets the level, marks the round unfinished and closes the turn
      m_saved_quantum = round_quantum;
      m_level = (round_index == 0) ? round_quantum : sp_ref::saturate(m_level + round_quantum);

      first = m_resume;
      start_turn = m_turn_open;
      m_unfinished = 1'b1;
      drive_level();
      whole = model_round(probe_round, finish_round, round_quantum);
      run_sweep(what, SweepSurplus, probe_round, finish_round, round_quantum, first,
                timed && whole && m_room != 0);
      m_unfinished = !whole;
      drive_level();
      check_results(what, whole);
      check_level_sums(what, 1'b0);
      check_image(what);
      if (round_stopped !== !whole) begin
        errors++;
        $error("%s: round stopped %b, expected %b", what, round_stopped, !whole);
      end
      if (first_slot !== SlotW'(m_resume)) begin
        errors++;
        $error("%s: resume pointer at %0d, expected %0d", what, first_slot, m_resume);
      end
      if (!whole) break;
    end
    if (craft_steady) steady_left.push_back(m_room);
  endtask

  // Stimulus for a pass; the first one starts from scratch, later ones keep the state
  task automatic new_pass(input bit fresh, input bit tight);
    int frame;
    frame = fresh ? pick(0, 255) : int'(pass_ctx.frame) + 1;
    pass_ctx.frame = TagW'(frame);
    pass_ctx.last_map = map_status_e'(pick(0, 2));
    sched.min_grant = chance(20) ? WordW'(1) : WordW'(pick(1, 40));
    sched.poll_interval = (demand_top < 100) ? PollW'(pick(1, 2)) : PollW'(pick(1, 12));
    sched.deadline = CycleW'(DeadlineDefault);
    for (int profile = 0; profile < MaxProfiles; profile++) begin
      overhead[profile] = WordW'(chance(20) ? 0 : pick(1, 25));
    end
    prefix = tight ? WordW'(pick(FrameWords - 250, FrameWords)) : WordW'(pick(0, 120));
    for (int onu = 0; onu < NumOnu; onu++) begin
      m_armed[onu]   = chance(30);
      m_charged[onu] = 1'b0;
      if (fresh || chance(10)) begin
        image_onu[onu].live.active = chance(85);
        image_onu[onu].live.profile = ProfileW'(pick(0, MaxProfiles - 1));
        image_onu[onu].shadow = onu_conf_t'(3'(pick(0, 7)));
        if (fresh) image_onu[onu].list = onu_list_t'({$urandom, $urandom});
        image_onu[onu].list.head = SlotW'(pick(0, NumTcont - 1));
        image_onu[onu].list.fixed_head = SlotW'(pick(0, NumTcont - 1));
      end
    end
    for (int slot = 0; slot < NumTcont; slot++) begin
      int lane;
      if (fresh || chance(10)) begin
        image_tc[slot].shadow = random_conf(slot);
        image_tc[slot].live   = random_conf(slot);

        // Runs of T-CONTs on one ONU, which reach the charge step back to back
        if (slot > 0 && chance(30)) image_tc[slot].live.onu = image_tc[slot-1].live.onu;
      end
      if (demand_top < 100 && image_tc[slot].live.weight != '0) begin
        image_tc[slot].live.weight = WeightW'(pick(1, 4));
      end
      lane = (frame + 1) % 2;
      image_tc[slot].stat[lane] = random_rec(image_tc[slot].live, frame);

      // Idle monitored T-CONTs that round 1 may probe
      if (demand_top < 100 && chance(15)) begin
        image_tc[slot].live.src = SrcMonitor;
        image_tc[slot].live.fixed_rate = '0;
        image_tc[slot].state.demand = '0;
        image_tc[slot].state.rpt_age = AgeW'(6);
        image_tc[slot].state.poll_age = PollW'(pick(2, 20));
        image_tc[slot].stat[lane].valid = 1'b0;
      end
      if (fresh) begin
        image_tc[slot].state   = random_state();
        image_tc[slot].stat[0] = random_rec(image_tc[slot].live, frame);
        image_tc[slot].stat[1] = random_rec(image_tc[slot].live, frame);
        for (int index = 0; index < HintSlots; index++) begin
          image_tc[slot].hint[index] = random_hint(image_tc[slot].live, frame + 1);
        end
      end
      lane = (frame + 1) % 4;
      image_tc[slot].hint[lane] = random_hint(image_tc[slot].live, frame + 1);
      if (!HasHints) image_tc[slot].hint = '0;
    end
    if (craft_rounds) craft_second_round();
    if (craft_extras != 0) craft_pending(craft_extras == 2);
    if (craft_steady) steady_load(fresh);
    if (craft_record) record_cut();
    @(negedge clk);
    for (int onu = 0; onu < NumOnu; onu++) begin
      ploam_armed[onu]   = m_armed[onu];
      ploam_charged[onu] = 1'b0;
    end
    preload();
  endtask

  // A load that round 1 serves in full while one T-CONT still wants more, so that round 2 runs:
  // monitored T-CONTs keep their demand when no record arrives, and only one of them has both
  // a low weight and a large demand
  function automatic void craft_second_round();
    int lane;
    lane = (int'(pass_ctx.frame) + 1) % 2;
    prefix = '0;
    sched.min_grant = WordW'(1);
    m_turn_open = 1'b0;
    m_unfinished = 1'b0;
    for (int onu = 0; onu < NumOnu; onu++) image_onu[onu].live.active = 1'b1;
    for (int slot = 0; slot < NumTcont; slot++) begin
      tc_entry_t entry;
      entry = image_tc[slot];
      entry.live.valid = (slot % 4 == 0);
      entry.live.src = SrcMonitor;
      entry.live.fixed_rate = '0;
      entry.live.assured_rate = '0;
      entry.live.max_words = WordW'(MaxWord);
      entry.live.weight = (slot == 0) ? WeightW'(1) : WeightW'(50);
      entry.state.demand = (slot == 0) ? WordW'(300) : WordW'(10);
      entry.state.rpt_age = '0;
      entry.state.deficit = '0;
      entry.state.poll_age = '0;
      entry.stat[lane].valid = 1'b0;
      entry.hint = '0;
      image_tc[slot] = entry;
    end
  endfunction

  // Runs of four T-CONTs per ONU that the fixed sweep leaves alone and that keep their demand, so
  // that whole closed bursts join the weight sum of round 1. With room, the last T-CONT of some
  // runs has an assured rate and opens its burst after the others have counted it. With little
  // room, the pending extras exceed it.
  function automatic void craft_pending(input bit tight);
    int lane;
    lane   = (int'(pass_ctx.frame) + 1) % 2;
    prefix = tight ? WordW'(FrameWords - pick(10, 80)) : '0;

    // Round 1 is then a fresh one, which the sequencer may choose since the engine keeps no
    // record of unfinished rounds
    if (tight) begin
      m_turn_open  = 1'b0;
      m_unfinished = 1'b0;
    end
    sched.poll_interval = PollW'(4);
    for (int profile = 0; profile < MaxProfiles; profile++) begin
      overhead[profile] = WordW'(pick(10, 25));
    end
    for (int onu = 0; onu < NumOnu; onu++) image_onu[onu].live.active = 1'b1;
    for (int slot = 0; slot < NumTcont; slot++) begin
      tc_entry_t entry;
      entry = image_tc[slot];
      entry.live.valid = 1'b1;
      entry.live.onu = OnuW'((slot / 4) % NumOnu);
      entry.live.src = chance(60) ? SrcReport : SrcMonitor;
      entry.live.hint_en = 1'b0;
      entry.live.fixed_rate = '0;
      entry.live.assured_rate = (!tight && slot % 4 == 3 && chance(50)) ? RateW'(pick(256, 2560)) :
          '0;
      entry.live.max_words = WordW'(MaxWord);
      entry.live.weight = WeightW'(pick(1, 8));
      entry.state.demand = WordW'(pick(50, 200));
      entry.state.grant = '0;
      entry.state.grant_fixed = '0;
      entry.state.rpt_age = '0;
      entry.state.poll_age = '0;
      entry.state.deficit = '0;
      entry.stat[lane].valid = 1'b0;
      entry.hint = '0;
      image_tc[slot] = entry;
    end
  endfunction

  // One T-CONT whose assured grant already meets G, and a few words of room after it, so that
  // round 1 cuts it to a grant below G that its record still carries
  function automatic void record_cut();
    int lane;
    int assured_words;
    int left;
    lane = (int'(pass_ctx.frame) + 1) % 2;
    sched.min_grant = WordW'(pick(4, 20));
    assured_words = int'(sched.min_grant) + pick(0, 3);
    left = pick(1, int'(sched.min_grant) - 1);
    overhead[0] = WordW'(5);
    prefix = WordW'(FrameWords - 5 - assured_words - left);
    m_turn_open = 1'b0;
    m_unfinished = 1'b0;
    m_armed[0] = 1'b0;
    image_onu[0].live.active = 1'b1;
    image_onu[0].live.profile = '0;
    for (int slot = 0; slot < NumTcont; slot++) begin
      tc_entry_t entry;
      entry = image_tc[slot];
      entry.live.valid = (slot == 0);
      entry.live.onu = '0;
      entry.live.src = SrcMonitor;
      entry.live.hint_en = 1'b0;
      entry.live.fixed_rate = '0;
      entry.live.assured_rate = RateW'(256 * assured_words);
      entry.live.max_words = WordW'(MaxWord);
      entry.live.weight = WeightW'(1);
      entry.state.demand = WordW'(500);
      entry.state.rpt_age = '0;
      entry.state.assured_frac = '0;
      entry.stat[lane].valid = 1'b0;
      entry.hint = '0;
      image_tc[slot] = entry;
    end
  endfunction

  // An overloaded population that stays the same from pass to pass, so that the level carried
  // from one pass sizes the next: monitored T-CONTs with a fresh demand every pass, weights 1 to
  // 16, maxima in nested groups, and no guarantee. Deficits, the level and any unfinished round
  // carry over.
  function automatic void steady_load(input bit fresh);
    int lane;
    lane = (int'(pass_ctx.frame) + 1) % 2;
    prefix = '0;
    sched.min_grant = WordW'(8);
    for (int onu = 0; onu < NumOnu; onu++) begin
      image_onu[onu].live.active = 1'b1;
      if (fresh) image_onu[onu].live.profile = ProfileW'(onu % MaxProfiles);
    end
    for (int profile = 0; profile < MaxProfiles; profile++) begin
      overhead[profile] = WordW'(4 + 2 * profile);
    end
    for (int slot = 0; slot < NumTcont; slot++) begin
      tc_entry_t entry;
      entry = image_tc[slot];
      if (fresh) begin
        entry.live.valid = 1'b1;
        entry.live.onu = OnuW'(slot % NumOnu);
        entry.live.weight = WeightW'(1 + slot % 16);
        entry.live.max_words = (slot % 4 == 3) ? WordW'(MaxWord) : WordW'(6 << (slot % 4));
        entry.state.deficit = '0;
      end
      entry.live.src = SrcMonitor;
      entry.live.hint_en = 1'b0;
      entry.live.fixed_rate = '0;
      entry.live.assured_rate = '0;
      entry.state.demand = WordW'(400);
      entry.state.rpt_age = '0;
      entry.stat[lane].valid = 1'b0;
      entry.hint = '0;
      image_tc[slot] = entry;
    end
  endfunction

  // Abandon before any write and start the same sweep again in the next cycle: the reads still
  // out must not reach the new sweep
  task automatic abandon_early(input string name);
    int wait_cycles;
    new_pass(1'b0, 1'b0);
    clear_seen();
    sweep_writes = 0;
    wait_cycles  = pick(1, 6);
    pulse_start(SweepFixed, 1'b0, 1'b0, 0, 0);
    repeat (wait_cycles - 1) @(negedge clk);
    abandon = 1'b1;
    @(negedge clk);
    abandon = 1'b0;
    phase_start = 1'b1;
    @(negedge clk);
    phase_start = 1'b0;
    if (sweep_writes != 0 || done_count != 0 || seen_charges.size() != 0) begin
      errors++;
      $error("%s: the abandoned sweep wrote %0d slots", name, sweep_writes);
    end
    started = 1'b1;
    run_pass(name);
  endtask

  // Abandon in mid-sweep: the engine must fall silent at once and never report done
  task automatic abandon_late(input string name);
    int          wait_cycles;
    sweep_mode_e mode;
    new_pass(1'b0, 1'b0);
    mode = chance(50) ? SweepFixed : SweepAssured;

    // Run the fixed sweep before an assured one, as the sequencer does. Until a fixed sweep
    // clears it, the open vector still marks the bursts of the last pass.
    if (mode == SweepAssured) fixed_sweep(name, 1'b1);

    clear_seen();
    wait_cycles = pick(12, 2 * NumTcont);
    stall_percent = 20;
    intake_percent = 20;
    contend = 1'b1;
    pulse_start(mode, 1'b0, 1'b0, 0, 0);
    repeat (wait_cycles) @(negedge clk);
    abandon = 1'b1;
    @(negedge clk);
    abandon = 1'b0;
    for (int step = 0; step < 4 * NumTcont; step++) begin
      @(negedge clk);
      if (sweep_tc_valid || sweep_onu_valid || done_count != 0) begin
        errors++;
        $error("%s: engine still active %0d cycles after abandon", name, step + 1);
        break;
      end
    end
    contend = 1'b0;
    stall_percent = 0;
    intake_percent = 0;

    // What the abandoned sweep left is the next pass's starting point
    for (int slot = 0; slot < NumTcont; slot++) begin
      tc_entry_t entry;
      peek_tc(slot, entry);
      image_tc[slot] = entry;
    end
    for (int onu = 0; onu < NumOnu; onu++) begin
      onu_entry_t entry;
      peek_onu(onu, entry);
      image_onu[onu] = entry;
    end
  endtask

  initial begin
    string test;
    int    passes;
    if (!$value$plusargs("TEST=%s", test)) test = "sweep_basic";
    passes = 24;
    demand_top = 500;
    craft_extras = 0;
    craft_steady = 1'b0;
    craft_record = 1'b0;
    rule_hits = '{default: 0};
    void'($value$plusargs("PASSES=%d", passes));

    // The stage registers hold no data before the first slot, so the checks inside the
    // combinational steps wait for the end of reset
    $assertoff(0, u_sweep);
    rst_n = 1'b0;
    errors = 0;
    contend = 1'b0;
    stall_percent = 0;
    intake_percent = 0;
    worst_cycles = 0;
    sweeps_timed = 0;
    started = 1'b0;
    reach = '0;
    checks = 0;
    m_resume = 0;
    intake_valid = 1'b0;
    intake_req = '0;
    load_valid = 1'b0;
    load_req = '0;
    peek_valid = 1'b0;
    peek_req = '0;
    onu_load_valid = 1'b0;
    onu_load_req = '0;
    onu_peek_valid = 1'b0;
    onu_peek_req = '0;
    phase = PhIdle;
    phase_start = 1'b0;
    abandon = 1'b0;
    round_start = 1'b0;
    finishing = 1'b0;
    probing = 1'b0;
    quantum = '0;
    first_slot = '0;
    turn_open = 1'b0;
    unfinished = 1'b0;
    level = '0;
    level_finish = '0;
    m_level = 0;
    m_last_alloc_onu = -1;
    m_last_alloc_slot = -2;
    m_turn_open = 1'b0;
    m_unfinished = 1'b0;
    m_saved_quantum = 0;
    pass_ctx = '0;
    sched = '0;
    overhead = '0;
    prefix = '0;
    ploam_armed = '0;
    ploam_charged = '0;
    for (int slot = 0; slot < NumTcont; slot++) image_tc[slot] = '0;
    for (int onu = 0; onu < NumOnu; onu++) image_onu[onu] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $asserton(0, u_sweep);
    repeat (2) @(negedge clk);

    case (test)
      "sweep_basic": begin
        // Roomy passes, first without and then with contention
        for (int pass = 0; pass < passes; pass++) begin
          stall_percent = (pass % 2 == 0) ? 0 : 25;
          intake_percent = (pass % 2 == 0) ? 0 : 30;
          demand_top = (pass % 3 == 2) ? 40 : 500;
          craft_rounds = (pass == passes / 2);
          craft_extras = (pass % 6 == 1) ? 1 : 0;
          new_pass(pass == 0, 1'b0);
          run_pass($sformatf("pass %0d", pass));
        end
      end
      "sweep_tight": begin
        // Little room: refused and cut grants, rounds that end early. Cuts and finishing rounds
        // come a few times a run, so this test takes twice the passes by default.
        if (!$test$plusargs("PASSES=")) passes = 48;
        for (int pass = 0; pass < passes; pass++) begin
          stall_percent  = (pass % 3 == 2) ? 30 : 0;
          intake_percent = (pass % 3 == 2) ? 30 : 0;
          craft_extras   = (pass % 6 == 1) ? 2 : 0;
          craft_record   = (pass % 12 == 10);
          new_pass(pass == 0, chance(70));
          run_pass($sformatf("pass %0d", pass));
        end
      end
      "sweep_steady": begin
        // The same overloaded population pass after pass, the rounds at the quanta the surplus
        // unit would give them
        craft_steady = 1'b1;
        for (int pass = 0; pass < passes; pass++) begin
          stall_percent  = (pass % 4 == 3) ? 25 : 0;
          intake_percent = (pass % 4 == 3) ? 25 : 0;
          new_pass(pass == 0, 1'b0);
          run_pass($sformatf("steady pass %0d", pass));
        end
        $display("steady: words left after each pass %p", steady_left);
      end
      "sweep_abandon": begin
        new_pass(1'b1, 1'b0);
        run_pass("warm-up");
        for (int pass = 0; pass < passes; pass++) begin
          if (pass % 2 == 0) abandon_early($sformatf("early abandon %0d", pass));
          else abandon_late($sformatf("late abandon %0d", pass));
        end
        new_pass(1'b0, 1'b0);
        run_pass("after abandon");
      end
      default: begin
        errors++;
        $error("unknown test %s", test);
      end
    endcase

    $display("reached: %0d polls, %0d probes, %0d hints used, %0d PLOAMu charges", reach.polls,
             reach.probes, reach.hints_used, reach.charges);
    $display("reached: %0d shortfalls, %0d rounds, %0d later rounds, %0d early ends, %0d cuts",
             reach.shortfalls, reach.rounds, reach.later_rounds, reach.early_ends, reach.cuts);
    $display("reached: %0d surplus grants right behind one to the same ONU, %0d open turns served",
             reach.back_to_back, reach.open_turns);
    $display(
        "reached: %0d held visits, %0d cuts, %0d passed by for want of room, %0d held slots %s",
        reach.held, reach.cut_grants, reach.unfit, reach.extras_held,
        "owing extras to the next round");
    $display("reached: %0d cuts below G granted on a record of at least G, %0d probes %s",
             reach.cut_on_record, reach.probe_drains, "that took the last of the room");
    $display("reached: at the level, %0d candidates pass, %0d slots fall short, %0d %s, %0d %s",
             reach.level_passing, reach.level_short, reach.level_finish_slots,
             "slots at or past the resume pointer", reach.level_open_turns, "open turns");
    $display("reached: %0d finishing rounds, %0d slots passed over, %0d %s", reach.finishing_rounds,
             reach.passed_slots, reach.gathered, "visits gathering at the maximum");
    $display("reached: kept at the maximum, %0d rests, %0d excesses, %0d %s, %0d %s",
             reach.kept_rest, reach.kept_excess, reach.kept_small_excess,
             "starting deficits over a small excess", reach.kept_large_excess,
             "starting deficits over a large excess");
    $display("reached: extras %0d %s, %0d %s, %0d %s, %0d %s, %0d %s, %0d %s", reach.extras_fresh,
             "fresh rounds owing extras", reach.extras_same_onu,
             "joins right behind a slot of the same closed burst", reach.extras_opened_later,
             "bursts opened after they were counted", reach.extras_ploam, "with PLOAMu",
             reach.extras_passed, "from passed-over slots", reach.extras_over_room,
             "fresh rounds with E above R");
    if (test == "sweep_basic" && (reach.polls == 0 || reach.probes == 0 || reach.charges == 0 ||
        reach.later_rounds == 0 || reach.back_to_back == 0 || reach.open_turns == 0 ||
        reach.held == 0 || reach.level_passing == 0 || reach.level_short == 0 ||
        reach.level_finish_slots == 0 || reach.extras_held == 0 ||
        reach.finishing_rounds == 0 || reach.passed_slots == 0 ||
        (HasHints && reach.hints_used == 0) || reach.extras_fresh == 0 ||
        reach.extras_same_onu == 0 || reach.extras_opened_later == 0 || reach.extras_ploam == 0))
    begin
      errors++;
      $error("sweep_basic missed a scenario");
    end
    $display("reached: first fresh rounds stepped up %0d, down %0d, kept at L %0d, %s %0d",
             rule_hits[0], rule_hits[1], rule_hits[2], "by the fallback", rule_hits[3]);
    if (test == "sweep_steady" && (rule_hits[0] == 0 || rule_hits[1] == 0 || reach.gathered == 0 ||
        reach.extras_passed == 0 ||
        reach.level_finish_slots == 0 || reach.level_short == 0 || reach.later_rounds == 0 ||
        reach.kept_rest == 0 || reach.kept_excess == 0 || reach.kept_small_excess == 0 ||
        reach.kept_large_excess == 0)) begin
      errors++;
      $error("sweep_steady missed a scenario");
    end
    if (test == "sweep_tight" && (reach.shortfalls == 0 || reach.cuts == 0 ||
        reach.cut_grants == 0 || reach.unfit == 0 || reach.level_open_turns == 0 ||
        reach.cut_on_record == 0 ||
        reach.finishing_rounds == 0 || reach.passed_slots == 0 || reach.extras_over_room == 0))
    begin
      errors++;
      $error("sweep_tight missed a scenario");
    end
    if (sweeps_timed != 0) begin
      $display("worst sweep without contention: %0d cycles for %0d slots (limit %0d)",
               worst_cycles, NumTcont, 2 * NumTcont + SweepSlack);
    end
    if (checks == 0) begin
      errors++;
      $error("%s: no checks ran", test);
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "%s: %0d errors", test, errors);
    end
    $display("PASS");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > 2_000_000) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

endmodule
