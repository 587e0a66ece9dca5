// Shared types, widths and the configuration struct of Olivet-DBA

package olv_pkg;

  // Field widths
  localparam int unsigned AllocW = 14;
  localparam int unsigned SlotW = 10;
  localparam int unsigned OnuW = 8;
  localparam int unsigned WordW = 16;
  localparam int unsigned RateW = 24;
  localparam int unsigned FracW = 8;
  localparam int unsigned WeightW = 8;
  // Deficits, quanta and the carried level hold 8 fraction bits. Deficits and allowances are
  // two's complement, so that a debt fits, while quanta and weighted quanta are unsigned.
  localparam int unsigned DeficitW = 25;
  localparam int unsigned QuantumW = 24;
  localparam int unsigned WeightedW = QuantumW;
  localparam int unsigned DeficitSumW = DeficitW + SlotW;
  localparam logic [DeficitW-1:0] DeficitTop = {1'b0, {(DeficitW - 1) {1'b1}}};
  // The words at the carried level are summed in 1/256 of a word as well
  localparam int unsigned LevelWordsW = WordW + SlotW + FracW;
  localparam int unsigned FrameW = 16;
  localparam int unsigned TagW = 8;
  localparam int unsigned ProfileW = 2;
  localparam int unsigned BufOccW = 24;
  localparam int unsigned AgeW = 3;
  localparam int unsigned PollW = 8;
  localparam int unsigned WeightSumW = SlotW + WeightW + 1;
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned CycleW = 16;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned HintSlots = 4;
  localparam int unsigned SweepTagW = 3;
  localparam int unsigned MaxProfiles = 1 << ProfileW;

  // Fixed protocol values
  localparam int unsigned PloamWords = 12;
  localparam int unsigned DbruWords = 1;
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned MaxAge = 4;
  localparam int unsigned DeadlineMax = 35000;
  localparam int unsigned DeadlineDefault = 34000;
  localparam int unsigned MinGrantDefault = 16;
  localparam int unsigned PollIntervalDefault = 8;

  typedef enum logic {
    BuildSr = 1'b0,
    BuildCo = 1'b1
  } build_e;

  // Every size of the block; widths above are the maxima
  typedef struct packed {
    int unsigned num_tcont;
    int unsigned num_onu;
    int unsigned frame_words;
    int unsigned num_profile;
    int unsigned cmd_depth;
    int unsigned hint_depth;
    int unsigned quiet_depth;
    int unsigned ploam_depth;
    int unsigned max_rounds;
    build_e      build;
  } olv_config_t;

  localparam olv_config_t DefaultConfig = '{
      num_tcont: 1024,
      num_onu: 256,
      frame_words: 38880,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: 8,
      max_rounds: 4,
`ifdef OLV_BUILD_CO
      build: BuildCo
`else
      build: BuildSr
