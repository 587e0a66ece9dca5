// Unit test of the demand update, the status intake and the hint port
//
// The demand update is checked case by case against a model written from the Demand section.
// Intake and hints then run behind the real frame sequencer, and every SRAM write is checked in
// order against the records and hints that the testbench itself accepted and tagged. A status
// record must be written in the cycle after its arrival.

module tb;
  import olv_pkg::*;

  localparam int unsigned NumTcont = 16;
  localparam int unsigned DemandCases = 40000;
  localparam int unsigned TrafficCycles = 200000;
  localparam int unsigned QuietHintCycles = 5000;
  localparam int unsigned FlushCycles = 50;
  localparam int unsigned WordMax = (1 << WordW) - 1;
  localparam int unsigned ConfW = $bits(tc_conf_t);
  localparam int unsigned StateW = $bits(tc_state_t);
  localparam int unsigned RecW = $bits(stat_rec_t);
  localparam int unsigned StatusW = $bits(status_t);
  localparam int unsigned HintW = $bits(hint_t);

  localparam olv_config_t Config = '{
      num_tcont: NumTcont,
      num_onu: 4,
      frame_words: 38880,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: 8,
      max_rounds: 4,
      build: BuildCo
  };

  int unsigned errors;
  int unsigned checks;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%0t: %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Demand update

  tc_conf_t              dm_conf;
  tc_state_t             dm_state;
  stat_rec_t             dm_rec;
  pass_ctx_t             dm_ctx;
  logic      [WordW-1:0] dm_min_grant;
  tc_state_t             dm_state_o;
  logic                  dm_rec_clear;
  logic                  dm_drop_unprov;
  logic                  dm_drop_not_report;
  logic                  dm_drop_late;

  olv_rpt_demand #(
      .Config(Config)
  ) u_demand (
      // The demand cases run before the block reset is released, so the checks are not held off
      .clk            (tb.clk),
      .rst_n          (1'b1),
      .conf           (dm_conf),
      .state          (dm_state),
      .rec            (dm_rec),
      .ctx            (dm_ctx),
      .min_grant      (dm_min_grant),
      .state_o        (dm_state_o),
      .rec_clear      (dm_rec_clear),
      .drop_unprov    (dm_drop_unprov),
      .drop_not_report(dm_drop_not_report),
      .drop_late      (dm_drop_late)
  );

  typedef struct {
    int unsigned demand;
    int unsigned rpt_age;
    int unsigned poll_age;
    int unsigned hist0;
    int unsigned hist1;
    int unsigned hist2;
    bit          clear;
    bit          unprov;
    bit          not_report;
    bit          late;
  } outcome_t;

  // Branches reached, for the coverage check at the end
  typedef enum int unsigned {
    HitReportOne,
    HitReportTwo,
    HitReportFloor,
    HitReportNoDbru,
    HitMonitorBoostHalf,
    HitMonitorBoostMin,
    HitMonitorSaturate,
    HitMonitorCount,
    HitMonitorNoGrant,
    HitFixedRecord,
    HitUnprov,
    HitLate,
    HitNotReport,
    HitAgedOut,
    HitReportDecay,
    HitPollSaturate,
    HitFallbackHistory,
    HitCount
  } hit_e;

  int unsigned hits[HitCount];

  function automatic int unsigned floor_sub(input int unsigned value, input int unsigned amount);
    return (value > amount) ? value - amount : 0;
  endfunction

  // The Demand section, steps 1 to 5
  function automatic outcome_t demand_model(input tc_conf_t conf, input tc_state_t state,
                                            input stat_rec_t rec, input pass_ctx_t ctx,
                                            input int unsigned min_grant);
    outcome_t    result;
    int unsigned age;
    int unsigned sent;
    int unsigned granted;
    int unsigned boost;
    bit          applied;
    bit          live;

    result = '{default: 0};
    live   = conf.valid && conf.alloc_id == rec.alloc_id;

    // 1: history
    if (ctx.last_map == MapNormal) sent = state.grant;
    else if (ctx.last_map == MapFallback) sent = state.grant_fixed;
    else sent = 0;
    result.hist2 = state.hist1;
    result.hist1 = state.hist0;
    result.hist0 = sent;
    if (ctx.last_map == MapFallback && state.grant != state.grant_fixed) hits[HitFallbackHistory]++;

    result.demand = state.demand;
    result.rpt_age = state.rpt_age;
    applied = 0;

    // 2: the stored record
    if (rec.valid) begin
      result.clear = 1;
      if (!live) begin
        result.unprov = 1;
        hits[HitUnprov]++;
      end else begin
        age = (int'(ctx.frame) - int'(rec.frame) + 256) % 256;
        if (age != 1 && age != 2) begin
          result.late = 1;
          hits[HitLate]++;
        end else if (conf.src == SrcReport) begin
          if (rec.dbru) begin
            result.demand = floor_sub(rec.bufocc, result.hist0 + ((age == 2) ? result.hist1 : 0));
            result.rpt_age = 0;
            applied = 1;
            hits[(age==1)?HitReportOne : HitReportTwo]++;
            if (rec.bufocc < result.hist0 + ((age == 2) ? result.hist1 : 0)) begin
              hits[HitReportFloor]++;
            end
          end else begin
            hits[HitReportNoDbru]++;
          end
        end else if (conf.src == SrcMonitor) begin
          if (rec.dbru) begin
            result.not_report = 1;
            hits[HitNotReport]++;
          end
          granted = (age == 1) ? result.hist1 : result.hist2;
          if (granted == 0) begin
            hits[HitMonitorNoGrant]++;
          end else begin
            if (rec.words >= granted) begin
              boost = granted / 2;
              if (boost < min_grant) begin
                boost = min_grant;
                hits[HitMonitorBoostMin]++;
              end else begin
                hits[HitMonitorBoostHalf]++;
              end
              result.demand = granted + boost;
              if (result.demand > WordMax) begin
                result.demand = WordMax;
                hits[HitMonitorSaturate]++;
              end
            end else begin
              result.demand = rec.words;
              hits[HitMonitorCount]++;
            end
            result.rpt_age = 0;
            applied = 1;
          end
        end else begin
          hits[HitFixedRecord]++;
          if (rec.dbru) begin
            result.not_report = 1;
            hits[HitNotReport]++;
          end
        end
      end
    end

    // 3: aging
    if (!applied) begin
      if (conf.src == SrcReport) begin
        result.demand = floor_sub(result.demand, result.hist0);
        if (result.hist0 != 0 && state.demand != 0) hits[HitReportDecay]++;
      end
      result.rpt_age = (result.rpt_age < 7) ? result.rpt_age + 1 : 7;
      if (result.rpt_age > 4) begin
        if (result.demand != 0) hits[HitAgedOut]++;
        result.demand = 0;
      end
    end

    // 4: fixed-sourced and invalid slots; source 3 is never live and is taken as fixed
    if (!conf.valid || !(conf.src inside {SrcReport, SrcMonitor})) result.demand = 0;

    // 5: poll age
    result.poll_age = (state.poll_age < 255) ? state.poll_age + 1 : 255;
    if (state.poll_age >= 254) hits[HitPollSaturate]++;
    return result;
  endfunction

  function automatic logic [WordW-1:0] random_word();
    case ($urandom_range(
        9
    ))
      0, 1, 2: return WordW'($urandom_range(40));
      3: return WordW'($urandom_range(WordMax, WordMax - 40));
      4: return '0;
      default: return WordW'($urandom());
    endcase
  endfunction

  function automatic logic [WordW-1:0] near(input int unsigned value);
    int signed nudged;
    nudged = int'(value) + $urandom_range(6) - 3;
    if (nudged < 0) nudged = 0;
    if (nudged > WordMax) nudged = WordMax;
    return WordW'(nudged);
  endfunction

  task automatic apply_demand_case(input string name);
    outcome_t expected;
    #1;
    expected = demand_model(dm_conf, dm_state, dm_rec, dm_ctx, dm_min_grant);
    check(dm_state_o.demand == expected.demand, $sformatf(
          "%s: demand %0d, model %0d", name, dm_state_o.demand, expected.demand));
    check(dm_state_o.rpt_age == expected.rpt_age, $sformatf(
          "%s: report age %0d, model %0d", name, dm_state_o.rpt_age, expected.rpt_age));
    check(dm_state_o.poll_age == expected.poll_age, {name, ": poll age"});
    check(
        dm_state_o.hist0 == expected.hist0 && dm_state_o.hist1 == expected.hist1 &&
          dm_state_o.hist2 == expected.hist2,
        {name, ": history"});
    check(
        dm_state_o.grant == '0 && dm_state_o.grant_fixed == '0 && !dm_state_o.alloc &&
          !dm_state_o.alloc_fixed && dm_state_o.next == '0,
        {name, ": per-map fields cleared"});
    check(
        dm_state_o.fixed_frac == dm_state.fixed_frac &&
          dm_state_o.assured_frac == dm_state.assured_frac &&
          dm_state_o.deficit == dm_state.deficit,
        {name, ": fractions and deficit kept"});
    check(dm_rec_clear == expected.clear, {name, ": record cleared"});
    check(dm_drop_unprov == expected.unprov, {name, ": DROP_UNPROV"});
    check(dm_drop_not_report == expected.not_report, {name, ": DROP_NOT_REPORT"});
    check(dm_drop_late == expected.late, {name, ": DROP_LATE"});
  endtask

  task automatic random_demand_case();
    int unsigned age;
    dm_conf = tc_conf_t'(ConfW'({$urandom(), $urandom(), $urandom(), $urandom()}));
    dm_conf.valid = ($urandom_range(99) < 85);
    case ($urandom_range(
        19
    ))
      0, 1, 2: dm_conf.src = SrcFixed;
      3: dm_conf.src = src_e'(2'd3);
      4, 5, 6, 7, 8, 9, 10, 11: dm_conf.src = SrcReport;
      default: dm_conf.src = SrcMonitor;
    endcase

    dm_state = tc_state_t'(StateW'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    }));
    dm_state.demand = random_word();
    dm_state.grant = random_word();
    dm_state.grant_fixed = ($urandom_range(1)) ? random_word() : dm_state.grant;
    dm_state.hist0 = random_word();
    dm_state.hist1 = random_word();
    dm_state.rpt_age = AgeW'($urandom());
    dm_state.poll_age = ($urandom_range(3) == 0) ? PollW'($urandom_range(255, 253)) :
        PollW'($urandom());

    dm_ctx.frame = TagW'($urandom());
    dm_ctx.last_map = map_status_e'($urandom_range(2));
    dm_min_grant = ($urandom_range(1)) ? WordW'($urandom_range(64, 1)) : random_word();

    dm_rec = stat_rec_t'(RecW'({$urandom(), $urandom()}));
    dm_rec.valid = ($urandom_range(99) < 80);
    if ($urandom_range(99) < 85) dm_rec.alloc_id = dm_conf.alloc_id;
    case ($urandom_range(
        11
    ))
      0: age = 0;
      1, 2, 3, 4: age = 1;
      5, 6, 7, 8: age = 2;
      9: age = 3;
      10: age = 255;
      default: age = $urandom_range(255);
    endcase
    dm_rec.frame  = dm_ctx.frame - TagW'(age);
    dm_rec.dbru   = ($urandom_range(99) < 60);
    dm_rec.bufocc = random_word();
    dm_rec.words  = random_word();

    // Land near the edges of the floors and comparisons
    case ($urandom_range(
        5
    ))
      0: dm_rec.bufocc = near(32'(dm_state.grant) + ((age == 2) ? 32'(dm_state.hist0) : 0));
      1: dm_rec.words = near((age == 1) ? dm_state.hist0 : dm_state.hist1);
      2: dm_min_grant = near(((age == 1) ? dm_state.hist0 : dm_state.hist1) / 2);
      3: dm_state.demand = near(dm_state.grant);
      default: ;
    endcase
    apply_demand_case("random");
  endtask

  // One directed case per drop counter, plus one of each source
  task automatic directed_demand_cases();
    dm_conf = '0;
    dm_conf.valid = 1'b1;
    dm_conf.alloc_id = 14'h0123;
    dm_conf.src = SrcReport;
    dm_state = '0;
    dm_state.grant = 16'd100;
    dm_state.hist0 = 16'd40;
    dm_state.hist1 = 16'd30;
    dm_state.demand = 16'd500;
    dm_ctx = '{frame: 8'h10, last_map: MapNormal};
    dm_min_grant = 16'd16;
    dm_rec = '{
        valid: 1'b1,
        alloc_id: 14'h0123,
        frame: 8'h0f,
        dbru: 1'b1,
        bufocc: 16'd1000,
        words: 16'd50
    };

    apply_demand_case("report, age 1");
    check(dm_state_o.demand == 16'd900 && dm_state_o.rpt_age == '0, "report, age 1: 1000 - 100");
    dm_rec.frame = 8'h0e;
    apply_demand_case("report, age 2");
    check(dm_state_o.demand == 16'd860, "report, age 2: 1000 - 100 - 40");

    dm_conf.valid = 1'b0;
    apply_demand_case("invalid slot");
    check(dm_drop_unprov && !dm_drop_late && !dm_drop_not_report, "invalid slot: DROP_UNPROV");
    dm_conf.valid   = 1'b1;
    dm_rec.alloc_id = 14'h1123;
    apply_demand_case("other Alloc-ID");
    check(dm_drop_unprov, "other Alloc-ID in the slot: DROP_UNPROV");
    dm_rec.alloc_id = 14'h0123;

    dm_rec.frame = 8'h10;
    apply_demand_case("same frame");
    check(dm_drop_late && !dm_drop_unprov, "record of the current frame: DROP_LATE");
    dm_rec.frame = 8'h0d;
    apply_demand_case("three frames old");
    check(dm_drop_late, "record three frames old: DROP_LATE");
    check(dm_state_o.demand == 16'd400, "late record: demand falls by h0");
    dm_rec.frame = 8'h11;
    apply_demand_case("future frame");
    check(dm_drop_late, "record from a later frame: DROP_LATE");

    dm_rec.frame = 8'h0f;
    dm_conf.src  = SrcMonitor;
    apply_demand_case("monitor with DBRu");
    check(dm_drop_not_report && !dm_drop_late && !dm_drop_unprov,
          "monitor with DBRu: DROP_NOT_REPORT");
    check(dm_state_o.demand == 16'd60, "monitor: count 50 reached g = 40, so 40 + max(20, 16)");
    dm_conf.src = SrcFixed;
    apply_demand_case("fixed with DBRu");
    check(dm_drop_not_report && dm_state_o.demand == '0, "fixed with DBRu: DROP_NOT_REPORT");
    dm_rec.dbru = 1'b0;
    apply_demand_case("fixed without DBRu");
    check(!dm_drop_not_report, "fixed without DBRu: no drop");

    dm_conf.src  = SrcMonitor;
    dm_rec.words = 16'd20;
    apply_demand_case("monitor, count short");
    check(dm_state_o.demand == 16'd20, "monitor: count below g");
    dm_rec.words = 16'd40;
    apply_demand_case("monitor, count at g");
    check(dm_state_o.demand == 16'd60, "monitor: 40 + max(20, 16)");
    dm_min_grant = 16'd25;
    apply_demand_case("monitor, minimum grant");
    check(dm_state_o.demand == 16'd65, "monitor: 40 + max(20, 25)");

    dm_conf.src = SrcReport;
    dm_rec.valid = 1'b0;
    dm_state.rpt_age = 3'd4;
    apply_demand_case("report aged out");
    check(dm_state_o.demand == '0 && dm_state_o.rpt_age == 3'd5, "report age 5 clears demand");
    dm_state.rpt_age  = 3'd7;
    dm_state.poll_age = 8'd255;
    apply_demand_case("saturated ages");
    check(dm_state_o.rpt_age == 3'd7 && dm_state_o.poll_age == 8'd255, "ages saturate");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Intake and hints behind the frame sequencer

  logic                     clk;
  logic                     rst_n;
  logic                     fs_strobe;
  logic        [FrameW-1:0] fs_frame;
  logic                     init_done;
  logic                     st_valid;
  status_t                  status;
  logic                     hint_valid;
  logic                     hint_ready;
  hint_t                    hint;
  logic                     rpt_tc_valid;
  tc_req_t                  rpt_tc_req;
  logic                     rpt_tc_gnt;
  events_t                  rpt_events;
  logic                     hint_tc_valid;
  tc_req_t                  hint_tc_req;
  logic                     hint_tc_gnt;
  logic                     hint_drained;
  events_t                  hint_events;
  phase_e                   phase;
  logic                     phase_start;
  logic                     strobe;
  logic                     abandon;
  logic                     intake_en;
  logic        [FrameW-1:0] frame;
  map_status_e              last_map;
  pass_ctx_t                pass_ctx;
  logic        [CycleW-1:0] cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The sweeps never answer, so every strobe abandons the pass and drains again
  olv_seq #(
      .Config(Config)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fs_strobe     (fs_strobe),
      .fs_frame      (fs_frame),
      .init_done     (init_done),
      .cfg_drained   (1'b1),
      .hint_drained  (hint_drained),
      .commit_pending(1'b0),
      .commit_done   (1'b0),
      .sweep_done    (1'b0),
      .surplus_done  (1'b0),
      .map_complete  (1'b0),
      .deadline_hit  (1'b0),
      .phase         (phase),
      .phase_start   (phase_start),
      .strobe        (strobe),
      .abandon       (abandon),
      .intake_en     (intake_en),
      .frame         (frame),
      .last_map      (last_map),
      .pass_ctx      (pass_ctx),
      .cycle         (cycle)
  );

  olv_rpt #(
      .Config(Config)
  ) u_rpt (
      .clk         (clk),
      .rst_n       (rst_n),
      .intake_en   (intake_en),
      .frame_parity(frame[0]),
      .st_valid    (st_valid),
      .status      (status),
      .tc_valid    (rpt_tc_valid),
      .tc_req      (rpt_tc_req),
      .tc_gnt      (rpt_tc_gnt),
      .events      (rpt_events)
  );

  olv_hint #(
      .Config(Config)
  ) u_hint (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (intake_en),
      .frame     (frame),
      .hint_valid(hint_valid),
      .hint_ready(hint_ready),
      .hint      (hint),
      .tc_valid  (hint_tc_valid),
      .tc_req    (hint_tc_req),
      .tc_gnt    (hint_tc_gnt),
      .drained   (hint_drained),
      .events    (hint_events)
  );

  // Expected SRAM writes, oldest first
  typedef struct {
    tc_req_t     req;
    int unsigned epoch;
  } write_t;

  write_t      stat_expected      [$];
  write_t      hint_expected      [$];
  int unsigned crc_expected;
  int unsigned crc_seen;
  int unsigned reject_expected;
  int unsigned reject_seen;
  int unsigned stat_written;
  int unsigned hint_written;
  int unsigned stat_in_strobe;
  int unsigned hint_in_strobe;
  int unsigned drain_exits;
  int unsigned stat_due;
  int unsigned stat_across_strobe;
  int unsigned hint_stalls;
  bit          hint_old;

  // Frame of the current cycle as the specification defines it: the strobe's cycle is its own
  bit          enabled;
  int unsigned frame_now;
  int unsigned epoch;
  int unsigned init_left;
  int unsigned init_delay;
  bit          withhold_hint;
  bit          quiet_hints;
  bit          hint_taken;
  events_t     other_events;

  function automatic int unsigned slot_of(input logic [AllocW-1:0] alloc_id);
    return alloc_id % NumTcont;
  endfunction

  function automatic tc_req_t stat_write(input status_t record, input int unsigned number);
    tc_req_t   request;
    stat_rec_t stored;
    stored.valid = 1'b1;
    stored.alloc_id = record.alloc_id;
    stored.frame = record.frame[7:0];
    stored.dbru = record.dbru && !record.crc_fail;
    stored.bufocc = (record.bufocc > WordMax) ? WordW'(WordMax) : WordW'(record.bufocc);
    stored.words = record.words;
    request = '0;
    request.slot = SlotW'(slot_of(record.alloc_id));
    request.lane_we[LaneStat0+(number%2)] = 1'b1;
    request.wdata.stat[number%2] = stored;
    return request;
  endfunction

  function automatic tc_req_t hint_write(input hint_t offered, input int unsigned number);
    tc_req_t     request;
    hint_rec_t   stored;
    int unsigned target;
    target = number + offered.offset;
    stored = '{
        valid: 1'b1,
        alloc_id: offered.alloc_id,
        frame: target[7:0],
        words: offered.words
    };
    request = '0;
    request.slot = SlotW'(slot_of(offered.alloc_id));
    request.lane_we[LaneHint0+(target%4)] = 1'b1;
    request.wdata.hint[target%4] = stored;
    return request;
  endfunction

  // Only the written lane's data is defined; every other field must be ignored
  function automatic bit same_write(input tc_req_t seen, input tc_req_t expected);
    if (seen.slot != expected.slot || seen.lane_we != expected.lane_we) return 0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (expected.lane_we[LaneStat0+lane] && seen.wdata.stat[lane] != expected.wdata.stat[lane])
        return 0;
    end
    for (int unsigned lane = 0; lane < HintSlots; lane++) begin
      if (expected.lane_we[LaneHint0+lane] && seen.wdata.hint[lane] != expected.wdata.hint[lane])
        return 0;
    end
    return 1;
  endfunction

  // Arbiter stand-in: the intake is granted whenever it asks, and hints go after it
  assign rpt_tc_gnt  = rpt_tc_valid;
  assign hint_tc_gnt = hint_tc_valid && !rpt_tc_valid && !withhold_hint;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled   = 0;
      init_left = init_delay;
      init_done <= 1'b0;
      stat_expected.delete();
      hint_expected.delete();
    end else begin
      if (init_left > 1) init_left--;
      else init_done <= 1'b1;

      // The port is open from the cycle after the first strobe
      if (quiet_hints && enabled && !hint_ready) hint_stalls++;

      // With nothing older than the current frame outstanding, the hint port must report drained
      hint_old = 0;
      foreach (hint_expected[index]) if (hint_expected[index].epoch != epoch) hint_old = 1;
      if (!hint_old) begin
        check(hint_drained, "hint port not drained with only current-frame hints outstanding");
      end

      // Accept and tag exactly as the specification reads
      stat_due = stat_expected.size();
      if (fs_strobe && init_done) begin
        enabled   = 1;
        frame_now = fs_frame;
        epoch++;
      end
      if (st_valid && enabled) begin
        stat_expected.push_back('{req: stat_write(status, frame_now), epoch: epoch});
        if (status.crc_fail) crc_expected++;
        if (fs_strobe) stat_in_strobe++;
      end
      hint_taken = hint_valid && hint_ready;
      if (hint_taken) begin
        check(enabled, "hint taken before the first strobe after initialization");
        if (hint.offset >= 2 && hint.offset <= 4) begin
          hint_expected.push_back('{req: hint_write(hint, frame_now), epoch: epoch});
        end else begin
          reject_expected++;
        end
        if (fs_strobe) hint_in_strobe++;
      end

      // Observed writes, in order
      if (rpt_tc_valid && rpt_tc_gnt) begin
        if (stat_due == 0) begin
          check(0, "status write with no record outstanding");
        end else begin
          check(same_write(rpt_tc_req, stat_expected[0].req), $sformatf(
                "status write %0d: slot %0d lanes %b",
                stat_written,
                rpt_tc_req.slot,
                rpt_tc_req.lane_we
                ));
          void'(stat_expected.pop_front());
        end
        stat_written++;
        if (fs_strobe && init_done) stat_across_strobe++;
      end
      check(stat_due == 0 || (stat_due == 1 && rpt_tc_valid && rpt_tc_gnt),
            "status record not written in the cycle after its arrival");
      if (hint_tc_valid && hint_tc_gnt) begin
        if (hint_expected.size() == 0) begin
          check(0, "hint write with no hint outstanding");
        end else begin
          check(same_write(hint_tc_req, hint_expected[0].req), $sformatf(
                "hint write %0d: slot %0d lanes %b",
                hint_written,
                hint_tc_req.slot,
                hint_tc_req.lane_we
                ));
          void'(hint_expected.pop_front());
        end
        hint_written++;
      end
      if (rpt_events.drop_crc) crc_seen++;
      if (hint_events.hint_reject) reject_seen++;
      other_events = rpt_events;
      other_events.drop_crc = 1'b0;
      check(other_events == '0, "intake raises DROP_CRC only");
      other_events = hint_events;
      other_events.hint_reject = 1'b0;
      check(other_events == '0, "hint port raises HINT_REJECT only");

      // Nothing from before the strobe may wait when the sequencer leaves drain, which it does not
      // do in a strobe cycle
      if (phase == PhDrain && !phase_start && !abandon && !(fs_strobe && init_done) &&
          hint_drained) begin
        drain_exits++;
        check(stat_expected.size() == 0 || stat_expected[0].epoch == epoch,
              "drain ended with an earlier frame's record unwritten");
        check(hint_expected.size() == 0 || hint_expected[0].epoch == epoch,
              "drain ended with an earlier frame's hint unwritten");
      end
    end
  end

  // Stimulus, driven after the falling edge
  task automatic random_status();
    status = status_t'(StatusW'({$urandom(), $urandom(), $urandom()}));
    status.alloc_id = ($urandom_range(1)) ? AllocW'($urandom_range(NumTcont * 3)) : status.alloc_id;
    status.crc_fail = ($urandom_range(99) < 15);
    status.bufocc = ($urandom_range(1)) ? BufOccW'($urandom_range(70000)) : status.bufocc;
  endtask

  task automatic traffic(input int unsigned cycles, input int unsigned stat_rate,
                         input int unsigned hint_rate, input bit hold_grants);
    int unsigned gap;
    gap = 3;
    for (int unsigned index = 0; index < cycles; index++) begin
      @(negedge clk);
      fs_strobe = 1'b0;
      if (gap == 0) begin
        fs_strobe = 1'b1;
        fs_frame = ($urandom_range(9) == 0) ? frame + 16'd3 : frame + 16'd1;
        gap = $urandom_range(60, 4);
      end else begin
        gap--;
      end
      st_valid = ($urandom_range(99) < stat_rate);
      if (st_valid) random_status();

      // A hint not yet taken keeps its payload
      if (!hint_valid || hint_taken) begin
        hint_valid = ($urandom_range(99) < hint_rate);
        hint = hint_t'(HintW'({$urandom(), $urandom()}));
        hint.alloc_id = AllocW'($urandom_range(NumTcont * 3));
      end

      withhold_hint = hold_grants && ($urandom_range(3) == 0);
    end
  endtask

  task automatic block_reset(input int unsigned delay);
    @(negedge clk);
    init_delay = delay;
    rst_n = 1'b0;
    st_valid = 1'b0;
    hint_valid = 1'b0;
    fs_strobe = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Release the held grants before waiting on the offered hint. A hint port whose queue is full
  // behind a held grant keeps hint_ready low, and the hint must stay offered until it is taken.
  task automatic flush();
    int unsigned waited;
    st_valid = 1'b0;
    withhold_hint = 1'b0;

    waited = 0;
    while (hint_valid && !hint_taken && waited < FlushCycles) begin
      @(negedge clk);
      waited++;
    end
    check(!hint_valid || hint_taken, "offered hint not taken once the grants were released");
    hint_valid = 1'b0;
    repeat (10) @(negedge clk);
    check(stat_expected.size() == 0 && hint_expected.size() == 0, "writes left outstanding");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    fs_strobe = 1'b0;
    fs_frame = 16'hfff0;
    st_valid = 1'b0;
    status = '0;
    hint_valid = 1'b0;
    hint = '0;
    withhold_hint = 1'b0;
    quiet_hints = 1'b0;
    hint_taken = 1'b0;
    init_delay = 20;
    epoch = 0;
    frame_now = 0;
    crc_expected = 0;
    crc_seen = 0;
    reject_expected = 0;
    reject_seen = 0;
    stat_written = 0;
    hint_written = 0;
    stat_in_strobe = 0;
    hint_in_strobe = 0;
    drain_exits = 0;
    stat_due = 0;
    stat_across_strobe = 0;
    hint_stalls = 0;

    // Demand update
    directed_demand_cases();
    for (int unsigned index = 0; index < DemandCases; index++) random_demand_case();
    for (int unsigned index = 0; index < HitCount; index++) begin
      check(hits[index] >= 20, $sformatf(
            "demand branch %s reached %0d times", hit_e'(index), hits[index]));
    end

    // Records and hints during init are ignored, then full traffic with held hint grants
    block_reset(20);
    traffic(TrafficCycles, 60, 50, 1'b1);
    flush();

    // One hint a cycle with no competition must never see hint_ready low
    block_reset(5);
    quiet_hints = 1'b1;
    traffic(QuietHintCycles, 0, 100, 1'b0);
    quiet_hints = 1'b0;
    flush();
    check(hint_stalls == 0, $sformatf("hint_ready low for %0d cycles", hint_stalls));

    // Records at one a cycle
    block_reset(5);
    traffic(TrafficCycles / 4, 100, 30, 1'b0);
    flush();

    check(crc_seen == crc_expected, $sformatf("DROP_CRC %0d, expected %0d", crc_seen, crc_expected
          ));
    check(reject_seen == reject_expected, $sformatf(
          "HINT_REJECT %0d, expected %0d", reject_seen, reject_expected));
    check(stat_in_strobe > 100 && hint_in_strobe > 100, "records and hints in strobe cycles");
    check(drain_exits > 1000, "drain phases ended");
    check(stat_across_strobe > 100, $sformatf(
          "%0d status writes of the previous frame in strobe cycles", stat_across_strobe));

    if (errors == 0) begin
      $display("rpt: %0d checks passed; %0d status and %0d hint writes, %0d drains", checks,
               stat_written, hint_written, drain_exits);
      $display("PASS");
    end else begin
      $error("rpt: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
