// Unit test of the XGEM delineation, status records and burst reports
//
// Allocations are laid out from frame plans with our own HEC encoder, then damaged, cut and
// driven as beats. A model of the Delineation and XGEM port sections predicts every frame beat,
// record, report and event count from the words that were actually driven.

module tb;
  import olv_usrx_pkg::*;

  localparam int unsigned RemW = 12;
  localparam logic [RemW:0] Generator = 13'h1539;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned PliMax = (1 << PliW) - 1;

  typedef logic [XgemHeaderW-1:0] header_t;

  typedef struct {
    logic [WordW-1:0] data;
    bit               err;
  } word_t;

  typedef struct {
    int unsigned pli;
    bit          idle;
    bit          overrun;
    int unsigned flips;
  } frame_plan_t;

  typedef struct {
    usrx_beat_t  beat;
    int unsigned gap;
  } drive_t;

  int unsigned errors;
  int unsigned checks;
  string       test_name;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%0t: %s", $time, what);
    end
  endtask

  // HEC reference
  function automatic logic [RemW-1:0] remainder(input header_t poly);
    header_t value;
    value = poly;
    for (int degree = XgemHeaderW - 2; degree >= int'(RemW); degree--) begin
      if (value[degree]) value ^= header_t'(Generator) << (degree - int'(RemW));
    end
    return value[RemW-1:0];
  endfunction

  function automatic header_t encode(input logic [XgemHeaderW-HecW-1:0] fields);
    header_t header;
    header = {fields, {HecW{1'b0}}};
    header[RemW:1] = remainder(header >> 1);
    header[0] = ^header;
    return header;
  endfunction

  function automatic logic [RemW:0] syndrome(input header_t received);
    return {remainder(received >> 1), ^received};
  endfunction

  header_t correction[logic [RemW:0]];

  task automatic build_table();
    header_t pattern;
    for (int first = -1; first < int'(XgemHeaderW); first++) begin
      for (int second = first + 1; second < int'(XgemHeaderW); second++) begin
        pattern = '0;
        if (first >= 0) pattern[first] = 1'b1;
        pattern[second] = 1'b1;
        correction[syndrome(pattern)] = pattern;
      end
    end
    correction[syndrome('0)] = '0;
    check(correction.num() == 1 + XgemHeaderW + XgemHeaderW * (XgemHeaderW - 1) / 2,
          "HEC syndrome table without collisions");
  endtask

  function automatic header_t random_pattern(input int unsigned weight);
    header_t pattern;
    pattern = '0;
    while ($countones(pattern) < weight) pattern[$urandom_range(XgemHeaderW-1, 0)] = 1'b1;
    return pattern;
  endfunction

  // Device under test
  logic                          clk;
  logic                          rst_n;
  logic              [PortW-1:0] idle_port;
  logic                          beat_valid;
  usrx_beat_t                    beat_in;
  logic                          frame_valid;
  usrx_frame_t                   frame_out;
  logic                          status_valid;
  usrx_status_t                  status_out;
  logic                          report_valid;
  usrx_report_t                  report_out;
  usrx_xgem_events_t             events;

  olv_usrx_xgem u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .idle_port   (idle_port),
      .beat_valid  (beat_valid),
      .beat_in     (beat_in),
      .frame_valid (frame_valid),
      .frame_out   (frame_out),
      .status_valid(status_valid),
      .status_out  (status_out),
      .report_valid(report_valid),
      .report_out  (report_out),
      .events      (events)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Expected outputs and what was seen
  drive_t       stimulus           [$];
  usrx_frame_t  expected_frames    [$];
  usrx_status_t expected_status    [$];
  usrx_report_t expected_reports   [$];

  int unsigned  expect_corrected;
  int unsigned  expect_failed;
  int unsigned  expect_losses;
  int unsigned  seen_corrected;
  int unsigned  seen_failed;
  int unsigned  seen_losses;
  int unsigned  burst_failures;

  // Scenario tallies
  int unsigned  count_frames;
  int unsigned  count_idle;
  int unsigned  count_empty_frames;
  int unsigned  count_overruns;
  int unsigned  count_fixed;
  int unsigned  count_failed;
  int unsigned  count_short_tail;
  int unsigned  count_cut_open;
  int unsigned  count_damaged;
  int unsigned  count_empty_allocs;

  // Frame plans
  function automatic int unsigned random_pli(input int unsigned room);
    int unsigned pick;
    int unsigned limit;
    limit = (room * 4 > PliMax) ? PliMax : room * 4;
    pick  = $urandom_range(99, 0);
    if (pick < 10) return 0;
    if (pick < 50) return $urandom_range(40, 1) % (limit + 1);
    if (pick < 90) return $urandom_range(400, 41) % (limit + 1);
    return (limit >= 3) ? limit - $urandom_range(3, 0) : limit;
  endfunction

  function automatic int unsigned random_flips();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 86) return 0;
    if (pick < 91) return 1;
    if (pick < 95) return 2;
    if (pick < 98) return 3;
    return $urandom_range(9, 4);
  endfunction

  function automatic logic [PortW-1:0] busy_port();
    logic [PortW-1:0] port;
    do port = PortW'($urandom); while (port == idle_port);
    return port;
  endfunction

  // Lays the planned frames into an allocation of `length` payload words. A frame that would
  // not fit is shrunk unless it is meant to overrun, and the tail is left as it falls.
  function automatic void lay_out(input int unsigned length, input frame_plan_t plan[$],
                                  input int unsigned err_percent, ref word_t words[$]);
    int unsigned position;
    int unsigned room;
    int unsigned pli;
    int unsigned payload;
    header_t     header;

    words = {};
    position = 0;
    foreach (plan[index]) begin
      if (length - position < 2) break;
      room = length - position - 2;
      pli  = plan[index].pli;
      if (plan[index].overrun && room * 4 < PliMax) begin
        pli = $urandom_range(PliMax < room * 4 + 40 ? PliMax : room * 4 + 40, room * 4 + 1);
      end else if ((pli + 3) / 4 > room) begin
        pli = room * 4;
      end
      header = encode(
          {
            PliW'(pli),
            KeyW'($urandom),
            plan[index].idle ? idle_port : busy_port(),
            OptionsW'($urandom),
            1'($urandom)
          }
      );
      header ^= random_pattern(plan[index].flips);
      words.push_back('{header[63:32], $urandom_range(99, 0) < err_percent});
      words.push_back('{header[31:0], $urandom_range(99, 0) < err_percent});
      payload = (pli + 3) / 4;
      if (payload > room) payload = room;
      repeat (payload) words.push_back('{$urandom, $urandom_range(99, 0) < err_percent});
      position += 2 + payload;
    end
    while (words.size() < length) words.push_back('{$urandom, $urandom_range(99, 0) < err_percent});
  endfunction

  function automatic void random_plan(input int unsigned length, input int unsigned idle_percent,
                                      input int unsigned overrun_percent, ref frame_plan_t plan[$]);
    int unsigned position;
    int unsigned room;
    frame_plan_t frame;
    plan = {};
    position = 0;
    while (length >= position + 2) begin
      room          = length - position - 2;
      frame.pli     = random_pli(room);
      frame.idle    = $urandom_range(99, 0) < idle_percent;
      frame.overrun = $urandom_range(99, 0) < overrun_percent;
      frame.flips   = random_flips();
      plan.push_back(frame);
      position += 2 + (frame.pli + 3) / 4;
      if (frame.overrun) break;
    end
  endfunction

  // Model of one allocation from the words driven. `length` is the planned payload length and
  // `words` what arrived before the allocation ended (fewer when it was cut).
  function automatic int unsigned model_alloc(input int unsigned length, input word_t words[$],
                                              input logic [AllocW-1:0] alloc_id,
                                              input logic [OnuIdW-1:0] onu_id);
    int unsigned          position;
    int unsigned          received;
    int unsigned          counted;
    int unsigned          payload;
    int unsigned          arrived;
    header_t              header;
    header_t              decoded;
    logic        [RemW:0] key;
    bit                   damaged;
    usrx_frame_t          beat;

    position = 0;
    counted  = 0;
    received = words.size();
    while (position < received) begin
      if (length - position < 2) begin
        count_short_tail++;
        break;
      end
      if (position + 1 >= received) break;

      header = {words[position].data, words[position+1].data};
      key = syndrome(header);
      if (!correction.exists(key)) begin
        expect_failed++;
        expect_losses++;
        burst_failures++;
        count_failed++;
        break;
      end
      decoded = header ^ correction[key];
      if (decoded != header) begin
        expect_corrected++;
        count_fixed++;
      end

      beat           = '0;
      beat.pli       = decoded[63:50];
      beat.key_index = decoded[49:48];
      beat.port_id   = decoded[47:32];
      beat.options   = decoded[31:14];
      beat.lf        = decoded[13];
      beat.alloc_id  = alloc_id;
      beat.onu_id    = onu_id;
      payload        = (int'(beat.pli) + 3) / 4;

      if (2 + payload > length - position) begin
        expect_losses++;
        count_overruns++;
        break;
      end

      arrived = (received - position - 2 < payload) ? received - position - 2 : payload;
      damaged = words[position].err || words[position+1].err;

      if (beat.port_id == idle_port) begin
        count_idle++;
      end else begin
        count_frames++;
        counted += 2 + arrived;
        if (payload == 0) begin
          count_empty_frames++;
          beat.sof = 1'b1;
          beat.eof = 1'b1;
          beat.err = damaged;
          expected_frames.push_back(beat);
        end
        for (int unsigned index = 0; index < arrived; index++) begin
          damaged = damaged || words[position+2+index].err;
          beat.data = words[position+2+index].data;
          beat.sof = index == 0;
          beat.eof = index == payload - 1;
          beat.bytes = (beat.eof && beat.pli % 4 != 0) ? ByteCountW'(beat.pli % 4) : 3'd4;
          beat.err = beat.eof && damaged;
          expected_frames.push_back(beat);
        end
        if (arrived < payload) begin
          count_cut_open++;
          beat.data  = '0;
          beat.sof   = arrived == 0;
          beat.eof   = 1'b1;
          beat.bytes = '0;
          beat.err   = 1'b1;
          expected_frames.push_back(beat);
        end
        if (damaged) count_damaged++;
      end
      position += 2 + payload;
    end
    return counted;
  endfunction

  // Beat builders
  function automatic usrx_beat_t noise_beat();
    usrx_beat_t beat;
    beat = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    beat.payload = 1'b0;
    beat.alloc_first = 1'b0;
    beat.alloc_last = 1'b0;
    beat.burst_last = 1'b0;
    return beat;
  endfunction

  // Between beats every field is random, the flags included, since nothing may be read there
  function automatic usrx_beat_t idle_beat();
    usrx_beat_t beat;
    beat = noise_beat();
    beat.payload = 1'($urandom);
    beat.alloc_first = 1'($urandom);
    beat.alloc_last = 1'($urandom);
    beat.burst_last = 1'($urandom);
    return beat;
  endfunction

  function automatic int unsigned random_gap(input int unsigned busy_percent);
    return ($urandom_range(99, 0) < busy_percent) ? 0 : $urandom_range(3, 1);
  endfunction

  // One allocation: `cut` ends it after `received` words with a beat of its own
  task automatic send_alloc(input int unsigned length, input frame_plan_t plan[$],
                            input int unsigned err_percent, input bit cut,
                            input int unsigned received, input bit burst_end,
                            input int unsigned busy_percent);
    word_t                     words    [$];
    usrx_beat_t                beat;
    usrx_status_t              record;
    usrx_report_t              report;
    logic         [AllocW-1:0] alloc_id;
    logic         [OnuIdW-1:0] onu_id;
    int unsigned               counted;

    alloc_id = AllocW'($urandom);
    onu_id   = OnuIdW'($urandom);
    lay_out(length, plan, err_percent, words);
    if (cut) words = words[0:received-1];
    if (length == 0 || (cut && received == 0)) count_empty_allocs++;

    record = {$urandom, $urandom, $urandom};
    record.alloc_id = alloc_id;
    record.words = '0;
    report = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    report.hec_failures = '0;

    counted = model_alloc(length, words, alloc_id, onu_id);

    foreach (words[index]) begin
      beat = noise_beat();
      beat.data = words[index].data;
      beat.err = words[index].err;
      beat.payload = 1'b1;
      beat.alloc_id = alloc_id;
      beat.onu_id = onu_id;
      beat.alloc_first = index == 0;
      if (index == 0) beat.alloc_words = GrantW'(length);
      if (!cut && index == words.size() - 1) begin
        beat.alloc_last = 1'b1;
        beat.record = record;
        if (burst_end) begin
          beat.burst_last = 1'b1;
          beat.report = report;
        end
      end
      stimulus.push_back('{beat, random_gap(busy_percent)});
    end

    if (cut || words.size() == 0) begin
      beat = noise_beat();
      beat.alloc_id = alloc_id;
      beat.onu_id = onu_id;
      beat.alloc_last = 1'b1;
      beat.record = record;
      if (burst_end) begin
        beat.burst_last = 1'b1;
        beat.report = report;
      end
      stimulus.push_back('{beat, random_gap(busy_percent)});
    end

    record.words = RxWordsW'(counted);
    expected_status.push_back(record);
    if (burst_end) begin
      report.hec_failures = CountW'(burst_failures);
      burst_failures = 0;
      expected_reports.push_back(report);
    end
  endtask

  task automatic send_report_beat(input int unsigned busy_percent);
    usrx_beat_t   beat;
    usrx_report_t report;
    report = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    report.hec_failures = '0;
    beat = noise_beat();
    beat.burst_last = 1'b1;
    beat.report = report;
    stimulus.push_back('{beat, random_gap(busy_percent)});
    report.hec_failures = CountW'(burst_failures);
    burst_failures = 0;
    expected_reports.push_back(report);
  endtask

  // A burst of random allocations; after a cut every later allocation is empty
  task automatic random_burst(input int unsigned cut_percent, input int unsigned busy_percent);
    frame_plan_t plan         [$];
    int unsigned allocations;
    int unsigned length;
    int unsigned err_percent;
    bit          cut;
    bit          truncated;
    bit          report_alone;

    allocations  = $urandom_range(4, 1);
    report_alone = $urandom_range(99, 0) < 20;
    err_percent  = ($urandom_range(99, 0) < 30) ? $urandom_range(5, 1) : 0;
    truncated    = 1'b0;
    for (int unsigned index = 0; index < allocations; index++) begin
      case ($urandom_range(
          9, 0
      ))
        0: length = $urandom_range(3, 0);
        1, 2: length = $urandom_range(1200, 200);
        default: length = $urandom_range(200, 4);
      endcase
      random_plan(length, 15, 4, plan);
      cut = !truncated && length > 0 && $urandom_range(99, 0) < cut_percent;
      if (truncated) begin
        send_alloc(0, plan, 0, 1'b0, 0, !report_alone && index == allocations - 1, busy_percent);
      end else begin
        send_alloc(length, plan, err_percent, cut, cut ? $urandom_range(length - 1, 0) : 0,
                   !report_alone && index == allocations - 1, busy_percent);
      end
      truncated = truncated || cut;
    end
    if (report_alone) send_report_beat(busy_percent);
  endtask

  // Directed allocations
  function automatic frame_plan_t frame(input int unsigned pli, input bit idle = 1'b0,
                                        input int unsigned flips = 0, input bit overrun = 1'b0);
    return '{pli, idle, overrun, flips};
  endfunction

  task automatic basic_bursts();
    frame_plan_t plan[$];

    // Three clean frames filling the allocation, then one with a word to spare
    plan = {frame(8), frame(13), frame(100)};
    send_alloc(2 + 2 + 2 + 4 + 2 + 25, plan, 0, 1'b0, 0, 1'b0, 100);
    plan = {frame(5), frame(4)};
    send_alloc(2 + 2 + 2 + 1 + 1, plan, 0, 1'b0, 0, 1'b1, 100);

    // Idle frames around a frame, PLI 0, a bare remainder of two words
    plan = {frame(40, 1'b1), frame(0), frame(7), frame(0, 1'b1), frame(3)};
    send_alloc(12 + 2 + 4 + 2 + 3 + 2, plan, 0, 1'b0, 0, 1'b1, 50);

    // Corrected headers, then one with three flips
    plan = {
      frame(20, 1'b0, 1), frame(9, 1'b0, 2), frame(12, 1'b1, 1), frame(30, 1'b0, 3), frame(4)
    };
    send_alloc(7 + 5 + 5 + 10 + 3, plan, 0, 1'b0, 0, 1'b1, 100);

    // Overrun, and damaged words
    plan = {frame(6), frame(0, 1'b0, 0, 1'b1)};
    send_alloc(4 + 20, plan, 0, 1'b0, 0, 1'b0, 100);
    plan = {frame(30), frame(30), frame(30)};
    send_alloc(3 * 10, plan, 20, 1'b0, 0, 1'b1, 70);

    // Allocations without payload, a one-word allocation and a report of its own
    send_alloc(0, plan, 0, 1'b0, 0, 1'b0, 100);
    send_alloc(1, plan, 0, 1'b0, 0, 1'b0, 100);
    plan = {frame(10)};
    send_alloc(5, plan, 0, 1'b0, 0, 1'b0, 100);
    send_report_beat(100);

    // Cut inside a frame, inside a header and right after one
    plan = {frame(16), frame(40)};
    send_alloc(6 + 12, plan, 0, 1'b1, 9, 1'b0, 100);
    send_alloc(18, plan, 0, 1'b1, 7, 1'b0, 100);
    send_alloc(18, plan, 0, 1'b1, 8, 1'b1, 100);
  endtask

  // Driver
  task automatic drive_all();
    drive_t item;
    while (stimulus.size() > 0) begin
      item = stimulus.pop_front();
      repeat (item.gap) begin
        @(negedge clk);
        beat_valid = 1'b0;
        beat_in = idle_beat();
      end
      @(negedge clk);
      beat_valid = 1'b1;
      beat_in = item.beat;
    end
    @(negedge clk);
    beat_valid = 1'b0;
  endtask

  // Monitors
  always @(negedge clk) begin
    if (rst_n) begin
      check(!$isunknown({frame_valid, status_valid, report_valid, events}), "unknown valid");
      if (frame_valid) begin
        if (expected_frames.size() == 0) begin
          check(1'b0, $sformatf("unexpected frame beat %p", frame_out));
        end else begin
          usrx_frame_t expected;
          expected = expected_frames.pop_front();
          check(frame_out == expected, $sformatf("frame beat %p, expected %p", frame_out, expected
                ));
        end
      end
      if (status_valid) begin
        if (expected_status.size() == 0) begin
          check(1'b0, $sformatf("unexpected record %p", status_out));
        end else begin
          usrx_status_t expected;
          expected = expected_status.pop_front();
          check(status_out == expected, $sformatf("record %p, expected %p", status_out, expected));
        end
      end
      if (report_valid) begin
        if (expected_reports.size() == 0) begin
          check(1'b0, $sformatf("unexpected report %p", report_out));
        end else begin
          usrx_report_t expected;
          expected = expected_reports.pop_front();
          check(report_out == expected, $sformatf("report %p, expected %p", report_out, expected));
        end
      end
      seen_corrected += events.hec_corrected;
      seen_failed += events.hec_failed;
      seen_losses += events.delineation_loss;
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  initial begin
    errors = 0;
    checks = 0;
    expect_corrected = 0;
    expect_failed = 0;
    expect_losses = 0;
    seen_corrected = 0;
    seen_failed = 0;
    seen_losses = 0;
    burst_failures = 0;
    count_frames = 0;
    count_idle = 0;
    count_empty_frames = 0;
    count_overruns = 0;
    count_fixed = 0;
    count_failed = 0;
    count_short_tail = 0;
    count_cut_open = 0;
    count_damaged = 0;
    count_empty_allocs = 0;
    rst_n = 1'b0;
    beat_valid = 1'b0;
    beat_in = '0;
    idle_port = IdlePortDefault;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";

    build_table();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "basic": begin
        basic_bursts();
        drive_all();
      end
      "random": begin
        idle_port = ($urandom_range(1, 0) == 0) ? IdlePortDefault : PortW'($urandom);
        for (int unsigned round = 0; round < 400; round++) begin
          random_burst(8, $urandom_range(1, 0) == 0 ? 100 : 60);
          drive_all();
        end
      end
      "cut": begin
        for (int unsigned round = 0; round < 400; round++) begin
          random_burst(60, 80);
          drive_all();
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (HecLatency + 10) @(negedge clk);

    check(
        expected_frames.size() == 0 && expected_status.size() == 0 && expected_reports.size() == 0,
        $sformatf(
        "missing outputs: %0d frame beats, %0d records, %0d reports",
        expected_frames.size(),
        expected_status.size(),
        expected_reports.size()
        ));
    check(seen_corrected == expect_corrected, $sformatf(
          "hec_corrected %0d, expected %0d", seen_corrected, expect_corrected));
    check(seen_failed == expect_failed, $sformatf(
          "hec_failed %0d, expected %0d", seen_failed, expect_failed));
    check(seen_losses == expect_losses, $sformatf(
          "delineation_loss %0d, expected %0d", seen_losses, expect_losses));

    // Every case of the Delineation and XGEM port sections came up
    check(
        count_frames > 0 && count_idle > 0 && count_empty_frames > 0 && count_overruns > 0 &&
              count_fixed > 0 && count_failed > 0 && count_short_tail > 0 && count_damaged > 0 &&
              count_empty_allocs > 0 && (test_name == "random" || count_cut_open > 0),
        $sformatf(
        "cases: %0d frames %0d idle %0d PLI 0 %0d overruns %0d corrected %0d failed %0d tails %0d damaged %0d empty %0d cut open",
        count_frames,
        count_idle,
        count_empty_frames,
        count_overruns,
        count_fixed,
        count_failed,
        count_short_tail,
        count_damaged,
        count_empty_allocs,
        count_cut_open
        ));

    if (errors == 0) begin
      $display(
          "xgem %s: %0d checks passed; %0d frames, %0d idle, %0d corrected, %0d failed, %0d overruns, %0d cut open",
          test_name, checks, count_frames, count_idle, count_fixed, count_failed, count_overruns,
          count_cut_open);
      $display("PASS");
    end else begin
      $error("xgem %s: %0d of %0d checks failed", test_name, errors, checks);
    end
    $finish;
  end

endmodule
