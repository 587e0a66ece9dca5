// Unit test of olv_rs_syn against syndromes evaluated symbol by symbol

module tb;
  import olv_usrx_pkg::*;

  localparam int unsigned SolverGap = 16;
  localparam int unsigned RandomBursts = 600;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned ParityBytes = 32;
  localparam int unsigned MinGap = 6;
  localparam int unsigned Random = 32'hffff_ffff;

  typedef logic [7:0] byte_t;
  typedef byte_t syn_set_t[NumSyn];

  typedef struct {
    syn_set_t    syndrome;
    int unsigned words;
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
  expected_t   expected      [$];
  int unsigned cycle;
  int unsigned next_take;
  int unsigned taken;
  int unsigned taken_clean;
  int unsigned cut_codewords;
  int unsigned boundary_cuts;
  int unsigned fec_words;
  int unsigned max_wait;

  // The solver takes a set as soon as it can, and then no other for SolverGap cycles
  always @(negedge clk) begin
    syn_ready <= rst_n && cycle >= next_take;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (word_valid && word_in.has_data && word_in.fec && word_in.cw_last) begin
        check(!syn_valid || syn_ready, $sformatf(
              "set %0d completed with the output register still full", taken + expected.size()));
      end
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

          // A 9-word codeword right behind a full one waits 8 cycles, and nothing waits longer
          check(cycle - item.ended <= 8, $sformatf(
                "set %0d taken %0d cycles after its codeword ended", taken, cycle - item.ended));
          if (cycle - item.ended > max_wait) max_wait = cycle - item.ended;
          if (item.clean) taken_clean++;
        end
        check(!syn_out.undecoded, $sformatf("set %0d marked undecoded", taken));
        taken++;
        next_take = cycle + SolverGap;
      end
      if (word_valid && word_in.has_data && word_in.fec) fec_words++;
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

  task automatic send_marker(input bit fec, input bit open);
    usrx_word_t word;
    word = '0;
    word.fec = fec;
    word.cw_last = open;
    word.burst_last = 1'b1;
    word.cut = 1'b1;
    send(word);
  endtask

  // Gap of `gap` cycles without data ahead of the next start, with the cut marker somewhere in it
  task automatic end_burst(input bit cut, input bit fec, input bit open, input int unsigned gap);
    int unsigned marker_at;
    marker_at = $urandom_range(gap - 1);
    for (int index = 0; index < int'(gap); index++) begin
      if (cut && index == int'(marker_at)) send_marker(fec, open);
      else idle(1);
    end
  endtask

  function automatic int unsigned random_gap();
    return MinGap + (($urandom_range(2) == 0) ? 0 : $urandom_range(6));
  endfunction

  // First `keep` words of a FEC codeword of `words` words, with a chance of a one-cycle hole
  // before any word but the first. Only a whole codeword expects a set.
  task automatic send_codeword(input int unsigned words, input int unsigned keep,
                               input int unsigned error_count, input bit first_of_burst,
                               input bit last_of_burst, input int unsigned hole_percent);
    byte_t       data       [];
    byte_t       codeword   [];
    byte_t       received   [];
    usrx_word_t  word;
    expected_t   item;
    int unsigned data_words;
    data_words = words - CwParityWords;
    data = new[data_words * SymbolsPerWord];
    foreach (data[index]) data[index] = byte_t'($urandom());
    encode(data, codeword);
    received = codeword;
    for (int error = 0; error < int'(error_count); error++) begin
      received[$urandom_range(received.size()-1)] ^= byte_t'($urandom_range(255, 1));
    end

    for (int index = 0; index < int'(keep); index++) begin
      if (index != 0 && $urandom_range(99) < hole_percent) idle(1);
      word = '0;
      word.data = {
        received[4*index], received[4*index+1], received[4*index+2], received[4*index+3]
      };
      word.has_data = 1'b1;
      word.fec = 1'b1;
      word.cw_first = (index == 0);
      word.cw_last = index == int'(words) - 1;
      word.parity = index >= int'(data_words);
      word.burst_first = first_of_burst && index == 0;
      word.burst_last = last_of_burst && word.cw_last;
      send(word);
    end

    if (keep == words) begin
      item.syndrome = evaluate(received);
      item.words = words;
      item.clean = error_count == 0;
      item.ended = cycle;
      if (item.clean) begin
        for (int j = 0; j < NumSyn; j++) begin
          check(item.syndrome[j] == 0, "reference: clean codeword with a non-zero syndrome");
        end
      end
      expected.push_back(item);
    end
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

  function automatic int unsigned line_words(input bit fec, input int unsigned data_words);
    return data_words + (fec ? CwParityWords * ((data_words + CwDataWords - 1) / CwDataWords) : 0);
  endfunction

  // FEC burst of `data_words` data words, cut after `keep` line words unless keep is 0
  task automatic send_fec_burst(input int unsigned data_words, input int unsigned keep,
                                input int unsigned error_count, input int unsigned hole_percent,
                                input int unsigned gap);
    int unsigned remaining;
    int unsigned sent;
    bit          cut;
    bit          open;
    cut = keep != 0;
    if (cut && keep >= line_words(1'b1, data_words)) $fatal(1, "test bug: cut past the burst");
    remaining = data_words;
    sent = 0;
    open = 1'b0;
    while (remaining != 0 && !(cut && sent == keep)) begin
      int unsigned chunk;
      int unsigned words;
      int unsigned received;
      chunk = (remaining > CwDataWords) ? CwDataWords : remaining;
      remaining -= chunk;
      words = chunk + CwParityWords;
      received = (cut && keep - sent < words) ? keep - sent : words;
      send_codeword(words, received, (error_count == Random) ? random_errors() : error_count,
                    sent == 0, !cut && remaining == 0, hole_percent);
      sent += received;
      open = received < words;
    end
    if (cut && open) cut_codewords++;
    if (cut && !open) boundary_cuts++;
    end_burst(cut, 1'b1, open, gap);
  endtask

  // FEC-off burst in segments of up to 54 words, which must leave no set
  task automatic send_plain_burst(input int unsigned data_words, input int unsigned keep,
                                  input int unsigned gap);
    usrx_word_t word;
    bit         cut;
    bit         open;
    cut  = keep != 0;
    open = 1'b0;
    for (int index = 0; index < int'(data_words); index++) begin
      if (cut && index == int'(keep)) break;
      word = '0;
      word.data = $urandom();
      word.has_data = 1'b1;
      word.cw_first = index % CwDataWords == 0;
      word.cw_last = index % CwDataWords == CwDataWords - 1 || index == int'(data_words) - 1;
      word.burst_first = index == 0;
      word.burst_last = !cut && index == int'(data_words) - 1;
      send(word);
      open = !word.cw_last;
    end
    end_burst(cut, 1'b0, open, gap);
  endtask

  function automatic int unsigned random_data_words();
    case ($urandom_range(
        5
    ))
      0: return $urandom_range(4, 2);
      1: return $urandom_range(CwDataWords, 5);
      2: return CwDataWords;
      3: return $urandom_range(2 * CwDataWords + 3, CwDataWords + 1);
      default: return $urandom_range(300, 2);
    endcase
  endfunction

  // Wait for the decoder to empty and compare what was taken
  task automatic settle(input int unsigned sets_before, input int unsigned sets_sent,
                        input string name);
    int unsigned waited;
    waited = 0;
    while (expected.size() != 0 || syn_valid) begin
      idle(1);
      waited++;
      if (waited > WatchdogCycles) $fatal(1, "watchdog: %0d sets never came", expected.size());
    end
    check(taken - sets_before == sets_sent, $sformatf(
          "%s: %0d sets, expected %0d", name, taken - sets_before, sets_sent));
  endtask

  // A full codeword with a 9-word one right behind it, then the shortest bursts at the minimum gap
  task automatic worst_mix();
    int unsigned sets_before;
    sets_before = taken;
    send_fec_burst(CwDataWords + 1, 0, Random, 0, MinGap);
    repeat (8) send_fec_burst(2, 0, Random, 0, MinGap);
    settle(sets_before, 10, "worst mix");
  endtask

  // Three bursts cut after one word, 7 cycles apart, while a set still waits for the solver
  task automatic truncated_run();
    int unsigned sets_before;
    sets_before = taken;
    send_fec_burst(CwDataWords + 1, 0, Random, 0, MinGap);
    repeat (3) send_fec_burst(CwDataWords, 1, 0, 0, MinGap);
    send_fec_burst(2, 0, Random, 0, MinGap);
    repeat (3) send_fec_burst($urandom_range(CwDataWords, 2), $urandom_range(3, 1), 0, 0, MinGap);
    send_fec_burst(2, 0, Random, 0, MinGap);
    settle(sets_before, 4, "truncated run");
  endtask

  // A codeword cut in its parity between two complete ones with errors
  task automatic undecoded_between();
    int unsigned sets_before;
    sets_before = taken;
    send_fec_burst(20, 0, 9, 0, MinGap);
    send_fec_burst(40, 40 + 4, 7, 0, MinGap);
    send_fec_burst(30, 0, 12, 0, MinGap);
    send_fec_burst(CwDataWords + 30, CwWords + 12, 5, 0, MinGap);
    send_fec_burst(2, 0, 16, 0, MinGap);
    settle(sets_before, 4, "undecoded between decoded");
  endtask

  // Markers with no open codeword or segment
  task automatic boundary_cut();
    int unsigned sets_before;
    sets_before = taken;
    send_fec_burst(CwDataWords + 20, CwWords, 3, 0, MinGap);
    send_fec_burst(2 * CwDataWords + 1, 2 * CwWords, Random, 0, MinGap);
    send_plain_burst(CwDataWords + 5, CwDataWords, MinGap);
    send_fec_burst(2, 0, 4, 0, MinGap);
    settle(sets_before, 4, "cut on a boundary");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    next_take = 0;
    taken = 0;
    taken_clean = 0;
    cut_codewords = 0;
    boundary_cuts = 0;
    fec_words = 0;
    max_wait = 0;
    rst_n = 1'b0;
    word_valid = 1'b0;
    word_in = '0;
    syn_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(20);

    // Directed cases, each from an idle solver
    worst_mix();
    truncated_run();
    undecoded_between();
    boundary_cut();
    worst_mix();

    // Random bursts at gaps from the minimum, some cut anywhere or on a boundary
    repeat (RandomBursts) begin
      int unsigned kind;
      int unsigned data_words;
      int unsigned total;
      int unsigned hole_percent;
      kind = $urandom_range(9);
      data_words = random_data_words();
      total = line_words(1'b1, data_words);
      hole_percent = ($urandom_range(4) == 0) ? 10 : 0;
      case (kind)
        0, 1, 2, 3: send_fec_burst(data_words, 0, Random, hole_percent, random_gap());
        4, 5:
        send_fec_burst(data_words, $urandom_range(total - 1, 1), Random, hole_percent,
                       random_gap());
        6: begin
          if (data_words > CwDataWords) begin
            send_fec_burst(data_words, CwWords * $urandom_range((data_words - 1) / CwDataWords, 1),
                           Random, hole_percent, random_gap());
          end else begin
            send_fec_burst(data_words, 0, Random, hole_percent, random_gap());
          end
        end
        7:
        send_plain_burst(data_words, ($urandom_range(1) == 0) ? 0 : $urandom_range(data_words, 1),
                         random_gap());
        8: begin
          repeat ($urandom_range(4, 2)) begin
              send_fec_burst(data_words, $urandom_range(3, 1), 0, 0, MinGap);
              end
        end
        default:
        send_fec_burst(($urandom_range(1) == 0) ? 2 : CwDataWords + 1, 0, Random, 0, MinGap);
      endcase
    end
    settle(taken, expected.size(), "random");

    idle(40);
    check(!syn_valid, "set left over at the end");
    check(cut_codewords > 20 && boundary_cuts > 5 && taken_clean > 10, $sformatf(
          "too few cut (%0d), boundary cut (%0d) or clean (%0d) codewords",
          cut_codewords,
          boundary_cuts,
          taken_clean
          ));
    check(max_wait == 8, $sformatf("longest wait %0d cycles, expected 8", max_wait));
    $display("%0d sets (%0d clean), %0d cut codewords, %0d cuts on a boundary, %0d FEC words",
             taken, taken_clean, cut_codewords, boundary_cuts, fec_words);
    $display("longest wait %0d cycles, %0d checks", max_wait, checks);
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("PASS");
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles * 4);
    $fatal(1, "watchdog: simulation ran too long");
  end

endmodule
