// Unit test of the key-equation solver

module tb;
  import olv_usrx_pkg::*;

  localparam int unsigned FieldOrder = 255;
  localparam int unsigned FieldPoly = 'h11d;
  localparam int unsigned NumPe = 3 * CorrT + 1;
  localparam int unsigned RunCycles = NumSyn / 2;
  localparam int unsigned MinWords = 9;
  localparam int unsigned MaxErrors = 24;
  localparam int unsigned MaxSymbols = CwWords * SymbolsPerWord;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned DrainCycles = 2_000;
  localparam int unsigned BackToBackCases = 200;
  localparam int unsigned MaxSparseTerms = 4;

  typedef logic [SymW-1:0] sym_t;

  typedef enum {
    OfferEager,
    OfferRandom,
    OfferPeriodic
  } offer_e;

  class cw_case;
    usrx_syn_t   syn;
    int unsigned errors;
    int unsigned positions     [MaxErrors];
    sym_t        values        [MaxErrors];
    bit          pattern_known;
    bit          sparse;
    bit          only_s0;
  endclass

  int unsigned errors;
  int unsigned checks;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%0t: %s", $time, what);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // GF(2^8) by log tables

  int unsigned exp_table[2*FieldOrder];
  int unsigned log_table[FieldOrder+1];
  sym_t        generator[    NumSyn+1];

  function automatic sym_t gmul(input sym_t a, input sym_t b);
    if (a == 0 || b == 0) return '0;
    return sym_t'(exp_table[log_table[a]+log_table[b]]);
  endfunction

  function automatic sym_t gpow(input int power);
    int reduced;
    reduced = power % int'(FieldOrder);
    if (reduced < 0) reduced += FieldOrder;
    return sym_t'(exp_table[reduced]);
  endfunction

  function automatic sym_t ginv(input sym_t a);
    return sym_t'(exp_table[FieldOrder-log_table[a]]);
  endfunction

  function automatic void build_field();
    int unsigned value;
    value = 1;
    for (int unsigned power = 0; power < FieldOrder; power++) begin
      exp_table[power] = value;
      exp_table[power+FieldOrder] = value;
      log_table[value] = power;
      value <<= 1;
      if (value & 'h100) value ^= FieldPoly;
    end

    // Generator with roots alpha^0 .. alpha^31, coefficients from degree 0
    foreach (generator[i]) generator[i] = '0;
    generator[0] = 8'h01;
    for (int root = 0; root < NumSyn; root++) begin
      for (int degree = root + 1; degree > 0; degree--) begin
        generator[degree] = generator[degree-1] ^ gmul(generator[degree], gpow(root));
      end
      generator[0] = gmul(generator[0], gpow(root));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Codewords and syndromes, symbols indexed by degree position

  function automatic void encode(input int unsigned symbols, output sym_t word[MaxSymbols]);
    sym_t remainder[MaxSymbols];
    sym_t factor;
    foreach (word[p]) word[p] = '0;
    for (int unsigned p = NumSyn; p < symbols; p++) word[p] = sym_t'($urandom_range(255));
    remainder = word;
    for (int degree = int'(symbols) - 1; degree >= int'(NumSyn); degree--) begin
      factor = remainder[degree];
      if (factor != 0) begin
        for (int term = 0; term <= NumSyn; term++) begin
          remainder[degree-NumSyn+term] ^= gmul(factor, generator[term]);
        end
      end
    end
    for (int unsigned p = 0; p < NumSyn; p++) word[p] = remainder[p];
  endfunction

  function automatic sym_t syndrome(input sym_t word[MaxSymbols], input int unsigned symbols,
                                    input int unsigned j);
    sym_t sum;
    sum = '0;
    for (int unsigned p = 0; p < symbols; p++) sum ^= gmul(word[p], gpow(j * p));
    return sum;
  endfunction

  int unsigned real_codewords;

  function automatic cw_case make_case(input int unsigned words, input int unsigned error_count,
                                       input bit real_codeword, input bit undecoded);
    cw_case      item;
    sym_t        word     [MaxSymbols];
    int unsigned symbols;
    int unsigned position;
    bit          taken    [MaxSymbols];
    bit          clean;

    item = new();
    item.syn.words = CwLenW'(words);
    item.syn.undecoded = undecoded;
    item.errors = error_count;
    item.pattern_known = !undecoded && error_count <= CorrT;

    if (undecoded) begin
      for (int unsigned j = 0; j < NumSyn; j++) item.syn.syndrome[j] = sym_t'($urandom_range(255));
      item.errors = 0;
      return item;
    end

    symbols = words * SymbolsPerWord;
    foreach (word[p]) word[p] = '0;
    if (real_codeword) begin
      encode(symbols, word);
      clean = 1'b1;
      for (int unsigned j = 0; j < NumSyn; j++) clean &= syndrome(word, symbols, j) == 0;
      check(clean, $sformatf("encoded codeword of %0d words has a non-zero syndrome", words));
      real_codewords++;
    end

    foreach (taken[p]) taken[p] = 1'b0;
    for (int unsigned e = 0; e < error_count; e++) begin
      do position = $urandom_range(symbols - 1); while (taken[position]);
      taken[position] = 1'b1;
      item.positions[e] = position;
      item.values[e] = sym_t'($urandom_range(255, 1));
      word[position] ^= item.values[e];
    end

    for (int unsigned j = 0; j < NumSyn; j++) item.syn.syndrome[j] = syndrome(word, symbols, j);
    return item;
  endfunction

  // Syndrome vectors with a few non-zero entries, most of which belong to no error pattern within
  // reach. With only_s0 the vector is S0 = 1 and every other syndrome zero.
  function automatic cw_case make_sparse(input int unsigned words, input bit only_s0);
    cw_case item;
    item = new();
    item.syn = '0;
    item.syn.words = CwLenW'(words);
    item.sparse = 1'b1;
    item.only_s0 = only_s0;
    if (only_s0) begin
      item.syn.syndrome[0] = 8'h01;
    end else begin
      for (int unsigned term = $urandom_range(MaxSparseTerms, 1); term > 0; term--) begin
        item.syn.syndrome[$urandom_range(NumSyn-1)] = sym_t'($urandom_range(255, 1));
      end
    end
    return item;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference riBM, one iteration at a time

  function automatic void ribm(input usrx_syn_t syn, output sym_t lambda[LambdaTerms],
                               output sym_t omega[OmegaTerms], output int unsigned length);
    sym_t delta      [NumPe+1];
    sym_t theta      [  NumPe];
    sym_t next_delta [  NumPe];
    sym_t gamma;
    sym_t delta_zero;
    int   k;

    for (int i = 0; i <= NumPe; i++) delta[i] = i < NumSyn ? syn.syndrome[i] : '0;
    delta[NumPe-1] = 8'h01;
    for (int i = 0; i < NumPe; i++) theta[i] = delta[i];
    gamma = 8'h01;
    k = 0;

    for (int r = 0; r < NumSyn; r++) begin
      delta_zero = delta[0];
      for (int i = 0; i < NumPe; i++) begin
        next_delta[i] = gmul(gamma, delta[i+1]) ^ gmul(delta_zero, theta[i]);
      end
      if (delta_zero != 0 && k >= 0) begin
        for (int i = 0; i < NumPe; i++) theta[i] = delta[i+1];
        gamma = delta_zero;
        k = -k - 1;
      end else begin
        k = k + 1;
      end
      for (int i = 0; i < NumPe; i++) delta[i] = next_delta[i];
    end

    for (int i = 0; i < LambdaTerms; i++) lambda[i] = delta[CorrT+i];
    for (int i = 0; i < OmegaTerms; i++) omega[i] = delta[i];
    length = (int'(NumSyn) - k) / 2;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Key checks

  int unsigned keys_checked;
  int unsigned patterns_checked;
  int unsigned sparse_checked;
  int unsigned sparse_unreachable;
  int unsigned sparse_long;
  int unsigned only_s0_checked;

  // Highest degree with a non-zero coefficient, -1 for the zero polynomial
  function automatic int degree_of(input sym_t lambda[LambdaTerms]);
    for (int i = LambdaTerms - 1; i >= 0; i--) if (lambda[i] != 0) return i;
    return -1;
  endfunction

  function automatic sym_t evaluate_lambda(input usrx_key_t key, input sym_t x, input bit odd_only);
    sym_t sum;
    sum = '0;
    for (int i = 0; i < LambdaTerms; i++) begin
      if (!odd_only || i % 2 == 1) sum ^= gmul(key.lambda[i], gpow(i * int'(log_table[x])));
    end
    return sum;
  endfunction

  function automatic void check_key(input cw_case item, input usrx_key_t key);
    sym_t        lambda           [LambdaTerms];
    sym_t        omega            [ OmegaTerms];
    sym_t        key_lambda       [LambdaTerms];
    int unsigned length;
    int          degree;
    string       label;
    bit          exact;
    bit          reference_degree;
    int unsigned roots;
    int unsigned root_hits;
    sym_t        x_inverse;
    sym_t        numerator;
    sym_t        denominator;
    sym_t        value;

    keys_checked++;
    check(key.words == item.syn.words, $sformatf(
          "key %0d: words %0d, expected %0d", keys_checked, key.words, item.syn.words));
    check(key.undecoded == item.syn.undecoded, $sformatf(
          "key %0d: undecoded %0b, expected %0b", keys_checked, key.undecoded, item.syn.undecoded));
    if (item.syn.undecoded) return;

    // Bit-exact against the reference recurrence
    ribm(item.syn, lambda, omega, length);
    exact = 1'b1;
    for (int i = 0; i < LambdaTerms; i++) exact &= key.lambda[i] == lambda[i];
    for (int i = 0; i < OmegaTerms; i++) exact &= key.omega[i] == omega[i];
    check(exact, $sformatf(
          "key %0d (%0d errors): lambda/omega differ from the reference", keys_checked, item.errors
          ));
    label = item.sparse ? "sparse" : $sformatf("%0d errors", item.errors);
    check(int'(key.length) == length, $sformatf(
          "key %0d (%s): length %0d, reference %0d", keys_checked, label, key.length, length));

    foreach (key_lambda[i]) key_lambda[i] = key.lambda[i];
    degree = degree_of(key_lambda);

    // S0 = 1 alone leaves lambda = 1 with a register of length 1
    if (item.only_s0) begin
      only_s0_checked++;
      check(degree == 0 && key.lambda[0] == 8'h01 && key.length == 1, $sformatf(
            "key %0d (S0 only): lambda degree %0d, lambda0 %02h, length %0d",
            keys_checked,
            degree,
            key.lambda[0],
            key.length
            ));
    end
    if (item.sparse) begin
      sparse_checked++;
      if (degree != int'(length)) sparse_unreachable++;
      if (length > CorrT) sparse_long++;
    end
    if (!item.pattern_known) return;

    // With up to t errors the register length is the degree of lambda
    reference_degree = degree_of(lambda) == int'(length);
    check(reference_degree && degree == int'(key.length) && int'(key.length) == int'(item.errors),
          $sformatf(
          "key %0d (%s): length %0d, lambda degree %0d, reference length %0d",
          keys_checked,
          label,
          key.length,
          degree,
          length
          ));

    // Roots of lambda are exactly alpha^-p for the error positions p
    patterns_checked++;
    roots = 0;
    for (int unsigned power = 0; power < FieldOrder; power++) begin
      if (evaluate_lambda(key, gpow(power), 1'b0) == 0) roots++;
    end
    root_hits = 0;
    for (int unsigned e = 0; e < item.errors; e++) begin
      if (evaluate_lambda(key, gpow(-int'(item.positions[e])), 1'b0) == 0) root_hits++;
    end
    check(roots == item.errors && root_hits == item.errors, $sformatf(
          "key %0d: lambda has %0d roots, %0d of them at the %0d error positions",
          keys_checked,
          roots,
          root_hits,
          item.errors
          ));

    // Error values from omega
    for (int unsigned e = 0; e < item.errors; e++) begin
      x_inverse = gpow(-int'(item.positions[e]));
      numerator = '0;
      for (int i = 0; i < OmegaTerms; i++) begin
        numerator ^= gmul(key.omega[i], gpow(i * int'(log_table[x_inverse])));
      end
      numerator = gmul(numerator, gpow(-int'(NumSyn * item.positions[e])));
      denominator = evaluate_lambda(key, x_inverse, 1'b1);
      value = denominator == 0 ? '0 : gmul(numerator, ginv(denominator));
      check(denominator != 0 && value == item.values[e], $sformatf(
            "key %0d: error value at position %0d is %02h, expected %02h",
            keys_checked,
            item.positions[e],
            value,
            item.values[e]
            ));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Design under test

  logic      clk;
  logic      rst_n;
  logic      syn_valid;
  logic      syn_ready;
  usrx_syn_t syn_in;
  logic      key_valid;
  logic      key_ready;
  usrx_key_t key_out;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  olv_rs_kes #(
      .syn_t(usrx_syn_t),
      .key_t(usrx_key_t)
  ) u_kes (
      .clk      (clk),
      .rst_n    (rst_n),
      .syn_valid(syn_valid),
      .syn_ready(syn_ready),
      .syn_in   (syn_in),
      .key_valid(key_valid),
      .key_ready(key_ready),
      .key_out  (key_out)
  );

  // ---------------------------------------------------------------------------------------------
  // Stimulus and scoreboard

  cw_case      to_send        [          $];
  cw_case      in_flight      [          $];
  offer_e      offer_mode;
  int unsigned offer_percent;
  int unsigned ready_percent;
  int unsigned offer_phase;
  longint      cycle;
  bit          offer_taken;
  int unsigned blocked_run;
  int unsigned blocked_max;
  int unsigned offers_stalled;
  longint      last_accept;
  int unsigned accept_gaps    [          $];
  int unsigned seen_errors    [MaxErrors+1];

  // One cycle: drive at the falling edge, then note what the next rising edge transfers
  task automatic step();
    cw_case item;

    @(negedge clk);
    cycle++;
    if (offer_taken) begin
      syn_valid   = 1'b0;
      offer_taken = 1'b0;
    end

    key_ready = $urandom_range(99) < ready_percent;
    if (!syn_valid && to_send.size() > 0) begin
      unique case (offer_mode)
        OfferEager:    syn_valid = 1'b1;
        OfferRandom:   syn_valid = $urandom_range(99) < offer_percent;
        OfferPeriodic: syn_valid = cycle % RunCycles == offer_phase;
      endcase
      if (syn_valid) syn_in = to_send[0].syn;
    end

    #1;
    if (syn_valid && syn_ready) begin
      item = to_send.pop_front();
      in_flight.push_back(item);
      offer_taken = 1'b1;
      if (last_accept >= 0) accept_gaps.push_back(int'(cycle - last_accept));
      last_accept = cycle;
    end
    if (syn_valid && !syn_ready) offers_stalled++;

    if (!syn_ready && !key_valid) begin
      blocked_run++;
      if (blocked_run > blocked_max) blocked_max = blocked_run;
    end else begin
      blocked_run = 0;
    end

    if (key_valid && key_ready) begin
      if (in_flight.size() == 0) begin
        check(1'b0, "key delivered with no codeword in flight");
      end else begin
        check_key(in_flight.pop_front(), key_out);
      end
    end
  endtask

  task automatic run_all();
    int unsigned idle;
    idle = 0;
    while ((to_send.size() > 0 || in_flight.size() > 0) && idle < DrainCycles) begin
      step();
      idle = key_valid && key_ready ? 0 : idle + 1;
    end
    check(to_send.size() == 0 && in_flight.size() == 0, $sformatf(
          "%0d codewords not taken and %0d keys not delivered", to_send.size(), in_flight.size()));
    repeat (RunCycles + 4) step();
    check(!key_valid, "key_valid with nothing in flight");
  endtask

  function automatic void queue_case(input int unsigned words, input int unsigned error_count,
                                     input bit real_codeword, input bit undecoded);
    to_send.push_back(make_case(words, error_count, real_codeword, undecoded));
    if (!undecoded) seen_errors[error_count]++;
  endfunction

  function automatic void queue_sparse(input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      to_send.push_back(make_sparse($urandom_range(CwWords, MinWords), 1'b0));
    end
  endfunction

  function automatic void queue_random(input int unsigned count,
                                       input int unsigned undecoded_percent);
    int unsigned error_count;
    bit          undecoded;
    for (int unsigned index = 0; index < count; index++) begin
      if ($urandom_range(99) < 10) begin
        queue_sparse(1);
        continue;
      end
      undecoded = $urandom_range(99) < undecoded_percent;
      error_count = $urandom_range(99) < 75 ? $urandom_range(CorrT) :
          $urandom_range(MaxErrors, CorrT + 1);
      queue_case(undecoded ? $urandom_range(CwWords, 1) : $urandom_range(CwWords, MinWords),
                 error_count, $urandom_range(99) < 30, undecoded);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic test_basic();
    offer_mode = OfferEager;
    ready_percent = 100;
    queue_case(CwWords, 0, 1'b1, 1'b0);
    queue_case(CwWords, 0, 1'b0, 1'b0);
    queue_case(MinWords, 1, 1'b1, 1'b0);
    queue_case(CwWords, CorrT, 1'b1, 1'b0);
    queue_case(MinWords, CorrT, 1'b0, 1'b0);
    queue_case(CwWords, CorrT + 1, 1'b0, 1'b0);
    queue_case(30, MaxErrors, 1'b1, 1'b0);
    queue_case(5, 0, 1'b0, 1'b1);
    queue_case(CwWords, 3, 1'b0, 1'b0);
    for (int unsigned error_count = 0; error_count <= MaxErrors; error_count++) begin
      queue_case($urandom_range(CwWords, MinWords), error_count, error_count % 2 == 0, 1'b0);
    end
    to_send.push_back(make_sparse(CwWords, 1'b1));
    queue_sparse(40);
    to_send.push_back(make_sparse(MinWords, 1'b1));
    run_all();
    check(only_s0_checked == 2, $sformatf("%0d keys checked for S0 alone", only_s0_checked));
  endtask

  task automatic test_random();
    offer_mode = OfferRandom;
    for (int unsigned round = 0; round < 4; round++) begin
      offer_percent = round == 0 ? 100 : $urandom_range(100, 5);
      ready_percent = round == 0 ? 100 : $urandom_range(100, 10);
      queue_random(250, 5);
      run_all();
    end
    for (int unsigned error_count = 0; error_count <= MaxErrors; error_count++) begin
      check(seen_errors[error_count] > 0, $sformatf("no codeword with %0d errors", error_count));
    end
    check(sparse_checked >= 50, $sformatf("only %0d sparse syndrome vectors", sparse_checked));
  endtask

  task automatic test_throughput();
    int unsigned gaps_ok;

    // One offer every 16 cycles with the key taken at once must never wait
    offer_mode = OfferPeriodic;
    offer_phase = $urandom_range(RunCycles - 1);
    ready_percent = 100;
    offers_stalled = 0;
    queue_random(200, 5);
    run_all();
    check(offers_stalled == 0, $sformatf("%0d offer cycles with syn_ready low", offers_stalled));

    // Offers held high are taken exactly every 16 cycles
    offer_mode  = OfferEager;
    last_accept = -1;
    accept_gaps.delete();
    queue_random(BackToBackCases, 0);
    run_all();
    gaps_ok = 0;
    foreach (accept_gaps[index]) if (accept_gaps[index] == RunCycles) gaps_ok++;
    check(accept_gaps.size() == BackToBackCases - 1 && gaps_ok == accept_gaps.size(), $sformatf(
          "%0d of %0d gaps between accepted codewords were %0d cycles",
          gaps_ok,
          accept_gaps.size(),
          RunCycles
          ));

    // Backpressure on the key side
    for (int unsigned round = 0; round < 3; round++) begin
      ready_percent = 10 + 30 * round;
      queue_random(150, 5);
      run_all();
    end
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WatchdogCycles);
    $finish;
  end

  initial begin
    string test;

    errors = 0;
    checks = 0;
    cycle = 0;
    last_accept = -1;
    offer_taken = 1'b0;
    blocked_run = 0;
    blocked_max = 0;
    offers_stalled = 0;
    real_codewords = 0;
    keys_checked = 0;
    patterns_checked = 0;
    sparse_checked = 0;
    sparse_unreachable = 0;
    sparse_long = 0;
    only_s0_checked = 0;
    foreach (seen_errors[i]) seen_errors[i] = 0;
    build_field();

    rst_n = 1'b0;
    syn_valid = 1'b0;
    syn_in = '0;
    key_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (!$value$plusargs("TEST=%s", test)) test = "basic";
    case (test)
      "basic": test_basic();
      "random": test_random();
      "throughput": test_throughput();
      default: check(1'b0, $sformatf("unknown test %s", test));
    endcase

    check(blocked_max < RunCycles + 1, $sformatf(
          "syn_ready low for %0d cycles with the output register free", blocked_max));
    check(keys_checked > 0, "no key checked");
    check(real_codewords > 0, "no encoded codeword");
    check(sparse_unreachable > 0 && sparse_long > 0, $sformatf(
          "sparse vectors: %0d with length apart from the degree, %0d longer than t",
          sparse_unreachable,
          sparse_long
          ));

    if (errors == 0) begin
      $display("kes %s: %0d checks passed; %0d keys, %0d against the error pattern, %0d encoded",
               test, checks, keys_checked, patterns_checked, real_codewords);
      $display("kes %s: %0d sparse, %0d with length apart from the degree, %0d longer than t",
               test, sparse_checked, sparse_unreachable, sparse_long);
      $display("PASS");
    end else begin
      $error("kes %s: %0d of %0d checks failed", test, errors, checks);
    end
    $finish;
  end

endmodule
