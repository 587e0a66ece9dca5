// Unit test of the Chien search, the error values and the ring of error stacks

module tb;
  import olv_usrx_pkg::*;

  localparam usrx_config_t Config = UsrxDefaultConfig;
  localparam int unsigned RingDepth = Config.ring_depth;
  localparam int unsigned MinWords = CwParityWords + 1;
  localparam int unsigned MaxWords = CwWords;
  localparam int unsigned PolyTerms = NumSyn + LambdaTerms;
  localparam int unsigned FieldSize = 255;
  localparam int unsigned SearchOverhead = 0;
  localparam int unsigned WatchdogCycles = 2_000_000;

  typedef int poly_t[PolyTerms];

  typedef enum int {
    KindPattern,
    KindBerlekamp,
    KindPadding,
    KindDoubleRoot,
    KindRandom,
    KindZero,
    KindUndecoded,
    KindLength,
    KindCount
  } kind_e;

  typedef struct {
    int               words;
    bit               undecoded;
    bit               failed;
    int               symbols;
    int               count;
    int               word[CorrT];
    logic [WordW-1:0] pattern[CorrT];
  } result_t;

  typedef struct {
    usrx_key_t key;
    kind_e     kind;
    result_t   result;
  } expect_t;

  logic           clk;
  logic           rst_n;
  logic           key_valid;
  logic           key_ready;
  usrx_key_t      key_in;
  usrx_head_t     head_out;
  usrx_head_req_t head_req;

  olv_rs_chien #(
      .Config    (Config),
      .key_t     (usrx_key_t),
      .head_t    (usrx_head_t),
      .head_req_t(usrx_head_req_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .key_valid(key_valid),
      .key_ready(key_ready),
      .key_in   (key_in),
      .head_out (head_out),
      .head_req (head_req)
  );

  int unsigned errors;
  int unsigned checks;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%0t: %s", $time, what);
    end
  endtask

  // Clock and watchdog
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Field arithmetic
  int exp_table[2*FieldSize];
  int log_table[FieldSize+1];

  function automatic void build_tables();
    int value;
    value = 1;
    for (int i = 0; i < FieldSize; i++) begin
      exp_table[i] = value;
      exp_table[i+FieldSize] = value;
      log_table[value] = i;
      value = value << 1;
      if (value >= 256) value = value ^ 'h11d;
    end
  endfunction

  function automatic int gf_mul(input int a, input int b);
    if (a == 0 || b == 0) return 0;
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  function automatic int gf_inv(input int a);
    return exp_table[(FieldSize-log_table[a])%FieldSize];
  endfunction

  function automatic int alpha_pow(input int power);
    int reduced;
    reduced = power % int'(FieldSize);
    if (reduced < 0) reduced += FieldSize;
    return exp_table[reduced];
  endfunction

  function automatic int poly_eval(input poly_t poly, input int terms, input int x);
    int sum;
    int power;
    sum   = 0;
    power = 1;
    for (int i = 0; i < terms; i++) begin
      sum   = sum ^ gf_mul(poly[i], power);
      power = gf_mul(power, x);
    end
    return sum;
  endfunction

  // poly times (1 + root x)
  function automatic poly_t poly_factor(input poly_t poly, input int root);
    poly_t product;
    product[0] = poly[0];
    for (int i = 1; i < PolyTerms; i++) begin
      product[i] = poly[i] ^ gf_mul(root, poly[i-1]);
    end
    return product;
  endfunction

  function automatic poly_t poly_const(input int value);
    poly_t poly;
    poly    = '{default: 0};
    poly[0] = value;
    return poly;
  endfunction

  function automatic int poly_degree(input poly_t poly);
    int degree;
    degree = -1;
    for (int i = 0; i < PolyTerms; i++) begin
      if (poly[i] != 0) degree = i;
    end
    return degree;
  endfunction

  function automatic int random_symbol();
    return $urandom_range(255, 1);
  endfunction

  // Reference search, straight from the error value formula
  function automatic result_t reference(input usrx_key_t key);
    result_t             result;
    poly_t               lambda;
    poly_t               lambda_odd;
    poly_t               omega;
    int                  degree;
    int                  roots;
    bit                  odd_zero;
    bit                  hit        [MaxWords+1];
    logic    [WordW-1:0] merged     [MaxWords+1];
    int                  x;
    int                  value;
    int                  word;

    result = '{default: 0};
    result.words = int'(key.words);
    result.undecoded = key.undecoded;
    if (key.undecoded) return result;

    lambda = '{default: 0};
    lambda_odd = '{default: 0};
    omega = '{default: 0};
    for (int i = 0; i < LambdaTerms; i++) begin
      lambda[i] = int'(key.lambda[i]);
      if (i % 2 == 1) lambda_odd[i] = lambda[i];
    end
    for (int i = 0; i < OmegaTerms; i++) omega[i] = int'(key.omega[i]);
    degree = poly_degree(lambda);

    roots = 0;
    odd_zero = 0;
    hit = '{default: 0};
    merged = '{default: '0};
    if (degree >= 0) begin
      for (int p = 0; p < SymbolsPerWord * result.words; p++) begin
        x = alpha_pow(-p);
        if (poly_eval(lambda, LambdaTerms, x) == 0) begin
          roots++;
          value = poly_eval(lambda_odd, LambdaTerms, x);
          if (value == 0) begin
            odd_zero = 1;
          end else begin
            value = gf_mul(gf_mul(alpha_pow(-int'(NumSyn) * p), poly_eval(omega, OmegaTerms, x)),
                           gf_inv(value));
            word = result.words - 1 - p / SymbolsPerWord;
            hit[word] = 1;
            merged[word][SymW*(p%SymbolsPerWord)+:SymW] = SymW'(value);
          end
        end
      end
    end

    result.failed = degree < 0 || degree != int'(key.length) || odd_zero || roots != degree;
    if (!result.failed) begin
      result.symbols = roots;
      for (int w = 0; w < result.words; w++) begin
        if (hit[w]) begin
          result.word[result.count] = w;
          result.pattern[result.count] = merged[w];
          result.count++;
        end
      end
    end
    return result;
  endfunction

  function automatic bit same_result(input result_t a, input result_t b);
    if (a.words != b.words || a.undecoded != b.undecoded || a.failed != b.failed ||
        a.symbols != b.symbols || a.count != b.count)
      return 0;
    for (int i = 0; i < a.count; i++) begin
      if (a.word[i] != b.word[i] || a.pattern[i] !== b.pattern[i]) return 0;
    end
    return 1;
  endfunction

  // Key building
  // The recursion length is the locator's degree unless given
  function automatic usrx_key_t make_key(input int words, input bit undecoded, input poly_t lambda,
                                         input poly_t omega, input int length = -1);
    usrx_key_t key;
    key = '0;
    key.length =
        CwLenW'((length >= 0) ? length : (poly_degree(lambda) > 0) ? poly_degree(lambda) : 0);
    for (int i = 0; i < LambdaTerms; i++) key.lambda[i] = SymW'(lambda[i]);
    for (int i = 0; i < OmegaTerms; i++) key.omega[i] = SymW'(omega[i]);
    key.words = CwLenW'(words);
    key.undecoded = undecoded;
    return key;
  endfunction

  function automatic poly_t random_omega();
    poly_t omega;
    omega = '{default: 0};
    for (int i = 0; i < OmegaTerms; i++) omega[i] = $urandom_range(255, 0);
    return omega;
  endfunction

  // omega_i is the coefficient of x^(32+i) of lambda(x) S(x)
  function automatic poly_t key_omega(input poly_t lambda, input int syndrome[NumSyn]);
    poly_t omega;
    omega = '{default: 0};
    for (int i = 0; i < OmegaTerms; i++) begin
      for (int a = 0; a < LambdaTerms; a++) begin
        if (NumSyn + i - a < NumSyn) omega[i] ^= gf_mul(lambda[a], syndrome[NumSyn+i-a]);
      end
    end
    return omega;
  endfunction

  // Distinct positions below limit
  function automatic void pick_positions(input int count, input int low, input int high,
                                         inout bit used[FieldSize], output int positions[$]);
    int p;
    if (count > high - low) $fatal(1, "%0d positions asked for among %0d", count, high - low);
    positions = {};
    for (int k = 0; k < count; k++) begin
      do p = $urandom_range(high - 1, low); while (used[p]);
      used[p] = 1;
      positions.push_back(p);
    end
  endfunction

  // Syndromes of an error pattern, S_j = sum of e_k alpha^(j p_k)
  function automatic void pattern_syndromes(input int positions[$], input int values[$],
                                            output int syndrome[NumSyn]);
    for (int j = 0; j < NumSyn; j++) begin
      syndrome[j] = 0;
      foreach (positions[k]) syndrome[j] ^= gf_mul(values[k], alpha_pow(j * positions[k]));
    end
  endfunction

  // Correctable pattern at the given positions; the injected errors come back as the expected
  // result
  function automatic expect_t fixed_case(input int words, input int positions[$],
                                         input bit undecoded = 0);
    expect_t             item;
    int                  values  [         $];
    int                  syndrome[    NumSyn];
    poly_t               lambda;
    logic    [WordW-1:0] merged  [MaxWords+1];
    bit                  hit     [MaxWords+1];
    int                  word;

    values = {};
    foreach (positions[k]) values.push_back(random_symbol());
    pattern_syndromes(positions, values, syndrome);
    lambda = poly_const(random_symbol());
    foreach (positions[k]) lambda = poly_factor(lambda, alpha_pow(positions[k]));

    item.kind = undecoded ? KindUndecoded : KindPattern;
    item.key = make_key(words, undecoded, lambda, key_omega(lambda, syndrome));
    item.result = '{default: 0};
    item.result.words = words;
    item.result.undecoded = undecoded;
    if (undecoded) return item;

    hit = '{default: 0};
    merged = '{default: '0};
    foreach (positions[k]) begin
      word = words - 1 - positions[k] / SymbolsPerWord;
      hit[word] = 1;
      merged[word][SymW*(positions[k]%SymbolsPerWord)+:SymW] = SymW'(values[k]);
    end
    item.result.symbols = positions.size();
    for (int w = 0; w < words; w++) begin
      if (hit[w]) begin
        item.result.word[item.result.count] = w;
        item.result.pattern[item.result.count] = merged[w];
        item.result.count++;
      end
    end
    return item;
  endfunction

  function automatic expect_t pattern_case(input int words, input int count, input bit undecoded);
    bit used[FieldSize];
    int positions[$];
    used = '{default: 0};
    pick_positions(count, 0, SymbolsPerWord * words, used, positions);
    return fixed_case(words, positions, undecoded);
  endfunction

  // Plain Berlekamp-Massey over the 32 syndromes
  function automatic poly_t berlekamp_massey(input int syndrome[NumSyn], output int length);
    poly_t connection;
    poly_t previous;
    poly_t saved;
    int    shift;
    int    last_discrepancy;
    int    discrepancy;
    int    scale;

    connection = poly_const(1);
    previous = poly_const(1);
    length = 0;
    shift = 1;
    last_discrepancy = 1;
    for (int n = 0; n < NumSyn; n++) begin
      discrepancy = syndrome[n];
      for (int i = 1; i <= length; i++) begin
        discrepancy ^= gf_mul(connection[i], syndrome[n-i]);
      end
      if (discrepancy == 0) begin
        shift++;
      end else begin
        saved = connection;
        scale = gf_mul(discrepancy, gf_inv(last_discrepancy));
        for (int i = 0; i + shift < PolyTerms; i++) begin
          connection[i+shift] ^= gf_mul(scale, previous[i]);
        end
        if (2 * length <= n) begin
          length = n + 1 - length;
          previous = saved;
          last_discrepancy = discrepancy;
          shift = 1;
        end else begin
          shift++;
        end
      end
    end
    return connection;
  endfunction

  // Too many errors: the locator comes from a plain Berlekamp-Massey run
  function automatic expect_t berlekamp_case(input int words);
    expect_t item;
    bit      used     [FieldSize];
    int      positions[        $];
    int      values   [        $];
    int      syndrome [   NumSyn];
    poly_t   lambda;
    int      scale;
    int      length;

    for (int attempt = 0; attempt < 50; attempt++) begin
      used = '{default: 0};
      pick_positions($urandom_range(CorrT + 8, CorrT + 1), 0, SymbolsPerWord * words, used,
                     positions);
      values = {};
      foreach (positions[k]) values.push_back(random_symbol());
      pattern_syndromes(positions, values, syndrome);
      lambda = berlekamp_massey(syndrome, length);
      if (poly_degree(lambda) < int'(LambdaTerms)) break;
    end

    // A locator of degree 17 or more is cut to the 17 terms of the key
    scale = random_symbol();
    for (int i = 0; i < PolyTerms; i++) begin
      lambda[i] = (i < LambdaTerms) ? gf_mul(scale, lambda[i]) : 0;
    end
    item.kind = KindBerlekamp;
    item.key = make_key(words, 0, lambda, key_omega(lambda, syndrome), length);
    item.result = reference(item.key);
    return item;
  endfunction

  // Locators with fewer roots in range than their degree
  function automatic expect_t padding_case(input int words);
    expect_t item;
    bit      used   [FieldSize];
    int      present[        $];
    int      padding[        $];
    int      limit;
    int      spare;
    int      degree;
    poly_t   lambda;

    // Half of the time the padding roots sit just past the codeword, where the search of an odd
    // length runs into them in its last cycle
    limit  = $urandom_range(1, 0) ? SymbolsPerWord * (words + 1) : FieldSize;
    spare  = limit - SymbolsPerWord * words;
    degree = $urandom_range(CorrT, 1);
    used   = '{default: 0};
    pick_positions((degree < spare) ? degree : spare, SymbolsPerWord * words, limit, used, padding);
    padding = padding[0:$urandom_range(padding.size()-1, 0)];
    pick_positions(degree - padding.size(), 0, SymbolsPerWord * words, used, present);

    lambda = poly_const(random_symbol());
    foreach (present[k]) lambda = poly_factor(lambda, alpha_pow(present[k]));
    foreach (padding[k]) lambda = poly_factor(lambda, alpha_pow(padding[k]));
    item.kind = KindPadding;
    item.key = make_key(words, 0, lambda, random_omega());
    item.result = reference(item.key);
    return item;
  endfunction

  function automatic expect_t double_root_case(input int words);
    expect_t item;
    bit      used     [FieldSize];
    int      positions[        $];
    poly_t   lambda;

    used = '{default: 0};
    pick_positions($urandom_range(CorrT - 1, 1), 0, SymbolsPerWord * words, used, positions);
    lambda = poly_const(random_symbol());
    lambda = poly_factor(lambda, alpha_pow(positions[0]));
    foreach (positions[k]) lambda = poly_factor(lambda, alpha_pow(positions[k]));
    item.kind = KindDoubleRoot;
    item.key = make_key(words, 0, lambda, random_omega());
    item.result = reference(item.key);
    return item;
  endfunction

  function automatic expect_t random_case(input int words);
    expect_t item;
    poly_t   lambda;
    int      degree;

    degree = $urandom_range(CorrT, 1);
    lambda = '{default: 0};
    for (int i = 0; i < degree; i++) lambda[i] = $urandom_range(255, 0);
    lambda[degree] = random_symbol();
    item.kind = KindRandom;
    item.key = make_key(words, 0, lambda, random_omega());
    item.result = reference(item.key);
    return item;
  endfunction

  // A correctable pattern whose recursion length disagrees with the locator
  function automatic expect_t length_case(input int words);
    expect_t item;
    int      count;
    count = $urandom_range(CorrT, 0);
    item = pattern_case(words, count, 0);
    item.kind = KindLength;
    if (count > 0 && $urandom_range(1, 0)) begin
      item.key.length = CwLenW'(count - $urandom_range(count, 1));
    end else begin
      item.key.length = CwLenW'(count + $urandom_range(NumSyn - count, 1));
    end
    item.result = reference(item.key);
    return item;
  endfunction

  function automatic expect_t zero_case(input int words);
    expect_t item;
    item.kind = KindZero;
    item.key = make_key(words, 0, '{default: 0}, random_omega(), $urandom_range(CorrT, 0));
    item.result = reference(item.key);
    return item;
  endfunction

  function automatic int random_words();
    case ($urandom_range(
        3, 0
    ))
      0: return MinWords;
      1: return MaxWords;
      default: return $urandom_range(MaxWords, MinWords);
    endcase
  endfunction

  // A mix weighted towards correctable patterns
  function automatic expect_t mixed_case();
    int words;
    int pick;
    words = random_words();
    pick  = $urandom_range(99, 0);
    if (pick < 50) return pattern_case(words, $urandom_range(CorrT, 0), 0);
    if (pick < 60) return pattern_case(words, CorrT, 0);
    if (pick < 65) return length_case(words);
    if (pick < 73) return berlekamp_case(words);
    if (pick < 81) return padding_case(words);
    if (pick < 86) return double_root_case(words);
    if (pick < 91) return random_case(words);
    if (pick < 94) return zero_case(words);
    words = $urandom_range(MaxWords, 1);
    return pattern_case(words, $urandom_range((words < 4) ? SymbolsPerWord * words : CorrT, 0), 1);
  endfunction

  // Queue a case after checking the pattern against the reference
  expect_t     pending        [        $];
  expect_t     outstanding    [        $];
  int unsigned kind_seen      [KindCount];
  int unsigned failed_seen;
  int unsigned corrected_seen;

  task automatic add_case(input expect_t item);
    if (item.kind == KindPattern || item.kind == KindUndecoded) begin
      check(same_result(reference(item.key), item.result), $sformatf(
            "reference disagrees with the injected pattern (%0d words, %0d errors)",
            item.result.words,
            item.result.symbols
            ));
    end
    kind_seen[item.kind]++;
    if (item.result.failed) failed_seen++;
    if (item.result.count > 0) corrected_seen++;
    pending.push_back(item);
  endtask

  // Key driver
  int unsigned gap_percent;
  int unsigned accepted;
  int          accept_cycle[$];
  int          accept_words[$];

  initial begin
    bit taken;
    key_valid = 1'b0;
    key_in = '0;
    forever begin
      @(posedge clk);
      taken = rst_n && key_valid && key_ready;
      if (taken) begin
        outstanding.push_back(pending.pop_front());
        accept_cycle.push_back(int'(cycle));
        accept_words.push_back(int'(key_in.words));
        accepted++;
      end
      #1;
      if (!rst_n) begin
        key_valid = 1'b0;
      end else if (key_valid && !taken) begin
        // Held until taken
      end else if (pending.size() > 0 && $urandom_range(99, 0) >= gap_percent) begin
        key_valid = 1'b1;
        key_in = pending[0].key;
      end else begin
        key_valid = 1'b0;
        key_in = usrx_key_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      end
    end
  end

  // Buffer model: walks the words of the oldest codeword, pops while the top matches, frees at
  // the end
  int unsigned stall_percent;
  int unsigned early_free_percent;
  bit          fast_consumer;
  bit          hold_free;
  int unsigned freed;
  int unsigned completed;
  int unsigned early_frees;
  int unsigned popped;
  int unsigned ring_full_cycles;

  initial begin
    bit      reading;
    int      cursor;
    int      index;
    expect_t current;

    head_req = '0;
    reading  = 0;
    forever begin
      @(posedge clk);
      if (rst_n && head_req.free) freed++;
      #1;
      head_req = '0;

      if (!rst_n) begin
        reading = 0;
        continue;
      end

      // Ring occupancy against key_ready
      check(accepted - freed <= RingDepth, "more codewords held than stacks");
      if (accepted - freed == RingDepth) begin
        check(!key_ready, "key_ready high with every stack held");
        if (key_valid) ring_full_cycles++;
      end

      check(head_out.top_valid || (head_out.top_word == '0 && head_out.top_pattern == '0),
            "top entry not zero without top_valid");

      if (!reading) begin
        if (outstanding.size() == 0) begin
          check(!head_out.done, "head done with no codeword outstanding");
        end else if (head_out.done && !hold_free) begin
          current = outstanding[0];
          check(
              head_out.failed == current.result.failed &&
                    head_out.undecoded == current.result.undecoded &&
                    int'(head_out.symbols) == current.result.symbols,
              $sformatf(
              "codeword %0d: done failed %b undecoded %b symbols %0d, expected %b %b %0d",
              freed,
              head_out.failed,
              head_out.undecoded,
              head_out.symbols,
              current.result.failed,
              current.result.undecoded,
              current.result.symbols
              ));
          reading = 1;
          cursor  = 0;
          index   = 0;
        end
      end

      if (reading && $urandom_range(99, 0) >= stall_percent) begin
        if ($urandom_range(99, 0) < early_free_percent) begin
          // Entries still on the stack are discarded
          head_req.free = 1'b1;
          void'(outstanding.pop_front());
          reading = 0;
          early_frees++;
        end else if (fast_consumer ? head_out.top_valid : cursor < current.result.words) begin
          if (fast_consumer) cursor = int'(head_out.top_word);
          if (head_out.top_valid && int'(head_out.top_word) == cursor) begin
            check(
                index < current.result.count && current.result.word[index] == cursor &&
                      head_out.top_pattern === current.result.pattern[index],
                $sformatf("codeword %0d word %0d: pattern %h", freed, cursor, head_out.top_pattern
                ));
            head_req.pop = 1'b1;
            popped++;
            index++;
          end else begin
            check(!(index < current.result.count && current.result.word[index] == cursor),
                  $sformatf("codeword %0d word %0d: entry missing", freed, cursor));
            check(!(head_out.top_valid && int'(head_out.top_word) < cursor), $sformatf(
                  "codeword %0d: entry for word %0d out of order at word %0d",
                  freed,
                  head_out.top_word,
                  cursor
                  ));
          end
          cursor++;
        end else begin
          check(index == current.result.count && !head_out.top_valid, $sformatf(
                "codeword %0d: %0d of %0d entries, top_valid %b",
                freed,
                index,
                current.result.count,
                head_out.top_valid
                ));
          head_req.free = 1'b1;
          void'(outstanding.pop_front());
          reading = 0;
          completed++;
        end
      end
    end
  end

  // Test sequences
  task automatic reset_block();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic drain();
    while (pending.size() > 0 || outstanding.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  // Up to 16 errors within a few words, so that a consumer at one pop a cycle keeps up
  function automatic expect_t cluster_case(input int words, input int word_cap);
    bit used[FieldSize];
    int chosen[$];
    int positions[$];
    int slots[$];
    int count;

    used = '{default: 0};
    pick_positions($urandom_range(word_cap, 1), 0, words, used, chosen);
    foreach (chosen[k]) begin
      for (int b = 0; b < SymbolsPerWord; b++) slots.push_back(SymbolsPerWord * chosen[k] + b);
    end
    slots.shuffle();
    count = $urandom_range((slots.size() < CorrT) ? slots.size() : CorrT, 0);
    for (int k = 0; k < count; k++) positions.push_back(slots[k]);
    return fixed_case(words, positions);
  endfunction

  task automatic basic_test();
    int positions[$];

    gap_percent = 30;
    stall_percent = 20;

    positions = {};
    add_case(fixed_case(MaxWords, positions));
    add_case(fixed_case(MaxWords, {0}));
    add_case(fixed_case(MaxWords, {SymbolsPerWord * MaxWords - 1}));
    add_case(fixed_case(MinWords, {0, 1, 2, 3}));
    add_case(fixed_case(MinWords, {4, 5, 6, 7, 0, 3}));
    add_case(fixed_case(MinWords, {SymbolsPerWord * MinWords - 1, SymbolsPerWord * MinWords - 4}));
    add_case(fixed_case(MaxWords - 1, {0, 100, SymbolsPerWord * (MaxWords - 1) - 1}));

    // Every position of the first words taken
    positions = {};
    for (int p = 0; p < CorrT; p++) positions.push_back(SymbolsPerWord * MinWords - 1 - p);
    add_case(fixed_case(MinWords, positions));

    positions = {};
    for (int k = 0; k < CorrT; k++) positions.push_back(k * 15);
    add_case(fixed_case(MaxWords, positions));

    add_case(zero_case(MaxWords));
    add_case(pattern_case(MaxWords, 5, 1));
    add_case(pattern_case(1, 2, 1));
    add_case(padding_case(MaxWords));
    for (int k = 0; k < 4; k++) add_case(padding_case(MinWords));
    add_case(double_root_case(MinWords));
    add_case(random_case(MaxWords));
    add_case(berlekamp_case(MaxWords));
    add_case(length_case(MaxWords));
    add_case(length_case(MinWords));
    for (int k = 0; k < 20; k++) add_case(pattern_case(random_words(), $urandom_range(CorrT), 0));
    drain();
  endtask

  task automatic random_test();
    gap_percent = 20;
    stall_percent = 15;
    early_free_percent = 1;
    for (int round = 0; round < 6; round++) begin
      gap_percent   = $urandom_range(60, 0);
      stall_percent = $urandom_range(40, 0);
      for (int k = 0; k < 100; k++) add_case(mixed_case());
      drain();
    end
  endtask

  // Cycles between accepted keys with keys always offered and a consumer that never stalls
  task automatic throughput_run(input int words, input int count);
    int first;
    int limit;
    int interval;
    int length;
    string label;

    first = accept_cycle.size();
    for (int k = 0; k < count; k++) begin
      length = (words > 0) ? words : random_words();
      add_case(cluster_case(length, (length + 1) / 2 - 1));
    end
    drain();

    for (int k = first; k + 1 < accept_cycle.size(); k++) begin
      interval = accept_cycle[k+1] - accept_cycle[k];
      limit = (accept_words[k] + 1) / 2 + SearchOverhead;
      check(limit <= accept_words[k], $sformatf("bound %0d above %0d words", limit, accept_words[k]
            ));
      check(interval <= limit, $sformatf(
            "%0d cycles between keys after %0d words, limit %0d", interval, accept_words[k], limit
            ));
    end
    label = (words > 0) ? $sformatf("%0d-word", words) : "mixed";
    $display("throughput: %0d %s codewords in %0d cycles", count, label,
             accept_cycle[accept_cycle.size()-1] - accept_cycle[first]);
  endtask

  task automatic throughput_test();
    gap_percent   = 0;
    stall_percent = 0;
    fast_consumer = 1;
    throughput_run(MaxWords, 40);
    throughput_run(MinWords, 100);
    throughput_run(0, 100);
  endtask

  // Frees held back in long stretches; key_ready must drop and nothing may be lost
  task automatic ring_test();
    gap_percent   = 0;
    stall_percent = 10;
    for (int k = 0; k < 200; k++) add_case(mixed_case());
    while (pending.size() > 0) begin
      hold_free = 1;
      repeat ($urandom_range(300, 60)) @(posedge clk);
      hold_free = 0;
      repeat ($urandom_range(200, 20)) @(posedge clk);
    end
    drain();
    check(ring_full_cycles > 1000, $sformatf(
          "ring full with a key offered in %0d cycles", ring_full_cycles));
  endtask

  initial begin
    string test;

    build_tables();
    rst_n = 1'b0;
    gap_percent = 0;
    stall_percent = 0;
    early_free_percent = 0;
    fast_consumer = 0;
    hold_free = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "basic";
    reset_block();

    case (test)
      "basic": basic_test();
      "random": random_test();
      "throughput": throughput_test();
      "ring": ring_test();
      default: $fatal(1, "unknown test %s", test);
    endcase

    check(accepted == completed + early_frees, $sformatf(
          "%0d keys taken, %0d codewords read", accepted, completed + early_frees));
    check(completed > 0 && pending.size() == 0, "every key taken and read");
    if (test == "random") begin
      check(failed_seen > 20 && corrected_seen > 100, "failures and corrections both exercised");
      check(early_frees > 0, "no codeword freed with entries left");
      for (int kind = 0; kind < KindCount; kind++) begin
        check(kind_seen[kind] > 0, $sformatf("no case of kind %0d", kind));
      end
    end

    if (errors == 0) begin
      $display("chien %s: %0d checks passed; %0d codewords, %0d failed, %0d entries popped", test,
               checks, accepted, failed_seen, popped);
      $display("PASS");
    end else begin
      $error("chien %s: %0d of %0d checks failed", test, errors, checks);
    end
    $finish;
  end

endmodule
