// Unit test of the HEC decoder at both header widths
//
// Every output is compared with a syndrome-table decoder built here from our own encoder: the
// table holds the remainder and parity of every pattern of up to two flips, so it names the
// exact correction for any received header and fails everything else.

module tb;
  import olv_usrx_pkg::*;

  localparam int unsigned Wide = XgemHeaderW;
  localparam int unsigned Narrow = FsHeaderW;
  localparam int unsigned RemW = 12;
  localparam logic [RemW:0] Generator = 13'h1539;
  localparam int unsigned WideHeaders = 40;
  localparam int unsigned NarrowHeaders = 150;
  localparam int unsigned TripleCases = 20000;
  localparam int unsigned HeavyCases = 20000;
  localparam int unsigned NoiseCases = 10000;
  localparam int unsigned WatchdogCycles = 1000000;

  typedef logic [Wide-1:0] header_t;

  typedef struct {
    header_t     received;
    header_t     original;
    int unsigned flips;
    longint      cycle;
  } sent_t;

  int unsigned errors;
  int unsigned checks;
  longint      cycle;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%0t: %s", $time, what);
    end
  endtask

  // Reference code
  function automatic logic [RemW-1:0] remainder(input header_t poly, input int unsigned top);
    header_t value;
    value = poly;
    for (int degree = int'(top); degree >= int'(RemW); degree--) begin
      if (value[degree]) value ^= header_t'(Generator) << (degree - int'(RemW));
    end
    return value[RemW-1:0];
  endfunction

  function automatic header_t encode(input header_t data, input int unsigned width);
    header_t header;
    header = (data << (RemW + 1)) & ((header_t'(1) << width) - 1);
    header[RemW:1] = remainder(header >> 1, width - 2);
    header[0] = ^header;
    return header;
  endfunction

  function automatic logic [RemW:0] syndrome(input header_t received, input int unsigned width);
    return {remainder(received >> 1, width - 2), ^received};
  endfunction

  function automatic header_t random_bits(input int unsigned width);
    header_t value;
    value = {$urandom, $urandom};
    return value & ((header_t'(1) << width) - 1);
  endfunction

  function automatic header_t random_pattern(input int unsigned width, input int unsigned weight);
    header_t pattern;
    pattern = '0;
    while ($countones(pattern) < weight) pattern[$urandom_range(width-1, 0)] = 1'b1;
    return pattern;
  endfunction

  // Syndrome tables of every pattern of up to two flips
  header_t correction_wide  [logic [RemW:0]];
  header_t correction_narrow[logic [RemW:0]];

  task automatic build_table(input int unsigned width);
    header_t pattern;
    logic [RemW:0] key;
    int unsigned collisions;
    collisions = 0;
    for (int first = -1; first < int'(width); first++) begin
      for (int second = first + 1; second < int'(width); second++) begin
        pattern = '0;
        if (first >= 0) pattern[first] = 1'b1;
        pattern[second] = 1'b1;
        key = syndrome(pattern, width);
        if (width == Wide) begin
          if (correction_wide.exists(key)) collisions++;
          correction_wide[key] = pattern;
        end else begin
          if (correction_narrow.exists(key)) collisions++;
          correction_narrow[key] = pattern;
        end
      end
    end
    key = '0;
    if (width == Wide) correction_wide[key] = '0;
    else correction_narrow[key] = '0;
    check(collisions == 0, $sformatf("%0d colliding syndromes at width %0d", collisions, width));
  endtask

  // Devices under test
  logic                     clk;
  logic                     rst_n;

  logic                     wide_valid;
  logic        [  Wide-1:0] wide_header;
  logic                     wide_out_valid;
  logic        [  Wide-1:0] wide_out_header;
  logic                     wide_out_corrected;
  logic                     wide_out_failed;
  header_t                  wide_original;
  logic                     wide_small;
  logic                     wide_triple;

  logic                     narrow_valid;
  logic        [Narrow-1:0] narrow_header;
  logic                     narrow_out_valid;
  logic        [Narrow-1:0] narrow_out_header;
  logic                     narrow_out_corrected;
  logic                     narrow_out_failed;
  header_t                  narrow_original;
  logic                     narrow_small;
  logic                     narrow_triple;

  sent_t                    wide_sent              [$];
  sent_t                    narrow_sent            [$];
  int unsigned              wide_corrected_heavy;
  int unsigned              narrow_corrected_heavy;
  int unsigned              outputs;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  olv_bch_hec #(
      .HeaderW(Wide)
  ) u_wide (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (wide_valid),
      .in_header    (wide_header),
      .out_valid    (wide_out_valid),
      .out_header   (wide_out_header),
      .out_corrected(wide_out_corrected),
      .out_failed   (wide_out_failed)
  );

  olv_bch_hec #(
      .HeaderW(Narrow)
  ) u_narrow (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (narrow_valid),
      .in_header    (narrow_header),
      .out_valid    (narrow_out_valid),
      .out_header   (narrow_out_header),
      .out_corrected(narrow_out_corrected),
      .out_failed   (narrow_out_failed)
  );

  // Output checks
  task automatic check_output(input int unsigned width, input sent_t sent,
                              input header_t out_header, input logic out_corrected,
                              input logic out_failed);
    header_t              expected;
    logic                 expect_fail;
    logic        [RemW:0] key;
    header_t              data;
    int unsigned          distance;
    bit                   known;

    key = syndrome(sent.received, width);
    known = (width == Wide) ? correction_wide.exists(key) : correction_narrow.exists(key);
    expect_fail = !known;
    expected = sent.received;
    if (known) expected ^= (width == Wide) ? correction_wide[key] : correction_narrow[key];

    check(cycle == sent.cycle + HecLatency, $sformatf(
          "width %0d: output %0d cycles after its input", width, cycle - sent.cycle));
    check(
        out_failed == expect_fail && out_header == expected &&
              out_corrected == (!expect_fail && expected != sent.received),
        $sformatf(
        "width %0d: %h (%0d flips of %h) gave %h corrected %b failed %b, expected %h failed %b",
        width,
        sent.received,
        sent.flips,
        sent.original,
        out_header,
        out_corrected,
        out_failed,
        expected,
        expect_fail
        ));

    // Up to two flips come back as sent, three always fail
    if (sent.flips <= 2) begin
      check(!out_failed && out_header == sent.original, $sformatf(
            "width %0d: %0d flips of %h not corrected", width, sent.flips, sent.original));
    end else if (sent.flips == 3) begin
      check(out_failed, $sformatf("width %0d: three flips of %h passed", width, sent.original));
    end

    // Whatever comes out uncorrected is a codeword within two flips of the input
    if (!out_failed) begin
      data = out_header >> (RemW + 1);
      distance = $countones(out_header ^ sent.received);
      check(encode(data, width) == out_header && distance <= 2, $sformatf(
            "width %0d: %h decoded to %h, not a codeword within two flips",
            width,
            sent.received,
            out_header
            ));
      if (sent.flips > 3) begin
        if (width == Wide) wide_corrected_heavy++;
        else narrow_corrected_heavy++;
      end
    end else begin
      check(out_header == sent.received, $sformatf(
            "width %0d: failed header %h changed to %h", width, sent.received, out_header));
    end
    outputs++;
  endtask

  // Inputs change and outputs are sampled at the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      if (cycle > 0) check(!wide_out_valid && !narrow_out_valid, "output valid in reset");
    end else begin
      if (wide_out_valid) begin
        if (wide_sent.size() == 0) check(1'b0, "wide output without input");
        else
          check_output(Wide, wide_sent.pop_front(), wide_out_header, wide_out_corrected,
                       wide_out_failed);
      end
      if (narrow_out_valid) begin
        if (narrow_sent.size() == 0) check(1'b0, "narrow output without input");
        else
          check_output(Narrow, narrow_sent.pop_front(), header_t'(narrow_out_header),
                       narrow_out_corrected, narrow_out_failed);
      end
    end
  end

  // Stimulus
  task automatic send_wide(input header_t original, input header_t pattern);
    int unsigned idle;
    idle = $urandom_range(9, 0) == 0 ? $urandom_range(3, 1) : 0;
    @(negedge clk);
    repeat (idle) begin
      wide_valid = 1'b0;
      @(negedge clk);
    end
    wide_valid    = 1'b1;
    wide_header   = original ^ pattern;
    wide_original = original;
    wide_small    = $countones(pattern) <= 2;
    wide_triple   = $countones(pattern) == 3;
    wide_sent.push_back('{original ^ pattern, original, $countones(pattern), cycle});
  endtask

  task automatic send_narrow(input header_t original, input header_t pattern);
    header_t     received;
    int unsigned idle;
    received = original ^ pattern;
    idle = $urandom_range(9, 0) == 0 ? $urandom_range(3, 1) : 0;
    @(negedge clk);
    repeat (idle) begin
      narrow_valid = 1'b0;
      @(negedge clk);
    end
    narrow_valid    = 1'b1;
    narrow_header   = received[Narrow-1:0];
    narrow_original = original;
    narrow_small    = $countones(pattern) <= 2;
    narrow_triple   = $countones(pattern) == 3;
    narrow_sent.push_back('{received, original, $countones(pattern), cycle});
  endtask

  task automatic run_width(input int unsigned width, input int unsigned headers);
    header_t original;
    header_t pattern;

    // Every pattern of up to two flips
    for (int unsigned index = 0; index < headers; index++) begin
      original = encode(random_bits(width - RemW - 1), width);
      for (int first = -1; first < int'(width); first++) begin
        for (int second = first; second < int'(width); second++) begin
          if (first == second && first >= 0) continue;
          pattern = '0;
          if (first >= 0) pattern[first] = 1'b1;
          if (second >= 0) pattern[second] = 1'b1;
          if (width == Wide) send_wide(original, pattern);
          else send_narrow(original, pattern);
        end
      end
    end

    // Triples, heavier patterns and noise
    for (int unsigned index = 0; index < TripleCases + HeavyCases + NoiseCases; index++) begin
      original = encode(random_bits(width - RemW - 1), width);
      if (index < TripleCases) pattern = random_pattern(width, 3);
      else if (index < TripleCases + HeavyCases)
        pattern = random_pattern(width, $urandom_range(width / 2, 4));
      else pattern = random_bits(width);
      if (width == Wide) send_wide(original, pattern);
      else send_narrow(original, pattern);
    end
  endtask

  // Concurrent forms of the correction and three-flip properties
  olv_hec_wide_small_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wide_valid && wide_small |-> ##(HecLatency)
                   wide_out_valid && !wide_out_failed &&
                   wide_out_header == $past(
      wide_original, HecLatency
  ) && wide_out_corrected == $past(
      wide_header != wide_original, HecLatency
  ));

  olv_hec_narrow_small_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   narrow_valid && narrow_small |-> ##(HecLatency)
                   narrow_out_valid && !narrow_out_failed &&
                   narrow_out_header == $past(
      narrow_original[Narrow-1:0], HecLatency
  ) && narrow_out_corrected == $past(
      narrow_header != narrow_original[Narrow-1:0], HecLatency
  ));

  olv_hec_wide_triple_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wide_valid && wide_triple |-> ##(HecLatency)
                   wide_out_valid && wide_out_failed && !wide_out_corrected &&
                   wide_out_header == $past(
      wide_header, HecLatency
  ));

  olv_hec_narrow_triple_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   narrow_valid && narrow_triple |-> ##(HecLatency)
                   narrow_out_valid && narrow_out_failed && !narrow_out_corrected &&
                   narrow_out_header == $past(
      narrow_header, HecLatency
  ));

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    outputs = 0;
    wide_corrected_heavy = 0;
    narrow_corrected_heavy = 0;
    rst_n = 1'b0;
    wide_valid = 1'b0;
    wide_header = '0;
    wide_original = '0;
    wide_small = 1'b0;
    wide_triple = 1'b0;
    narrow_valid = 1'b0;
    narrow_header = '0;
    narrow_original = '0;
    narrow_small = 1'b0;
    narrow_triple = 1'b0;

    build_table(Wide);
    build_table(Narrow);
    check(correction_wide.num() == 1 + Wide + Wide * (Wide - 1) / 2, "wide table size");
    check(correction_narrow.num() == 1 + Narrow + Narrow * (Narrow - 1) / 2, "narrow table size");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      begin
        run_width(Wide, WideHeaders);
        @(negedge clk);
        wide_valid = 1'b0;
      end
      begin
        run_width(Narrow, NarrowHeaders);
        @(negedge clk);
        narrow_valid = 1'b0;
      end
    join
    repeat (HecLatency + 5) @(posedge clk);

    check(wide_sent.size() == 0 && narrow_sent.size() == 0, $sformatf(
          "%0d wide and %0d narrow headers without output", wide_sent.size(), narrow_sent.size()));
    check(wide_corrected_heavy > 100 && narrow_corrected_heavy > 100, $sformatf(
          "heavy patterns decoded to a neighbour: %0d wide, %0d narrow",
          wide_corrected_heavy,
          narrow_corrected_heavy
          ));

    if (errors == 0) begin
      $display("hec: %0d checks passed on %0d headers", checks, outputs);
      $display("PASS");
    end else begin
      $error("hec: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
