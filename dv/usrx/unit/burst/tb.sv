// Unit test of the burst receiver's descriptor queue, event matching and segmentation

module tb;
  import olv_usrx_pkg::*;

  localparam usrx_config_t Config = '{
      num_onu: 16,
      desc_depth: 10,
      burst_depth: 5,
      token_depth: 10,
      ploam_depth: 2,
      buf_depth: 128,
      ring_depth: 2,
      counter_w: 32
  };

  localparam int unsigned DescDepth = Config.desc_depth;
  localparam int unsigned BurstDepth = Config.burst_depth;
  localparam int unsigned TokenDepth = Config.token_depth;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned DescribeWait = 300;
  localparam int unsigned DrainWait = 20000;
  localparam int unsigned StormStarts = 30;
  localparam int unsigned StormPeriod = 7;

  logic               clk;
  logic               rst_n;
  logic               enable;
  logic               desc_valid;
  logic               desc_ready;
  usrx_desc_t         desc_in;
  usrx_phy_t          phy_in;
  logic               word_valid;
  usrx_word_t         word_out;
  logic               token_valid;
  logic               token_ready;
  usrx_token_t        token_out;
  logic               alloc_valid;
  logic               alloc_ready;
  usrx_desc_t         alloc_out;
  usrx_burst_events_t events;

  olv_usrx_burst #(
      .Config        (Config),
      .desc_t        (usrx_desc_t),
      .phy_t         (usrx_phy_t),
      .word_t        (usrx_word_t),
      .token_t       (usrx_token_t),
      .burst_events_t(usrx_burst_events_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (enable),
      .desc_valid (desc_valid),
      .desc_ready (desc_ready),
      .desc_in    (desc_in),
      .phy_in     (phy_in),
      .word_valid (word_valid),
      .word_out   (word_out),
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token_out  (token_out),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_out  (alloc_out),
      .events     (events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%0t: %s", $time, what);
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model, from the Descriptors and events and Receiving a burst sections

  typedef struct {
    logic [FrameW-1:0] frame;
    logic [TimeW-1:0]  start_time;
    bit                fec;
    int unsigned       data_words;
    int unsigned       count;
  } burst_t;

  typedef enum {
    RxIdle,
    RxReceive,
    RxDrop
  } rx_e;

  // Coverage of the scenarios, counted by the model
  typedef enum int unsigned {
    CovMatchedStart,
    CovCompleteFec,
    CovCompleteNoFec,
    CovSegmentsNoFec,
    CovCutByStart,
    CovCutByLost,
    CovCutAtBoundary,
    CovCutOpen,
    CovOverLong,
    CovMatchedLost,
    CovMissed,
    CovUndescribedEmpty,
    CovUndescribedOlder,
    CovUndescribedNewer,
    CovUndescribedOpen,
    CovSameCyclePush,
    CovIgnored,
    CovIgnoredInBurst,
    CovDescFull,
    CovSummaryFull,
    CovTokenFull,
    CovDropped,
    CovWrapHigh,
    CovWrapLow,
    CovHalfRange,
    CovResetMidBurst,
    CovEventAfterReset,
    CovExcessAfterReset,
    CovBackToBack,
    CovUndescribedSilent,
    CovUndescribedRetire,
    CovTooLong,
    CovTooLongEvent,
    CovExactDepth,
    CovCount
  } cov_e;

  int unsigned cov                [CovCount];

  burst_t      waiting            [       $];
  burst_t      open_burst;
  bit          open_valid;
  bit          open_drop;
  usrx_desc_t  held               [       $];
  bit          held_dropped       [       $];
  burst_t      dropped_last;
  bit          dropped_any;
  int unsigned model_long;
  int unsigned seen_long;
  usrx_token_t expected_tokens    [       $];
  usrx_word_t  expected_beats     [       $];
  usrx_word_t  line               [       $];
  int unsigned line_position;
  rx_e         rx_mode;
  bit          rx_fec;
  bit          rx_completed;
  bit          since_reset;
  int unsigned model_excess;
  int unsigned seen_excess;
  int unsigned model_undescribed;
  int unsigned seen_undescribed;
  int unsigned total_beats;
  int unsigned total_tokens;
  int unsigned total_pops;
  int unsigned cycles_since_reset;
  bit          event_last_cycle;
  int unsigned ready_stalls;
  int unsigned described_bursts;

  // Parser side: each token allows retiring its count, then popping its burst up to desc.last
  int          parser_work        [       $];
  bit          desc_taken;
  bit          alloc_hold;
  usrx_desc_t  alloc_last;
  bit          token_hold;
  usrx_token_t token_last;

  // Frame a is older than frame b when (b - a) mod 2^16 lies in 1..32767
  function automatic bit frame_older(input logic [FrameW-1:0] a, input logic [FrameW-1:0] b);
    int unsigned distance;
    distance = (int'(b) + 65536 - int'(a)) % 65536;
    return distance >= 1 && distance <= 32767;
  endfunction

  function automatic bit burst_older(input burst_t burst, input logic [FrameW-1:0] frame,
                                     input logic [TimeW-1:0] start_time);
    if (burst.frame == frame) return burst.start_time < start_time;
    return frame_older(burst.frame, frame);
  endfunction

  // Every line word of a burst with its flags: codewords of up to 54 data words, then 8 parity
  // words with FEC
  function automatic void build_line(input int unsigned data_words, input bit fec);
    int unsigned remaining;
    int unsigned chunk;
    usrx_word_t  word;
    line.delete();
    remaining = data_words;
    while (remaining > 0) begin
      chunk = (remaining > 54) ? 54 : remaining;
      for (int unsigned index = 0; index < chunk; index++) begin
        word          = '0;
        word.has_data = 1'b1;
        word.fec      = fec;
        word.cw_first = (index == 0);
        word.cw_last  = !fec && (index == chunk - 1);
        line.push_back(word);
      end
      if (fec) begin
        for (int unsigned index = 0; index < 8; index++) begin
          word          = '0;
          word.has_data = 1'b1;
          word.fec      = 1'b1;
          word.parity   = 1'b1;
          word.cw_last  = (index == 7);
          line.push_back(word);
        end
      end
      remaining -= chunk;
    end
    line[0].burst_first = 1'b1;
    line[line.size()-1].burst_last = 1'b1;
  endfunction

  function automatic int unsigned line_length(input int unsigned data_words, input bit fec);
    return fec ? data_words + 8 * ((data_words + 53) / 54) : data_words;
  endfunction

  function automatic void model_event(input bit start, input logic [FrameW-1:0] frame,
                                      input logic [TimeW-1:0] start_time);
    int unsigned missed;
    int unsigned retire;
    bit          matched;
    usrx_token_t token;
    usrx_word_t  marker;
    burst_t      burst;

    // Cut of the burst in progress
    if (rx_mode == RxReceive) begin
      marker            = '0;
      marker.fec        = rx_fec;
      marker.burst_last = 1'b1;
      marker.cut        = 1'b1;
      marker.cw_last    = !line[line_position].cw_first;
      expected_beats.push_back(marker);
      cov[start?CovCutByStart : CovCutByLost]++;
      cov[marker.cw_last?CovCutOpen : CovCutAtBoundary]++;
    end

    // Matching
    missed = 0;
    retire = 0;
    while (missed < waiting.size() && burst_older(
        waiting[missed], frame, start_time
    )) begin
      retire += waiting[missed].count;
      missed++;
    end
    matched = missed < waiting.size() && waiting[missed].frame == frame
              && waiting[missed].start_time == start_time;

    // Near half a frame range from the head
    if (waiting.size() > 0 && (int'(frame) - int'(waiting[0].frame) + 65536) % 65536 >= 32700
        && (int'(frame) - int'(waiting[0].frame) + 65536) % 65536 <= 32840) begin
      cov[CovHalfRange]++;
    end
    if (missed > 0) cov[CovMissed]++;
    if (!matched) begin
      model_undescribed++;
      if (waiting.size() == 0) cov[CovUndescribedEmpty]++;
      else if (missed == waiting.size()) cov[CovUndescribedNewer]++;
      else cov[CovUndescribedOlder]++;
      if (open_valid && open_burst.frame == frame && open_burst.start_time == start_time) begin
        cov[CovUndescribedOpen]++;
      end
      if ((dropped_any && dropped_last.frame == frame && dropped_last.start_time == start_time)
          || (open_drop && open_burst.frame == frame && open_burst.start_time == start_time)) begin
        cov[CovTooLongEvent]++;
      end
    end

    token            = '0;
    token.kind       = !matched ? TokenUndescribed : (start ? TokenReceived : TokenLost);
    token.retire     = RetireW'(retire);
    token.frame      = frame;
    token.start_time = start_time;
    // An undescribed event that retires nothing has no token
    if (matched || retire != 0) begin
      expected_tokens.push_back(token);
      if (!matched) cov[CovUndescribedRetire]++;
    end else begin
      cov[CovUndescribedSilent]++;
    end
    if (expected_tokens.size() >= TokenDepth) cov[CovTokenFull]++;

    burst = '{default: 0};
    if (matched) burst = waiting[missed];
    repeat (missed + (matched ? 1 : 0)) void'(waiting.pop_front());

    if (start && matched) begin
      build_line(burst.data_words, burst.fec);
      line_position = 0;
      rx_mode       = RxReceive;
      rx_fec        = burst.fec;
      rx_completed  = 1'b0;
      cov[CovMatchedStart]++;
    end else if (start) begin
      rx_mode = RxDrop;
    end else begin
      if (matched) cov[CovMatchedLost]++;
      rx_mode = RxIdle;
    end
    rx_completed = 1'b0;
    if (frame >= 16'hfff0) cov[CovWrapHigh]++;
    if (frame <= 16'h000f) cov[CovWrapLow]++;
  endfunction

  function automatic void model_word(input logic [WordW-1:0] data);
    usrx_word_t beat;
    case (rx_mode)
      RxReceive: begin
        beat      = line[line_position];
        beat.data = data;
        expected_beats.push_back(beat);
        line_position++;
        if (line_position == line.size()) begin
          rx_mode      = RxIdle;
          rx_completed = 1'b1;
          cov[rx_fec?CovCompleteFec : CovCompleteNoFec]++;
          if (!rx_fec && line.size() > 54) cov[CovSegmentsNoFec]++;
        end
      end
      RxIdle: begin
        model_excess++;
        if (rx_completed) cov[CovOverLong]++;
        if (!since_reset) cov[CovExcessAfterReset]++;
      end
      default: cov[CovDropped]++;
    endcase
  endfunction

  // A burst of more than desc_depth descriptors is dropped once its desc_depth-th is taken: the
  // held ones are retired by one token, and every later one by a token of its own
  function automatic void model_push(input usrx_desc_t desc, input bit event_now,
                                     input logic [FrameW-1:0] frame,
                                     input logic [TimeW-1:0] start_time);
    usrx_token_t token;
    held.push_back(desc);
    held_dropped.push_back(open_drop);
    if (!open_valid) begin
      open_burst.frame      = desc.frame;
      open_burst.start_time = desc.start_time;
      open_burst.fec        = desc.fec;
      open_burst.data_words = 2 + (desc.ploam ? 12 : 0);
      open_burst.count      = 0;
      open_valid            = 1'b1;
      open_drop             = 1'b0;
    end
    open_burst.data_words += desc.grant;
    open_burst.count++;

    token            = '0;
    token.kind       = TokenUndescribed;
    token.frame      = open_burst.frame;
    token.start_time = open_burst.start_time;
    if (open_drop) begin
      token.retire = RetireW'(1);
      expected_tokens.push_back(token);
    end else if (!desc.last && open_burst.count == DescDepth) begin
      // Every older burst must have been retired by now
      checks++;
      if (held.size() != DescDepth) begin
        errors++;
        $error("%0t: long burst: %0d descriptors held at its drop", $time, held.size());
      end
      open_drop    = 1'b1;
      token.retire = RetireW'(DescDepth);
      expected_tokens.push_back(token);
      foreach (held_dropped[index]) held_dropped[index] = 1'b1;
      model_long++;
      cov[CovTooLong]++;
    end

    if (desc.last) begin
      if (event_now && open_burst.frame == frame && open_burst.start_time == start_time) begin
        cov[CovSameCyclePush]++;
      end
      if (open_drop) begin
        dropped_last = open_burst;
        dropped_any  = 1'b1;
      end else begin
        if (open_burst.count == DescDepth) cov[CovExactDepth]++;
        waiting.push_back(open_burst);
      end
      open_valid = 1'b0;
      open_drop  = 1'b0;
      described_bursts++;
      if (waiting.size() == BurstDepth) cov[CovSummaryFull]++;
    end
  endfunction

  function automatic void model_clear();
    waiting.delete();
    held.delete();
    held_dropped.delete();
    expected_tokens.delete();
    expected_beats.delete();
    parser_work.delete();
    open_valid         = 1'b0;
    open_drop          = 1'b0;
    dropped_any        = 1'b0;
    model_long         = 0;
    seen_long          = 0;
    rx_mode            = RxIdle;
    rx_completed       = 1'b0;
    since_reset        = 1'b0;
    model_excess       = 0;
    seen_excess        = 0;
    model_undescribed  = 0;
    seen_undescribed   = 0;
    cycles_since_reset = 0;
    event_last_cycle   = 1'b0;
    alloc_hold         = 1'b0;
    token_hold         = 1'b0;
  endfunction

  function automatic bit same_beat(input usrx_word_t seen, input usrx_word_t expected);
    if (expected.has_data) return seen == expected;
    return seen.has_data == 1'b0 && seen.cw_first == expected.cw_first
           && seen.cw_last == expected.cw_last && seen.parity == expected.parity
           && seen.fec == expected.fec && seen.burst_first == expected.burst_first
           && seen.burst_last == expected.burst_last && seen.cut == expected.cut;
  endfunction

  bit in_reset_q;

  always @(posedge clk) begin
    bit          event_now;
    usrx_word_t  expected;
    usrx_token_t token;
    usrx_desc_t  desc;
    bit          dropped;

    desc_taken = 1'b0;
    if (!rst_n) begin
      check(!desc_ready && !word_valid && !token_valid && !alloc_valid && events == '0,
            "outputs quiet in reset");
      if (!in_reset_q) begin
        // Up to two cycles of input are in flight when the reset hits
        check(expected_beats.size() <= 3, $sformatf(
              "%0d beats missing at reset", expected_beats.size()));
        check(seen_excess <= model_excess && model_excess - seen_excess <= 2, $sformatf(
              "excess %0d counted, %0d expected at reset", seen_excess, model_excess));
      end
      model_clear();
      in_reset_q = 1'b1;
    end else begin
      in_reset_q = 1'b0;
      cycles_since_reset++;

      // desc_ready only with room in both queues, and high once the queues have had a cycle to
      // settle after an event
      check(!desc_ready || (held.size() < DescDepth && waiting.size() < BurstDepth),
            "desc_ready with a full queue");
      if (cycles_since_reset > 2 && !event_last_cycle && held.size() < DescDepth
          && waiting.size() < BurstDepth && !desc_ready) begin
        ready_stalls++;
      end
      if (desc_valid && !desc_ready && held.size() == DescDepth) cov[CovDescFull]++;

      // The event first, since it does not see a descriptor pushed in its own cycle
      event_now = (phy_in.start || phy_in.lost) && enable;
      if ((phy_in.start || phy_in.lost) && !enable) begin
        cov[CovIgnored]++;
        if (rx_mode == RxReceive) cov[CovIgnoredInBurst]++;
      end
      if (event_now) begin
        if (cycles_since_reset == 1) cov[CovEventAfterReset]++;
        if (event_last_cycle) cov[CovBackToBack]++;
        model_event(phy_in.start, phy_in.frame, phy_in.start_time);
        check(expected_tokens.size() <= TokenDepth, $sformatf(
              "model holds %0d tokens for a FIFO of %0d", expected_tokens.size(), TokenDepth));
      end
      if (phy_in.valid) model_word(phy_in.data);
      if (event_now && phy_in.start) since_reset = 1'b1;
      event_last_cycle = event_now;

      if (desc_valid && desc_ready) begin
        model_push(desc_in, event_now, phy_in.frame, phy_in.start_time);
        desc_taken = 1'b1;
      end

      // Descriptors popped by the parser
      if (alloc_hold) begin
        check(alloc_valid && alloc_out == alloc_last, "alloc_out held while not taken");
      end
      if (alloc_valid && alloc_ready) begin
        total_pops++;
        check(held.size() > 0, "descriptor popped that was never pushed");
        dropped = 1'b0;
        if (held.size() > 0) begin
          dropped = held_dropped.pop_front();
          desc = held.pop_front();
          check(alloc_out == desc, $sformatf(
                "descriptor %0d: alloc_id %h, expected %h",
                total_pops,
                alloc_out.alloc_id,
                desc.alloc_id
                ));
        end
        check(parser_work.size() > 0, "descriptor popped without a token");
        if (parser_work.size() > 0) begin
          if (parser_work[0] > 0) begin
            parser_work[0]--;
            if (parser_work[0] == 0) begin
              check(alloc_out.last || dropped, "retired descriptors end on a burst boundary");
              void'(parser_work.pop_front());
            end
          end else if (alloc_out.last) begin
            void'(parser_work.pop_front());
          end
        end
      end
      alloc_hold = alloc_valid && !alloc_ready;
      alloc_last = alloc_out;

      // Tokens
      if (token_hold) begin
        check(token_valid && token_out == token_last, "token_out held while not taken");
      end
      if (token_valid && token_ready) begin
        total_tokens++;
        check(expected_tokens.size() > 0, "token without an event");
        if (expected_tokens.size() > 0) begin
          token = expected_tokens.pop_front();
          check(token_out == token, $sformatf(
                "token %0d: kind %s retire %0d key %h/%h, expected %s retire %0d key %h/%h",
                total_tokens,
                token_out.kind.name(),
                token_out.retire,
                token_out.frame,
                token_out.start_time,
                token.kind.name(),
                token.retire,
                token.frame,
                token.start_time
                ));
        end
        if (token_out.retire != 0) parser_work.push_back(int'(token_out.retire));
        if (token_out.kind != TokenUndescribed) parser_work.push_back(0);
      end
      token_hold = token_valid && !token_ready;
      token_last = token_out;

      // Word beats
      if (word_valid) begin
        total_beats++;
        check(expected_beats.size() > 0, "word beat that the model does not expect");
        if (expected_beats.size() > 0) begin
          expected = expected_beats.pop_front();
          check(same_beat(word_out, expected), $sformatf(
                "beat %0d: %h, expected %h", total_beats, word_out, expected));
        end
      end

      if (events.excess) seen_excess++;
      if (events.undescribed) seen_undescribed++;
      if (events.long_burst) seen_long++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  typedef enum {
    FateFull,
    FateShort,
    FateBoundary,
    FateLong,
    FateLost,
    FateMissed,
    FateOpen,
    FateSameCycle,
    FateTooLong
  } fate_e;

  typedef struct {
    logic [FrameW-1:0] frame;
    logic [TimeW-1:0]  start_time;
    bit                fec;
    int unsigned       data_words;
    fate_e             fate;
    bit                older_first;
  } plan_t;

  plan_t                    plan            [$];
  usrx_desc_t               desc_plan       [$];
  int unsigned              desc_owner      [$];
  int unsigned              plan_base;
  bit                       released        [int unsigned];
  bit                       released_q      [int unsigned];
  bit                       desc_waiting;
  int unsigned              desc_rate;
  int unsigned              token_rate;
  int unsigned              alloc_rate;
  bit                       phy_abort;
  bit                       phy_in_words;
  bit                       phy_busy;
  bit                       phy_word_before;
  bit                       no_stray;

  logic        [FrameW-1:0] next_frame;
  logic        [ TimeW-1:0] next_time;

  // Keys rise strictly, and the frame steps every few bursts
  function automatic void add_burst(input fate_e fate, input int unsigned descriptors,
                                    input int unsigned grant_min, input int unsigned grant_max,
                                    input bit fec);
    plan_t       burst;
    usrx_desc_t  desc;
    bit          ploam;
    int unsigned index;

    if ($urandom_range(3) == 0) begin
      next_frame = next_frame + 1;
      next_time  = TimeW'($urandom_range(200));
    end else begin
      next_time = next_time + TimeW'($urandom_range(1, 300));
    end
    ploam             = ($urandom_range(2) == 0);
    burst.frame       = next_frame;
    burst.start_time  = next_time;
    burst.fec         = fec;
    burst.fate        = fate;
    burst.older_first = 1'b0;
    burst.data_words  = 2 + (ploam ? 12 : 0);
    index             = plan_base + plan.size();
    for (int unsigned number = 0; number < descriptors; number++) begin
      desc            = '0;
      desc.alloc_id   = AllocW'($urandom);
      desc.onu_id     = OnuIdW'($urandom);
      desc.grant      = GrantW'($urandom_range(grant_min, grant_max));
      desc.dbru       = 1'($urandom);
      // Fields that only the first descriptor's copy may carry
      desc.ploam      = (number == 0) ? ploam : 1'($urandom);
      desc.fec        = (number == 0) ? fec : 1'($urandom);
      desc.frame      = (number == 0) ? burst.frame : FrameW'($urandom);
      desc.start_time = (number == 0) ? burst.start_time : TimeW'($urandom);
      desc.last       = (number == descriptors - 1);
      burst.data_words += desc.grant;
      desc_plan.push_back(desc);
      desc_owner.push_back(index);
    end
    plan.push_back(burst);
  endfunction

  function automatic void add_random_burst(input bit allow_open);
    int unsigned roll;
    fate_e       fate;
    int unsigned descriptors;
    roll = $urandom_range(99);
    if (roll < 40) fate = FateFull;
    else if (roll < 50) fate = FateShort;
    else if (roll < 56) fate = FateBoundary;
    else if (roll < 64) fate = FateLong;
    else if (roll < 74) fate = FateLost;
    else if (roll < 84) fate = FateMissed;
    else if (roll < 90) fate = allow_open ? FateOpen : FateFull;
    else if (roll < 96) fate = allow_open ? FateSameCycle : FateFull;
    else fate = FateTooLong;
    descriptors = $urandom_range(1, 4);
    if (fate == FateOpen && descriptors < 2) descriptors = 2;
    if (fate == FateTooLong) descriptors = $urandom_range(DescDepth + 1, 3 * DescDepth);
    add_burst(fate, descriptors, 0, ($urandom_range(4) == 0) ? 160 : 40, $urandom_range(99) < 60);
  endfunction

  // Descriptor driver: holds the last descriptor of an open or same-cycle burst until released
  // in_reset_q also catches a reset whose edges fell on the negedges that this block sampled
  always @(negedge clk) begin
    if (!rst_n || in_reset_q) begin
      desc_valid   <= 1'b0;
      desc_waiting <= 1'b0;
    end else begin
      if (desc_taken) begin
        void'(desc_plan.pop_front());
        void'(desc_owner.pop_front());
      end
      if (desc_taken || !desc_valid) begin
        desc_valid   <= 1'b0;
        desc_waiting <= 1'b0;
        if (desc_plan.size() > 0) begin
          if (desc_plan[0].last && plan[desc_owner[0]-plan_base].fate inside {FateOpen, FateSameCycle}
              && !released_q.exists(
                  desc_owner[0]
              )) begin
            desc_waiting <= 1'b1;
          end else if ($urandom_range(99) < desc_rate || released_q.exists(desc_owner[0])) begin
            desc_valid <= 1'b1;
            desc_in    <= desc_plan[0];
          end
        end
      end
    end
  end

  always @(posedge clk) released_q = released;

  // Parser driver
  int unsigned stall_left;

  always @(negedge clk) begin
    if (stall_left > 0) stall_left--;
    else if (token_rate > 0 && $urandom_range(999) == 0) stall_left = $urandom_range(50, 300);
    token_ready <= rst_n && stall_left == 0 && $urandom_range(99) < token_rate;
    alloc_ready <= rst_n && parser_work.size() > 0 && $urandom_range(99) < alloc_rate;
  end

  // One PHY cycle; frame and StartTime carry noise when there is no event
  task automatic phy_step(input bit valid, input bit start, input bit lost,
                          input logic [FrameW-1:0] frame, input logic [TimeW-1:0] start_time);
    phy_in.valid      = valid;
    phy_in.data       = WordW'($urandom);
    phy_in.start      = start;
    phy_in.lost       = lost;
    phy_in.frame      = (start || lost) ? frame : FrameW'($urandom);
    phy_in.start_time = (start || lost) ? start_time : TimeW'($urandom);
    phy_word_before   = valid;
    @(negedge clk);
    // Idle unless the next step drives again
    phy_in.valid = 1'b0;
    phy_in.start = 1'b0;
    phy_in.lost  = 1'b0;
  endtask

  task automatic phy_idle(input int unsigned cycles);
    repeat (cycles) if (!phy_abort) phy_step(1'b0, 1'b0, 1'b0, '0, '0);
  endtask

  task automatic send_words(input int unsigned count);
    phy_in_words = 1'b1;
    for (int unsigned index = 0; index < count && !phy_abort; index++) begin
      if ($urandom_range(19) == 0) phy_idle($urandom_range(1, 3));
      phy_step(1'b1, 1'b0, 1'b0, '0, '0);
    end
    phy_in_words = 1'b0;
  endtask

  // An event with its gap; a start needs an idle cycle ahead of it
  task automatic send_event(input bit start, input logic [FrameW-1:0] frame,
                            input logic [TimeW-1:0] start_time, input int unsigned words);
    if (phy_abort) return;
    if (start && phy_word_before) phy_idle(1);
    phy_step(start, start, !start, frame, start_time);
    if (start) send_words(words - 1);
  endtask

  task automatic send_gap();
    if (no_stray || $urandom_range(3) != 0) begin
      phy_idle($urandom_range(0, 3));
    end else begin
      phy_idle($urandom_range(0, 2));
      send_words($urandom_range(1, 4));
    end
    no_stray = 1'b0;
  endtask

  task automatic send_undescribed();
    logic        [FrameW-1:0] frame;
    logic        [ TimeW-1:0] start_time;
    int unsigned              roll;
    roll = $urandom_range(4);
    if (roll == 0 && waiting.size() > 0) begin
      frame      = waiting[0].frame;
      start_time = waiting[0].start_time - 1;
    end else if (roll == 1) begin
      frame      = next_frame - FrameW'($urandom_range(1, 40));
      start_time = TimeW'($urandom);
    end else if (roll == 2) begin
      frame      = next_frame + 16'h8000;
      start_time = TimeW'($urandom);
    end else if (roll == 3) begin
      frame      = next_frame + 16'h7fff;
      start_time = TimeW'($urandom);
    end else begin
      frame      = next_frame + 16'h8001;
      start_time = TimeW'($urandom);
    end
    send_event($urandom_range(1) == 0, frame, start_time, $urandom_range(1, 20));
  endtask

  task automatic wait_described(input int unsigned index);
    int unsigned waited;
    waited = 0;
    while (described_bursts <= index - plan_base && waited < DescribeWait && !phy_abort) begin
      phy_idle(1);
      waited++;
    end
  endtask

  task automatic wait_holding(input int unsigned index);
    int unsigned waited;
    waited = 0;
    while (!(desc_waiting && desc_owner.size() > 0 && desc_owner[0] == index)
           && waited < DescribeWait && !phy_abort) begin
      phy_idle(1);
      waited++;
    end
  endtask

  task automatic drive_burst(input int unsigned index, input int unsigned undescribed_rate);
    plan_t       burst;
    int unsigned length;
    int unsigned words;
    int unsigned codewords;

    burst  = plan[index-plan_base];
    length = line_length(burst.data_words, burst.fec);
    if ($urandom_range(99) < undescribed_rate) begin
      send_gap();
      send_undescribed();
      no_stray = 1'b0;
    end
    if (burst.fate == FateMissed || phy_abort) return;

    if (burst.fate inside {FateOpen, FateSameCycle}) wait_holding(index);
    else wait_described(index);
    if (burst.older_first) begin
      send_gap();
      send_event(1'b0, burst.frame, burst.start_time - 1, 0);
    end
    // The held descriptor is offered one cycle after its release, together with the event
    if (burst.fate == FateSameCycle) begin
      released[index] = 1'b1;
      phy_idle(1);
    end else begin
      send_gap();
    end

    words = length;
    case (burst.fate)
      FateShort: words = $urandom_range(1, length - 1);
      FateLong:  words = length + $urandom_range(1, 12);
      FateBoundary: begin
        codewords = (burst.data_words + 53) / 54;
        if (codewords > 1) words = $urandom_range(1, codewords - 1) * (burst.fec ? 62 : 54);
        else words = burst.fec ? 54 : length - 1;
      end
      default:   ;
    endcase
    // A dropped burst's event is undescribed, whether a start or a lost one
    send_event(burst.fate != FateLost && !(burst.fate == FateTooLong && $urandom_range(2) == 0),
               burst.frame, burst.start_time, words);
    if (burst.fate == FateOpen) released[index] = 1'b1;
    if (burst.fate inside {FateShort, FateBoundary}) no_stray = 1'b1;
  endtask

  task automatic run_plan(input int unsigned from, input int unsigned undescribed_rate);
    phy_busy = 1'b1;
    for (int unsigned index = from; index < plan_base + plan.size() && !phy_abort; index++) begin
      drive_burst(index, undescribed_rate);
    end
    phy_busy = 1'b0;
  endtask

  // Every waiting burst is missed by an event newer than all of them, and every queue drains
  task automatic drain(input string what);
    int unsigned waited;
    enable = 1'b1;
    foreach (released[index]) released[index] = 1'b1;
    // Descriptors can wait behind full queues, which only an event frees
    waited = 0;
    while ((desc_plan.size() > 0 || desc_valid) && waited < DrainWait) begin
      foreach (plan[index]) released[plan_base+index] = 1'b1;
      phy_idle(1);
      waited++;
      if (waited % 100 == 0) send_event(1'b0, next_frame + 16'd100, '0, 0);
    end
    check(desc_plan.size() == 0, {what, ": descriptors left unpushed"});
    phy_idle(2);
    send_event(1'b0, next_frame + 16'd100, '0, 0);
    next_frame = next_frame + 16'd200;
    waited = 0;
    while ((expected_tokens.size() > 0 || expected_beats.size() > 0 || held.size() > 0
            || parser_work.size() > 0 || seen_excess != model_excess
            || seen_undescribed != model_undescribed || seen_long != model_long)
           && waited < DrainWait) begin
      phy_idle(1);
      waited++;
    end
    check(expected_tokens.size() == 0, $sformatf(
          "%s: %0d tokens never came", what, expected_tokens.size()));
    check(expected_beats.size() == 0, $sformatf(
          "%s: %0d beats never came", what, expected_beats.size()));
    check(held.size() == 0 && parser_work.size() == 0, $sformatf(
          "%s: %0d descriptors never popped", what, held.size()));
    check(seen_excess == model_excess, $sformatf(
          "%s: %0d excess words counted, %0d expected", what, seen_excess, model_excess));
    check(seen_undescribed == model_undescribed, $sformatf(
          "%s: %0d undescribed events counted, %0d expected",
          what,
          seen_undescribed,
          model_undescribed
          ));
    check(seen_long == model_long, $sformatf(
          "%s: %0d long bursts counted, %0d expected", what, seen_long, model_long));
    check(!token_valid && !alloc_valid, {what, ": queues empty"});
  endtask

  // The PHY process left running unwinds within a cycle once aborted
  task automatic block_reset(input int unsigned cycles);
    phy_abort = 1'b1;
    rst_n     = 1'b0;
    repeat (cycles) phy_step(1'($urandom), 1'b0, 1'b0, '0, '0);
    while (phy_busy) phy_step(1'($urandom), 1'b0, 1'b0, '0, '0);
    plan.delete();
    desc_plan.delete();
    desc_owner.delete();
    released.delete();
    plan_base        = plan_base + 1000;
    described_bursts = 0;
    rst_n            = 1'b1;
    phy_abort        = 1'b0;
    phy_word_before  = 1'b0;
    no_stray         = 1'b0;
  endtask

  task automatic require(input cov_e bin, input int unsigned least);
    check(cov[bin] >= least, $sformatf("scenario %s reached %0d times", bin.name(), cov[bin]));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  // One burst of each kind in turn
  task automatic test_basic();
    int unsigned first;
    desc_rate  = 80;
    token_rate = 90;
    alloc_rate = 80;
    // Words before the first start, then events on an empty queue
    send_words(3);
    send_event(1'b1, 16'h0010, 16'h0005, 6);
    send_event(1'b0, 16'h0010, 16'h0006, 0);
    next_frame = 16'h0020;
    first = plan_base + plan.size();
    add_burst(FateFull, 3, 0, 40, 1'b1);
    add_burst(FateFull, 4, 40, 160, 1'b0);
    add_burst(FateFull, 4, 0, 60, 1'b1);
    add_burst(FateLong, 1, 0, 30, 1'b1);
    add_burst(FateShort, 2, 0, 40, 1'b1);
    add_burst(FateFull, 1, 0, 20, 1'b0);
    add_burst(FateBoundary, 3, 40, 100, 1'b1);
    add_burst(FateLost, 2, 0, 20, 1'b1);
    add_burst(FateMissed, 2, 0, 20, 1'b0);
    add_burst(FateBoundary, 3, 40, 100, 1'b0);
    add_burst(FateShort, 2, 0, 60, 1'b0);
    add_burst(FateLost, 1, 0, 20, 1'b0);
    add_burst(FateOpen, 3, 0, 20, 1'b1);
    add_burst(FateFull, 2, 0, 20, 1'b1);
    plan[plan.size()-1].older_first = 1'b1;
    add_burst(FateSameCycle, 2, 0, 20, 1'b0);
    add_burst(FateMissed, 1, 0, 20, 1'b1);
    add_burst(FateFull, 2, 0, 30, 1'b0);
    add_burst(FateTooLong, DescDepth + 3, 0, 20, 1'b1);
    add_burst(FateFull, 2, 0, 30, 1'b1);
    add_burst(FateMissed, 2, 0, 30, 1'b1);
    run_plan(first, 0);
    drain("basic");
    undescribed_storm();
    drain("basic, undescribed storm");
    foreach (cov[bin]) begin
      if (!(bin inside {CovIgnored, CovIgnoredInBurst, CovDescFull, CovSummaryFull, CovTokenFull,
                        CovWrapHigh, CovWrapLow, CovResetMidBurst, CovHalfRange, CovBackToBack,
                        CovEventAfterReset})) begin
        require(cov_e'(bin), 1);
      end
    end
  endtask

  task automatic random_phase(input int unsigned bursts, input int unsigned undescribed_rate);
    int unsigned first;
    first = plan_base + plan.size();
    for (int unsigned index = 0; index < bursts; index++) add_random_burst(1'b1);
    run_plan(first, undescribed_rate);
  endtask

  // A stalled parser with one token for every held descriptor, then events that retire nothing.
  // Starts from drained queues, so that no descriptor is held without a token.
  task automatic token_storm();
    int unsigned first;
    int unsigned rate;
    int unsigned sent;
    int unsigned seen_before;
    logic [FrameW-1:0] frame;

    check(held.size() == 0 && waiting.size() == 0, "token storm starts from empty queues");
    rate       = token_rate;
    token_rate = 0;
    first      = plan_base + plan.size();
    for (int unsigned index = 0; index < TokenDepth; index++) begin
      add_burst($urandom_range(1) ? FateFull : FateLost, 1, 0, 20, 1'($urandom));
    end
    run_plan(first, 0);
    check(expected_tokens.size() == TokenDepth && held.size() == DescDepth, $sformatf(
          "token storm: %0d tokens and %0d descriptors held", expected_tokens.size(), held.size()));

    seen_before = seen_undescribed;
    sent = $urandom_range(3, 12);
    for (int unsigned index = 0; index < sent; index++) begin
      send_gap();
      frame = next_frame - FrameW'($urandom_range(1, 40));
      send_event(1'($urandom), frame, '0, $urandom_range(1, 6));
    end
    phy_idle($urandom_range(5, 50));
    check(seen_undescribed - seen_before == sent && expected_tokens.size() == TokenDepth, $sformatf(
          "token storm: %0d of %0d undescribed events counted, %0d tokens",
          seen_undescribed - seen_before,
          sent,
          expected_tokens.size()
          ));
    token_rate = rate;
  endtask

  // One start every StormPeriod cycles, a single word and then idle
  task automatic storm_start(input logic [FrameW-1:0] frame);
    phy_idle(StormPeriod - 1);
    phy_step(1'b1, 1'b1, 1'b0, frame, TimeW'($urandom));
  endtask

  // The descriptor FIFO full with one burst, a long allocation and the rest zero-grant, while the
  // parser is stalled and undescribed starts come every StormPeriod cycles, first with keys older
  // than the burst and then, after its own start, with newer ones. Only the burst has a token.
  task automatic undescribed_storm();
    int unsigned first;
    int unsigned token_saved;
    int unsigned alloc_saved;
    int unsigned long_grant;
    int unsigned seen_before;
    int unsigned model_before;
    int unsigned counted;
    int unsigned modelled;
    plan_t       burst;

    check(held.size() == 0 && waiting.size() == 0 && seen_undescribed == model_undescribed,
          "undescribed storm starts from drained queues");
    token_saved = token_rate;
    alloc_saved = alloc_rate;
    token_rate = 0;
    alloc_rate = 0;

    first = plan_base + plan.size();
    add_burst(FateFull, DescDepth, 0, 0, 1'($urandom));
    long_grant = $urandom_range(120, 240);
    desc_plan[desc_plan.size()-DescDepth].grant = GrantW'(long_grant);
    plan[first-plan_base].data_words += long_grant;
    burst = plan[first-plan_base];
    wait_described(first);
    check(held.size() == DescDepth && waiting.size() == 1, $sformatf(
          "undescribed storm: %0d descriptors held in %0d bursts", held.size(), waiting.size()));

    seen_before  = seen_undescribed;
    model_before = model_undescribed;
    for (int unsigned index = 0; index < StormStarts / 2; index++) begin
      storm_start(burst.frame - FrameW'(1 + index));
    end
    phy_idle(StormPeriod - 1);
    run_plan(first, 0);
    for (int unsigned index = StormStarts / 2; index < StormStarts; index++) begin
      storm_start(burst.frame + FrameW'(1 + index));
    end
    phy_idle(4);

    counted  = seen_undescribed - seen_before;
    modelled = model_undescribed - model_before;
    check(counted == StormStarts && modelled == StormStarts, $sformatf(
          "undescribed storm: %0d counted and %0d modelled of %0d starts",
          counted,
          modelled,
          StormStarts
          ));
    check(expected_tokens.size() == 1 && held.size() == DescDepth && !desc_ready, $sformatf(
          "undescribed storm: %0d tokens, %0d descriptors", expected_tokens.size(), held.size()));

    token_rate = token_saved;
    alloc_rate = alloc_saved;
  endtask

  // A start while enable is low belongs to the burst in progress
  task automatic ignored_in_burst();
    int unsigned first;
    int unsigned length;
    first = plan_base + plan.size();
    add_burst(FateFull, 2, 20, 60, 1'b1);
    add_burst(FateFull, 1, 0, 40, 1'b0);
    wait_described(first + 1);
    length = line_length(plan[first-plan_base].data_words, 1'b1);
    send_event(1'b1, plan[first-plan_base].frame, plan[first-plan_base].start_time, length / 2);
    enable = 1'b0;
    send_event(1'b1, plan[first+1-plan_base].frame, plan[first+1-plan_base].start_time, length);
    enable = 1'b1;
    phy_idle(3);
  endtask

  // Random traffic, with stretches of disabled events and of slow parsers
  task automatic test_random();
    desc_rate  = 70;
    token_rate = 85;
    alloc_rate = 70;
    random_phase(150, 10);
    drain("random, phase 1");
    token_rate = 30;
    alloc_rate = 30;
    desc_rate  = 95;
    random_phase(150, 5);
    drain("random, phase 2");
    token_rate = 90;
    alloc_rate = 90;
    phy_busy   = 1'b1;
    fork
      random_phase(200, 10);
      begin
        while (phy_busy || plan.size() == 0) begin
          repeat ($urandom_range(200, 800)) @(negedge clk);
          enable = 1'b0;
          repeat ($urandom_range(20, 200)) @(negedge clk);
          enable = 1'b1;
        end
      end
    join
    drain("random, phase 3");
    for (int unsigned round = 0; round < 3; round++) begin
      ignored_in_burst();
      drain($sformatf("random, phase 4, round %0d, ignored start", round));
      token_storm();
      random_phase(10, 10);
      drain($sformatf("random, phase 4, round %0d", round));
      undescribed_storm();
      drain($sformatf("random, phase 4, round %0d, undescribed storm", round));
    end
    foreach (cov[bin]) begin
      if (!(bin inside {CovWrapHigh, CovWrapLow, CovResetMidBurst, CovEventAfterReset,
                        CovExcessAfterReset})) begin
        require(cov_e'(bin), 1);
      end
    end
  endtask

  // Frames across 0xFFFF to 0x0000, with events half a range away
  task automatic test_wrap();
    desc_rate  = 80;
    token_rate = 85;
    alloc_rate = 75;
    next_frame = 16'hfff4;
    random_phase(200, 25);
    drain("wrap, phase 1");
    next_frame = 16'h7ff8;
    random_phase(100, 25);
    drain("wrap, phase 2");
    require(CovWrapHigh, 10);
    require(CovWrapLow, 10);
    require(CovHalfRange, 3);
    require(CovMissed, 5);
    require(CovUndescribedOlder, 3);
    require(CovUndescribedNewer, 1);
  endtask

  // Resets in mid-burst, each followed by an event in the first cycle after it
  task automatic test_reset();
    desc_rate  = 80;
    token_rate = 85;
    alloc_rate = 75;
    for (int unsigned round = 0; round < 6; round++) begin
      fork
        random_phase(40, 10);
        begin
          repeat ($urandom_range(300, 2000)) @(negedge clk);
          while (!phy_in_words) @(negedge clk);
        end
      join_any
      if (phy_in_words) cov[CovResetMidBurst]++;
      block_reset($urandom_range(1, 4));
      if (round % 2 == 0) begin
        // Straight into an event, with no descriptor pushed yet
        send_event(1'($urandom), next_frame, next_time, $urandom_range(1, 10));
      end else begin
        // Words before the first start are excess
        send_words($urandom_range(1, 10));
        send_event(1'b1, next_frame, next_time, $urandom_range(1, 10));
      end
      random_phase(20, 10);
      drain($sformatf("reset, round %0d", round));
    end
    require(CovResetMidBurst, 4);
    require(CovEventAfterReset, 3);
    require(CovExcessAfterReset, 3);
    require(CovMatchedStart, 20);
  endtask

  // Bursts of more than desc_depth descriptors among ordinary ones: the first round is four
  // queues long with GrantSizes of 0 to 2 and six bursts behind it. The bursts around a dropped
  // one must be received as usual.
  task automatic test_long();
    int unsigned first;
    int unsigned matched_before;
    int unsigned waited;
    int unsigned token_saved;
    desc_rate  = 90;
    token_rate = 90;
    alloc_rate = 80;
    for (int unsigned round = 0; round < 8; round++) begin
      first = plan_base + plan.size();
      matched_before = cov[CovMatchedStart];
      add_burst(FateFull, $urandom_range(1, 3), 0, 40, 1'($urandom));
      case (round)
        0: add_burst(FateTooLong, 4 * DescDepth, 0, 2, 1'b0);
        1: add_burst(FateTooLong, DescDepth + 1, 0, 40, 1'b1);
        2: add_burst(FateFull, DescDepth, 0, 20, 1'b1);
        default: add_burst(FateTooLong, $urandom_range(DescDepth + 1, 5 * DescDepth), 0, 60,
                           1'($urandom));
      endcase
      for (int unsigned index = 0; index < 6; index++) begin
        add_burst(FateFull, $urandom_range(1, 3), 0, 40, 1'($urandom));
      end
      run_plan(first, 0);
      drain($sformatf("long, round %0d", round));
      check(cov[CovMatchedStart] - matched_before == ((round == 2) ? 8 : 7), $sformatf(
            "long, round %0d: %0d bursts received", round, cov[CovMatchedStart] - matched_before));
    end

    // The parser stalled: the queue holds desc_depth descriptors of the burst with one token for
    // them, and desc_ready stays low until the parser retires some
    token_saved = token_rate;
    token_rate  = 0;
    first       = plan_base + plan.size();
    add_burst(FateTooLong, DescDepth + 5, 0, 20, 1'b1);
    add_burst(FateFull, 2, 0, 40, 1'b1);
    waited = 0;
    while (held.size() < DescDepth && waited < DescribeWait) begin
      phy_idle(1);
      waited++;
    end
    phy_idle(50);
    check(held.size() == DescDepth && expected_tokens.size() == 1 && !desc_ready, $sformatf(
          "long, stalled: %0d descriptors and %0d tokens held, desc_ready %b",
          held.size(),
          expected_tokens.size(),
          desc_ready
          ));
    token_rate = token_saved;
    run_plan(first, 0);
    drain("long, stalled");

    // Mixed with the random traffic
    random_phase(100, 10);
    drain("long, random");

    require(CovTooLong, 9);
    require(CovTooLongEvent, 5);
    require(CovExactDepth, 1);
    require(CovDescFull, 1);
  endtask

  string test_name;

  initial begin
    errors           = 0;
    checks           = 0;
    cycle            = 0;
    rst_n            = 1'b0;
    enable           = 1'b1;
    phy_in           = '0;
    desc_in          = '0;
    desc_valid       = 1'b0;
    token_ready      = 1'b0;
    alloc_ready      = 1'b0;
    stall_left       = 0;
    plan_base        = 0;
    next_frame       = FrameW'($urandom);
    next_time        = 16'd0;
    phy_abort        = 1'b0;
    phy_in_words     = 1'b0;
    phy_busy         = 1'b0;
    phy_word_before  = 1'b0;
    no_stray         = 1'b0;
    in_reset_q       = 1'b0;
    total_beats      = 0;
    total_tokens     = 0;
    total_pops       = 0;
    ready_stalls     = 0;
    described_bursts = 0;
    foreach (cov[bin]) cov[bin] = 0;
    model_clear();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";

    @(negedge clk);
    phy_idle(4);
    rst_n = 1'b1;

    case (test_name)
      "basic":  test_basic();
      "random": test_random();
      "wrap":   test_wrap();
      "reset":  test_reset();
      "long":   test_long();
      default:  check(1'b0, {"unknown test ", test_name});
    endcase

    check(ready_stalls == 0, $sformatf("desc_ready low with room for %0d cycles", ready_stalls));
    check(total_beats > 0 && total_tokens > 0 && total_pops > 0, "traffic reached every output");

    $display("burst %s: %0d beats, %0d tokens, %0d descriptors, %0d cycles", test_name,
             total_beats, total_tokens, total_pops, cycle);
    foreach (cov[bin]) begin
      automatic cov_e name = cov_e'(bin);
      $display("  %s %0d", name.name(), cov[bin]);
    end
    if (errors == 0) begin
      $display("burst %s: %0d checks passed", test_name, checks);
      $display("PASS");
    end else begin
      $error("burst %s: %0d of %0d checks failed", test_name, errors, checks);
    end
    $finish;
  end

endmodule
