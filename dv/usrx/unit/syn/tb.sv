// Unit test of olv_rs_syn against syndromes evaluated symbol by symbol
//
// Codewords are encoded here, hit with random symbol errors and sent with FEC-off segments and
// cut markers in between. The solver takes a set at most every SolverGap cycles, and the traffic
// is timed from that model so that the output register is free at every completion, which
// includes the tightest mix that the decoder must take.

module tb;
  import olv_usrx_pkg::*;

  localparam int unsigned SolverGap = 16;
  localparam int unsigned RandomBursts = 600;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned ParityBytes = 32;

  typedef logic [7:0] byte_t;
  typedef byte_t syn_set_t[NumSyn];

  typedef struct {
    syn_set_t    syndrome;
    int unsigned words;
    bit          undecoded;
    bit          clean;
    int unsigned ended;
  } expected_t;

  logic       clk;
  logic       rst_n;
  logic       word_valid;
  usrx_word_t word_in;
  logic       syn_valid;
  logic       syn_ready;
  usrx_syn_t  syn_out;

  olv_rs_syn #(
      .word_t(usrx_word_t),
      .syn_t (usrx_syn_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(word_valid),
      .word_in   (word_in),
      .syn_valid (syn_valid),
      .syn_ready (syn_ready),
      .syn_out   (syn_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Checks
  int unsigned errors;
  int unsigned checks;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%0t: %s", $time, what);
    end
  endtask

  // GF(2^8) by log tables, x^8 + x^4 + x^3 + x^2 + 1
  int unsigned gf_exp[510];
  int unsigned gf_log[256];

  function automatic byte_t gmul(input byte_t a, input byte_t b);
    if (a == 0 || b == 0) return 8'h00;
    return byte_t'(gf_exp[gf_log[a]+gf_log[b]]);
  endfunction

  function automatic byte_t alpha(input int unsigned power);
    return byte_t'(gf_exp[power%255]);
  endfunction

  // Generator with roots alpha^0 .. alpha^31, from degree 0
  byte_t generator[ParityBytes + 1];

  initial begin
    int unsigned value;
    value = 1;
    for (int power = 0; power < 255; power++) begin
      gf_exp[power] = value;
      gf_exp[power+255] = value;
      gf_log[value] = power;
      value = value << 1;
      if (value & 'h100) value ^= 'h11d;
    end
    generator = '{default: 8'h00};
    generator[0] = 8'h01;
    for (int root = 0; root < ParityBytes; root++) begin
      for (int degree = root + 1; degree > 0; degree--) begin
        generator[degree] = generator[degree-1] ^ gmul(generator[degree], alpha(root));
      end
      generator[0] = gmul(generator[0], alpha(root));
    end
  end

  // Systematic encoder; bytes in line order, the first is the highest degree
  function automatic void encode(input byte_t data[], output byte_t codeword[]);
    byte_t remainder[ParityBytes];
    byte_t feedback;
    remainder = '{default: 8'h00};
    foreach (data[index]) begin
      feedback = data[index] ^ remainder[ParityBytes-1];
      for (int degree = ParityBytes - 1; degree > 0; degree--) begin
        remainder[degree] = remainder[degree-1] ^ gmul(feedback, generator[degree]);
      end
      remainder[0] = gmul(feedback, generator[0]);
    end
    codeword = new[data.size() + ParityBytes];
    foreach (data[index]) codeword[index] = data[index];
    for (int index = 0; index < ParityBytes; index++) begin
      codeword[data.size()+index] = remainder[ParityBytes-1-index];
    end
  endfunction

  // r(alpha^j) term by term
  function automatic syn_set_t evaluate(input byte_t received[]);
    syn_set_t result;
    int unsigned count;
    count = received.size();
    for (int j = 0; j < NumSyn; j++) begin
      result[j] = 8'h00;
      for (int index = 0; index < count; index++) begin
        if (received[index] != 0) begin
          result[j] ^= alpha((gf_log[received[index]] + j * (count - 1 - index)) % 255);
        end
      end
    end
    return result;
  endfunction

  // Solver model and output check
  expected_t   expected          [$];
  int unsigned cycle;
  int unsigned next_take;
  int unsigned taken;
  int unsigned taken_undecoded;
  int unsigned taken_clean;
  int unsigned fec_words;
  int unsigned max_wait;
  int unsigned tight_completions;

  // The cycle of the next take, predicted from the completions and the solver gap
  int unsigned predicted_take;
  int unsigned inserted_waits;

  always @(negedge clk) begin
    syn_ready <= rst_n && cycle >= next_take;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (syn_valid && syn_ready) begin
        expected_t item;
        check(expected.size() != 0, "set without a codeword");
        if (expected.size() != 0) begin
          item = expected.pop_front();
          for (int j = 0; j < NumSyn; j++) begin
            check(syn_out.syndrome[j] == item.syndrome[j], $sformatf(
                  "set %0d syndrome %0d: got %h, expected %h",
                  taken,
                  j,
                  syn_out.syndrome[j],
                  item.syndrome[j]
                  ));
          end
          check(32'(syn_out.words) == item.words, $sformatf(
                "set %0d: words %0d, expected %0d", taken, syn_out.words, item.words));
          check(syn_out.undecoded == item.undecoded, $sformatf(
                "set %0d: undecoded %0b", taken, syn_out.undecoded));
          if (cycle - item.ended > max_wait) max_wait = cycle - item.ended;
          if (item.undecoded) taken_undecoded++;
          if (item.clean) taken_clean++;
        end
        taken++;
        next_take = cycle + SolverGap;
      end
      if (word_valid && word_in.has_data && word_in.fec) fec_words++;
      if (syn_valid && syn_ready && word_valid && word_in.cw_last && word_in.fec)
        tight_completions++;
      cycle++;
    end
  end

  // Stimulus
  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      word_valid = 1'b0;
      word_in = '0;
    end
  endtask

  task automatic send(input usrx_word_t word);
    @(negedge clk);
    word_valid = 1'b1;
    word_in = word;
  endtask

  // A set that completes in cycle `ended`; returns when the solver will take it
  function automatic void complete_at(input int unsigned ended);
    int unsigned take;
    take = ended + 1;
    if (predicted_take + SolverGap > take) take = predicted_take + SolverGap;
    predicted_take = take;
  endfunction

  // Idle until a completion `ahead` cycles after the next one finds the output register free
  task automatic wait_for_free(input int unsigned ahead);
    while (cycle + ahead + 1 < predicted_take) begin
      idle(1);
      inserted_waits++;
    end
  endtask

  // One FEC codeword of `words` words, cut after `keep` words when keep < words, with a
  // chance of a one-cycle hole before any word
  task automatic send_codeword(input int unsigned words, input int unsigned keep,
                               input int unsigned error_count, input bit first_of_burst,
                               input bit last_of_burst, input int unsigned hole_percent);
    byte_t       data       [];
    byte_t       codeword   [];
    byte_t       received   [];
    usrx_word_t  word;
    expected_t   item;
    int unsigned data_words;
    int unsigned sent;
    bit          cut;
    data_words = words - CwParityWords;
    cut = keep < words;
    data = new[data_words * SymbolsPerWord];
    foreach (data[index]) data[index] = byte_t'($urandom());
    encode(data, codeword);
    received = codeword;
    for (int error = 0; error < int'(error_count); error++) begin
      received[$urandom_range(received.size()-1)] ^= byte_t'($urandom_range(255, 1));
    end

    // The codeword ends `keep` cycles from its start, or one later with its cut marker
    wait_for_free(keep - 1 + (cut ? 1 : 0));

    sent = 0;
    for (int index = 0; index < int'(keep); index++) begin
      if (index != 0 && $urandom_range(99) < hole_percent) begin
        idle(1);
      end
      if (index == int'(keep) - 1) begin
        wait_for_free(cut ? 1 : 0);
      end
      word = '0;
      word.data = {
        received[4*index], received[4*index+1], received[4*index+2], received[4*index+3]
      };
      word.has_data = 1'b1;
      word.fec = 1'b1;
      word.cw_first = (index == 0);
      word.cw_last = !cut && index == int'(words) - 1;
      word.parity = index >= int'(data_words);
      word.burst_first = first_of_burst && index == 0;
      word.burst_last = last_of_burst && word.cw_last;
      send(word);
      sent++;
    end
    if (cut) begin
      word = '0;
      word.fec = 1'b1;
      word.cw_last = 1'b1;
      word.burst_last = 1'b1;
      word.cut = 1'b1;
      send(word);
    end

    received = new[keep * SymbolsPerWord] (received);
    item.syndrome = evaluate(received);
    item.words = keep;
    item.undecoded = cut;
    item.clean = !cut && error_count == 0;
    item.ended = cycle;
    if (item.clean) begin
      for (int j = 0; j < NumSyn; j++) begin
        check(item.syndrome[j] == 0, "reference: clean codeword with a non-zero syndrome");
      end
    end
    expected.push_back(item);
    complete_at(cycle);
  endtask

  // FEC-off segment of up to 54 words, optionally cut, which must leave no set
  task automatic send_segment(input int unsigned words, input bit first_of_burst,
                              input bit last_of_burst, input int unsigned cut_after);
    usrx_word_t word;
    for (int index = 0; index < int'(words); index++) begin
      if (cut_after != 0 && index == int'(cut_after)) begin
        word = '0;
        word.cw_last = 1'b1;
        word.burst_last = 1'b1;
        word.cut = 1'b1;
        send(word);
        return;
      end
      word = '0;
      word.data = $urandom();
      word.has_data = 1'b1;
      word.cw_first = (index == 0);
      word.cw_last = index == int'(words) - 1;
      word.burst_first = first_of_burst && index == 0;
      word.burst_last = last_of_burst && word.cw_last;
      send(word);
    end
  endtask

  // A marker with no open codeword
  task automatic send_marker();
    usrx_word_t word;
    word = '0;
    word.fec = 1'b1;
    word.burst_last = 1'b1;
    word.cut = 1'b1;
    send(word);
  endtask

  function automatic int unsigned random_errors();
    case ($urandom_range(
        3
    ))
      0: return 0;
      1: return $urandom_range(3, 1);
      2: return $urandom_range(16, 4);
      default: return $urandom_range(40, 17);
    endcase
  endfunction

  // Worst mix: a full codeword, a 9-word one right behind it, then 11-word bursts 17 apart
  task automatic worst_mix();
    int unsigned waits_before;
    waits_before = inserted_waits;
    send_codeword(CwWords, CwWords, random_errors(), 1'b1, 1'b0, 0);
    send_codeword(9, 9, random_errors(), 1'b0, 1'b1, 0);
    repeat (8) begin
      idle(6);
      send_codeword(11, 11, random_errors(), 1'b1, 1'b1, 0);
    end
    check(inserted_waits == waits_before, "the worst mix needed extra idle cycles");
  endtask

  initial begin
    int unsigned waited;
    int unsigned bursts;
    errors = 0;
    checks = 0;
    cycle = 0;
    next_take = 0;
    predicted_take = 0;
    inserted_waits = 0;
    taken = 0;
    taken_undecoded = 0;
    taken_clean = 0;
    fec_words = 0;
    max_wait = 0;
    tight_completions = 0;
    rst_n = 1'b0;
    word_valid = 1'b0;
    word_in = '0;
    syn_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(20);

    // The solver is idle at the start of each mix
    worst_mix();
    idle(40);
    predicted_take = cycle;
    worst_mix();

    // Random bursts: FEC with codewords back to back, FEC-off, and cut ones
    bursts = 0;
    repeat (RandomBursts) begin
      int unsigned kind;
      int unsigned count;
      kind  = $urandom_range(9);
      count = $urandom_range(3, 1);
      if (kind < 6) begin
        for (int index = 0; index < int'(count); index++) begin
          int unsigned words;
          int unsigned keep;
          bit          cut;
          words = $urandom_range(CwWords, 9);
          cut   = (kind == 5) && index == int'(count) - 1;
          keep  = cut ? $urandom_range(words - 1, 1) : words;
          send_codeword(words, keep, random_errors(), index == 0, !cut && index == int'(count) - 1,
                        (kind == 4) ? 10 : 0);
        end
      end else if (kind < 8) begin
        for (int index = 0; index < int'(count); index++) begin
          int unsigned words;
          words = (index == int'(count) - 1) ? $urandom_range(CwDataWords, 1) : CwDataWords;
          send_segment(words, index == 0, index == int'(count) - 1,
                       (kind == 7 && index == int'(count) - 1) ? $urandom_range(words, 0) : 0);
        end
      end else if (kind == 8) begin
        send_codeword(CwWords, CwWords, random_errors(), 1'b1, 1'b0, 0);
        send_marker();
      end else begin
        send_codeword($urandom_range(CwWords, 9), 1, 0, 1'b1, 1'b0, 0);
      end
      if ($urandom_range(3) != 0) idle($urandom_range(6, 1));
      bursts++;
    end

    waited = 0;
    while (expected.size() != 0) begin
      idle(1);
      waited++;
      if (waited > WatchdogCycles) $fatal(1, "watchdog: %0d sets never came", expected.size());
    end
    idle(40);
    check(!syn_valid, "set left over at the end");
    check(taken_undecoded > 10 && taken_clean > 10, $sformatf(
          "too few cut (%0d) or clean (%0d) codewords", taken_undecoded, taken_clean));
    check(tight_completions != 0, $sformatf(
          "only %0d sets completed as one was taken", tight_completions));
    $display("%0d sets (%0d cut, %0d clean), %0d FEC words, %0d completions in a take cycle",
             taken, taken_undecoded, taken_clean, fec_words, tight_completions);
    $display("longest wait %0d cycles, %0d idle cycles inserted, %0d checks", max_wait,
             inserted_waits, checks);
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("PASS");
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles * 4);
    $fatal(1, "watchdog: simulation ran too long");
  end

endmodule