`endif
  };

  typedef enum logic [1:0] {
    SrcFixed   = 2'd0,
    SrcReport  = 2'd1,
    SrcMonitor = 2'd2
  } src_e;

  // Outcome of the map built in the previous frame
  typedef enum logic [1:0] {
    MapNone     = 2'd0,
    MapNormal   = 2'd1,
    MapFallback = 2'd2
  } map_status_e;

  typedef enum logic [3:0] {
    PhIdle     = 4'd0,
    PhInit     = 4'd1,
    PhDrain    = 4'd2,
    PhCommit   = 4'd3,
    PhFixed    = 4'd4,
    PhAssured  = 4'd5,
    PhSurplus  = 4'd6,
    PhPack     = 4'd7,
    PhFallback = 4'd8,
    PhDone     = 4'd9
  } phase_e;

  typedef enum logic [1:0] {
    SweepFixed   = 2'd0,
    SweepAssured = 2'd1,
    SweepSurplus = 2'd2
  } sweep_mode_e;

  // T-CONT configuration, shadow and live lanes
  typedef struct packed {
    logic               valid;
    logic [AllocW-1:0]  alloc_id;
    logic [OnuW-1:0]    onu;
    src_e               src;
    logic               hint_en;
    logic [RateW-1:0]   fixed_rate;
    logic [RateW-1:0]   assured_rate;
    logic [WordW-1:0]   max_words;
    logic [WeightW-1:0] weight;
  } tc_conf_t;

  // T-CONT dynamic state lane
  typedef struct packed {
    logic [WordW-1:0]    demand;
    logic [AgeW-1:0]     rpt_age;
    logic [PollW-1:0]    poll_age;
    logic [FracW-1:0]    fixed_frac;
    logic [FracW-1:0]    assured_frac;
    logic [DeficitW-1:0] deficit;
    logic [DeficitW-1:0] deficit_start;
    logic [WordW-1:0]    hist0;
    logic [WordW-1:0]    hist1;
    logic [WordW-1:0]    hist2;
    logic [WordW-1:0]    grant;
    logic [WordW-1:0]    grant_fixed;
    logic                alloc;
    logic                alloc_fixed;
    logic [SlotW-1:0]    next;
  } tc_state_t;

  // Allocation-status record as stored in a status lane
  typedef struct packed {
    logic               valid;
    logic [AllocW-1:0]  alloc_id;
    logic [TagW-1:0]    frame;
    logic               dbru;
    logic [WordW-1:0]   bufocc;
    logic [WordW-1:0]   words;
  } stat_rec_t;

  // Pending hint as stored in a hint lane
  typedef struct packed {
    logic              valid;
    logic [AllocW-1:0] alloc_id;
    logic [TagW-1:0]   frame;
    logic [WordW-1:0]  words;
  } hint_rec_t;

  // T-CONT SRAM lanes; every lane has its own write enable
  typedef enum int unsigned {
    LaneShadow = 0,
    LaneLive   = 1,
    LaneState  = 2,
    LaneStat0  = 3,
    LaneStat1  = 4,
    LaneHint0  = 5,
    LaneHint1  = 6,
    LaneHint2  = 7,
    LaneHint3  = 8
  } tc_lane_e;

  localparam int unsigned TcLanes = 9;

  // The two status lanes, one per arrival-frame parity
  localparam logic [TcLanes-1:0] StatLanes = (TcLanes'(1) << LaneStat0) |
      (TcLanes'(1) << LaneStat1);

  typedef struct packed {
    hint_rec_t [HintSlots-1:0] hint;
    stat_rec_t [1:0]           stat;
    tc_state_t                 state;
    tc_conf_t                  live;
    tc_conf_t                  shadow;
  } tc_entry_t;

  // T-CONT SRAM requesters, highest priority first
  typedef enum int unsigned {
    TcReqIntake   = 0,
    TcReqHint     = 1,
    TcReqCfgSweep = 2,
    TcReqSweep    = 3,
    TcReqPack     = 4,
    TcReqCmd      = 5
  } tc_requester_e;

  localparam int unsigned TcReqs = 6;

  typedef struct packed {
    logic [TcLanes-1:0] lane_we;
    logic [SlotW-1:0]   slot;
    tc_entry_t          wdata;
  } tc_req_t;

  // ONU configuration and per-frame list pointers
  typedef struct packed {
    logic                active;
    logic [ProfileW-1:0] profile;
  } onu_conf_t;

  // The sweep that counted the ONU's burst into the pending extras rides with the list heads. It
  // is only read while the burst is closed, and the fixed sweep clears what an earlier frame left.
  typedef struct packed {
    logic [SweepTagW-1:0] counted_sweep;
    logic                 counted_level;
    logic [SlotW-1:0]     head;
    logic [SlotW-1:0]     fixed_head;
  } onu_list_t;

  typedef enum int unsigned {
    OnuLaneShadow = 0,
    OnuLaneLive   = 1,
    OnuLaneList   = 2
  } onu_lane_e;

  localparam int unsigned OnuLanes = 3;

  typedef struct packed {
    onu_list_t list;
    onu_conf_t live;
    onu_conf_t shadow;
  } onu_entry_t;

  // ONU SRAM requesters, highest priority first
  typedef enum int unsigned {
    OnuReqCfgSweep = 0,
    OnuReqSweep    = 1,
    OnuReqPack     = 2,
    OnuReqCmd      = 3
  } onu_requester_e;

  localparam int unsigned OnuReqs = 4;

  typedef struct packed {
    logic [OnuLanes-1:0] lane_we;
    logic [OnuW-1:0]     onu;
    onu_entry_t          wdata;
  } onu_req_t;

  // Allocation-status input from the upstream framer
  typedef struct packed {
    logic [AllocW-1:0]  alloc_id;
    logic [FrameW-1:0]  frame;
    logic               dbru;
    logic [BufOccW-1:0] bufocc;
    logic               crc_fail;
    logic [WordW-1:0]   words;
  } status_t;

  // Allocation record to the downstream framer
  typedef struct packed {
    logic [AllocW-1:0]   alloc_id;
    logic [WordW-1:0]    start;
    logic [WordW-1:0]    grant;
    logic                dbru;
    logic                ploam;
    logic [ProfileW-1:0] profile;
  } record_t;

  // Quiet-window request and its status
  typedef struct packed {
    logic [3:0]       offset;
    logic [WordW-1:0] words;
  } quiet_req_t;

  typedef enum logic [1:0] {
    QuietAccepted  = 2'd0,
    QuietTooLate   = 2'd1,
    QuietFull      = 2'd2,
    QuietMalformed = 2'd3
  } quiet_status_e;

  // Schedule hint
  typedef struct packed {
    logic [AllocW-1:0] alloc_id;
    logic [2:0]        offset;
    logic [WordW-1:0]  words;
  } hint_t;

  // Live scheduler parameters
  typedef struct packed {
    logic [WordW-1:0]  min_grant;
    logic [PollW-1:0]  poll_interval;
    logic [CycleW-1:0] deadline;
  } sched_t;

  // Demand-update inputs taken from the frame sequence
  typedef struct packed {
    logic [TagW-1:0] frame;
    map_status_e     last_map;
  } pass_ctx_t;

  // Room context that the sweep engine hands to the grant steps
  typedef struct packed {
    logic             room_ok;
    logic [WordW-1:0] avail;
  } room_t;

  // Surplus offer of a visit, before the room is known
  typedef struct packed {
    logic                eligible;
    logic                probe;
    logic                keep;
    logic [DeficitW-1:0] allowance;
    logic [WordW-1:0]    rem_least;
    logic [WordW-1:0]    need;
    logic                stop_at_max;
    logic [WordW-1:0]    probe_words;
  } sp_offer_t;

  // Surplus candidate against the room, worked out in the first cycle of the charge step
  typedef struct packed {
    logic [WordW-1:0]    want;
    logic                pass;
    logic                exhausted;
    logic                cut_ok;
  } sp_fit_t;

  // Surplus grant after room is applied
  typedef struct packed {
    logic                alloc;
    logic [WordW-1:0]    data;
    logic [DeficitW-1:0] deficit;
    logic                again;
    logic                held;
    logic                unfit;
    logic                cut;
  } sp_grant_t;

  // Quiet rejections of one cycle, one from each source
  localparam int unsigned QuietRejectW = 2;

  // Error and event pulses counted by the configuration unit. Quiet rejections come as a count
  // because both sources can be rejected in one cycle.
  typedef struct packed {
    logic                    drop_crc;
    logic                    drop_unprov;
    logic                    drop_not_report;
    logic                    drop_late;
    logic                    hint_reject;
    logic                    hint_drop;
    logic [QuietRejectW-1:0] quiet_reject;
    logic                    shortfall;
    logic                    deadline_miss;
    logic                    fallback;
    logic                    map_lost;
  } events_t;

  localparam int unsigned NumEvents = $bits(events_t) - QuietRejectW + 1;

  // Surplus eligibility after a grant, shared by the assured sweep and the rounds
  function automatic logic surplus_eligible(input tc_conf_t conf, input tc_state_t state);
    return (conf.weight != '0) && (state.demand > state.grant) && (conf.max_words > state.grant);
  endfunction

  function automatic logic [WordW-1:0] sat_word(input logic [31:0] value);
    return (value > 32'((1 << WordW) - 1)) ? '1 : value[WordW-1:0];
  endfunction

  // Minimum-grant test of an allowance on a T-CONT's record, shared by the visit and the sums
  typedef struct packed {
    logic [WordW-1:0] least;
    logic             least_whole;
    logic             take_all;
    logic             reach_least;
    logic             half_least;
  } record_test_t;

  // The smallest record that passes is the lesser of the need (G less the words so far) and the
  // remainder, or a word when nothing is needed. A candidate reaches it when the whole words of the
  // allowance do, and is raised to it when the allowance reaches half of it. The compares against
  // the smallest record are split into compares against the need and the remainder, so that they
  // run beside its select. An allowance above the word range takes the whole remainder, and a
  // negative one reaches nothing.
  function automatic record_test_t record_test(input logic negative, input logic over,
                                               input logic [WordW-1:0] whole_words,
                                               input logic [WordW:0] half_words,
                                               input logic [WordW-1:0] need,
                                               input logic [WordW-1:0] rem_least);
    record_test_t test;
    logic need_zero;
    logic need_below;
    need_zero = need == '0;
    need_below = need < rem_least;
    test.least = need_zero ? WordW'(1) : need_below ? need : rem_least;
    test.least_whole = need_zero ? (rem_least == WordW'(1)) : !need_below;
    test.take_all = !negative && (over || whole_words >= rem_least);
    test.reach_least = test.take_all || !negative &&
        (need_zero ? (whole_words != '0) : (whole_words >= need));
    test.half_least = test.take_all || !negative && (need_zero ? (half_words != '0) :
        (half_words >= (WordW + 1)'(need) || half_words >= (WordW + 1)'(rem_least)));
    return test;
  endfunction

endpackage
