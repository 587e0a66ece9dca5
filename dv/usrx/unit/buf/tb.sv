// Unit test of olv_rs_buf with a behavioural search side

module tb;
  import olv_usrx_pkg::*;

  localparam usrx_config_t Config = UsrxDefaultConfig;
  localparam int unsigned Depth = Config.buf_depth;
  localparam int unsigned RandomBursts = 400;
  localparam int unsigned LongCodewords = 70;
  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned Never = 32'hffff_ffff;
  localparam int unsigned Random = 32'hffff_ffff;
  localparam int unsigned MinGap = 6;
  localparam int unsigned OutBeats = 4;
  localparam int unsigned RingDepth = 4096;

  // Outcome of a FEC codeword
  localparam int unsigned ForceNone = 0;
  localparam int unsigned ForceErrors = 1;
  localparam int unsigned ForceFailed = 2;

  // One FEC codeword as the search side sees it
  class codeword_c;
    int unsigned        id;
    int unsigned        data_count;
    int unsigned        done_time;
    bit                 failed;
    bit                 undecoded;
    int unsigned        symbols;
    int unsigned        entry_word   [$];
    logic        [31:0] entry_pattern[$];
    int unsigned        first_beat;
    int unsigned        last_beat;
    int unsigned        first_sent;
    int unsigned        last_sent;
  endclass

  typedef struct {
    usrx_data_t beat;
    codeword_c  codeword;
  } expected_t;

  logic           clk;
  logic           rst_n;
  logic           word_valid;
  usrx_word_t     word_in;
  usrx_head_t     head_in;
  usrx_head_req_t head_req;
  logic           data_valid;
  logic           data_ready;
  usrx_data_t     data_out;

  olv_rs_buf #(
      .Config    (Config),
      .word_t    (usrx_word_t),
      .data_t    (usrx_data_t),
      .head_t    (usrx_head_t),
      .head_req_t(usrx_head_req_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(word_valid),
      .word_in   (word_in),
      .head_in   (head_in),
      .head_req  (head_req),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data_out  (data_out)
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

  // Model state
  codeword_c searched[$];
  codeword_c long_run[$];
  codeword_c streamed[$];
  expected_t expected[$];
  int unsigned cycle;
  int unsigned stored_sent;
  int unsigned data_beats;
  int unsigned model_occupancy;
  int unsigned model_high;
  int unsigned last_done;
  int unsigned ready_percent;
  int unsigned ready_pulse;
  int unsigned next_id;
  codeword_c last_codeword;

  // Expected beats by arrival, for the concurrent in-order check
  usrx_data_t expected_ring[RingDepth];
  int unsigned items_in;
  int unsigned items_out;

  // Tallies
  int unsigned beats;
  int unsigned markers;
  int unsigned pops;
  int unsigned frees;
  int unsigned corrected_words;
  int unsigned damaged_words;
  int unsigned full_rate_checked;
  int unsigned stalled_cycles;
  int unsigned back_to_back;
  int unsigned long_high;
  int unsigned stream_first;
  int unsigned stream_last;
  int unsigned undecoded_codewords;
  int unsigned near_full_stalls;

  // Search side: the oldest codeword not yet freed and its top entry
  always @(negedge clk) begin
    head_in = '0;
    if (searched.size() != 0 && cycle >= searched[0].done_time) begin
      head_in.done = 1'b1;
      head_in.failed = searched[0].failed;
      head_in.symbols = SymCountW'(searched[0].symbols);
      if (searched[0].entry_word.size() != 0) begin
        head_in.top_valid = 1'b1;
        head_in.top_word = WordIdxW'(searched[0].entry_word[0]);
        head_in.top_pattern = searched[0].entry_pattern[0];
      end
    end
    data_ready = ($urandom_range(99) < ready_percent) || cycle == ready_pulse;
  end

  // Pops, frees and output beats
  always @(posedge clk) begin
    if (rst_n) begin
      if (head_req.pop) begin
        pops++;
        check(head_req.free == 1'b0, "pop and free together");
        check(searched.size() != 0 && head_in.done && head_in.top_valid, "pop without a top entry");
        if (searched.size() != 0 && searched[0].entry_word.size() != 0) begin
          check(searched[0].entry_word[0] < searched[0].data_count - 1, $sformatf(
                "codeword %0d: popped word %0d of %0d data words",
                searched[0].id,
                searched[0].entry_word[0],
                searched[0].data_count
                ));
          void'(searched[0].entry_word.pop_front());
          void'(searched[0].entry_pattern.pop_front());
        end
      end
      if (head_req.free) begin
        frees++;
        check(searched.size() != 0 && head_in.done, "free before done");
        if (searched.size() != 0) begin
          // Only the last data word and parity words may still be on the stack
          foreach (searched[0].entry_word[entry]) begin
            check(searched[0].entry_word[entry] >= searched[0].data_count - 1, $sformatf(
                  "codeword %0d freed with word %0d never popped",
                  searched[0].id,
                  searched[0].entry_word[entry]
                  ));
          end
          void'(searched.pop_front());
        end
      end
      if (data_valid && data_ready) begin
        expected_t item;
        check(expected.size() != 0, "beat with nothing expected");
        if (expected.size() != 0) begin
          item = expected.pop_front();
          check(data_out == item.beat, $sformatf(
                "beat %0d: got %p, expected %p", beats, data_out, item.beat));
          if (item.codeword != null) begin
            if (item.codeword.first_beat == Never) item.codeword.first_beat = cycle;
            item.codeword.last_beat = cycle;
          end
          if (item.beat.has_data) data_beats++;
          else markers++;
        end
        beats++;
        items_out <= items_out + 1;
      end
      if (data_valid && !data_ready) stalled_cycles++;

      // A read held back by a write to its RAM row while the ring is one word short of full
      if (u_dut.item_data && u_dut.credit && u_dut.conflict && 32'(u_dut.occupancy) == Depth - 1)
        near_full_stalls++;
      model_occupancy = stored_sent - data_beats;
      if (model_occupancy > model_high) model_high = model_occupancy;
      if (long_run.size() != 0 && model_occupancy > long_high) long_high = model_occupancy;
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
    if (word.has_data && !word.parity) stored_sent++;
  endtask

  task automatic expect_beat(input expected_t item);
    check(items_in - items_out < RingDepth, "expected beats overran their ring");
    expected.push_back(item);
    expected_ring[items_in%RingDepth] = item.beat;
    items_in++;
  endtask

  // Outcome and error stack of a FEC codeword of `data_count` data words
  function automatic codeword_c new_codeword(input int unsigned data_count, input bit undecoded,
                                             input int unsigned force_outcome);
    codeword_c   codeword;
    int unsigned words;
    codeword = new();
    codeword.id = next_id++;
    codeword.data_count = data_count;
    codeword.done_time = Never;
    codeword.first_beat = Never;
    codeword.undecoded = undecoded;
    codeword.failed = !undecoded && (force_outcome == ForceFailed ||
        (force_outcome == ForceNone && $urandom_range(99) < 15));
    codeword.symbols = 0;
    words = data_count + CwParityWords;
    if (!undecoded && !codeword.failed) begin
      for (int word = 0; word < int'(words); word++) begin
        if (($urandom_range(
                99
            ) < 12 || (force_outcome == ForceErrors && word % 3 == 0)) &&
                codeword.symbols < 13) begin
          logic [31:0] pattern;
          pattern = $urandom();
          for (int lane = 0; lane < 4; lane++) begin
            if ($urandom_range(1) == 0) pattern[8*lane+:8] = 8'h00;
          end
          if (pattern == 0) pattern[7:0] = 8'h01;
          for (int lane = 0; lane < 4; lane++) begin
            if (pattern[8*lane+:8] != 0) codeword.symbols++;
          end
          codeword.entry_word.push_back(word);
          codeword.entry_pattern.push_back(pattern);
        end
      end
    end
    return codeword;
  endfunction

  function automatic logic [31:0] pattern_of(input codeword_c codeword, input int unsigned word);
    foreach (codeword.entry_word[entry]) begin
      if (codeword.entry_word[entry] == word) return codeword.entry_pattern[entry];
    end
    return '0;
  endfunction

  // The search finishes some time after the codeword ends, in order
  task automatic set_done(input codeword_c codeword, input int unsigned latency_low,
                          input int unsigned latency_high);
    int unsigned done;
    done = cycle + $urandom_range(latency_high, latency_low);
    if (done <= last_done) done = last_done + 1;
    codeword.done_time = done;
    last_done = done;
  endtask

  // A burst of `data_words` data words, cut after `keep` line words when keep is not zero
  task automatic send_burst(input bit fec, input int unsigned data_words, input int unsigned keep,
                            input int unsigned hole_percent, input int unsigned latency_low,
                            input int unsigned latency_high, input bit full_rate,
                            input int unsigned marker_delay = Random,
                            input int unsigned force_outcome = ForceNone);
    int unsigned total;
    int unsigned sent;
    int unsigned remaining;
    int unsigned data_seen;
    bit          cut;
    bit          open;
    codeword_c   open_codeword;
    usrx_word_t  word;

    total = 0;
    remaining = data_words;
    while (remaining != 0) begin
      int unsigned chunk;
      chunk = (remaining > CwDataWords) ? CwDataWords : remaining;
      total += chunk + (fec ? CwParityWords : 0);
      remaining -= chunk;
    end
    cut = keep != 0 && keep < total;
    sent = 0;
    data_seen = 0;
    open = 1'b0;
    remaining = data_words;

    while (remaining != 0 && !(cut && sent == keep)) begin
      int unsigned chunk;
      int unsigned received;
      int unsigned line_words;
      bit          last_chunk;
      bit          codeword_cut;
      codeword_c   codeword;
      chunk = (remaining > CwDataWords) ? CwDataWords : remaining;
      remaining -= chunk;
      last_chunk = remaining == 0;
      line_words = chunk + (fec ? CwParityWords : 0);
      received = (cut && keep - sent < line_words) ? keep - sent : line_words;
      codeword_cut = received < line_words;
      if (fec) begin
        codeword = new_codeword(received < chunk ? received : chunk, codeword_cut, force_outcome);
        if (codeword_cut) undecoded_codewords++;
        else searched.push_back(codeword);
      end else begin
        codeword = new();
        codeword.data_count = received;
        codeword.first_beat = Never;
        if (full_rate) streamed.push_back(codeword);
      end

      for (int index = 0; index < int'(received); index++) begin
        bit is_data;
        bit last_data;
        is_data   = index < int'(chunk);
        last_data = index == int'((received < chunk ? received : chunk)) - 1;
        if (index != 0 && $urandom_range(99) < hole_percent) idle(1);
        word = '0;
        word.data = $urandom();
        word.has_data = 1'b1;
        word.cw_first = index == 0;
        word.cw_last = !codeword_cut && index == int'(line_words) - 1;
        word.parity = !is_data;
        word.fec = fec;
        word.burst_first = sent == 0;
        word.burst_last = !cut && last_chunk && word.cw_last;
        send(word);
        sent++;
        if (index == 0) codeword.first_sent = cycle;
        codeword.last_sent = cycle;
        if (word.cw_last && fec) set_done(codeword, latency_low, latency_high);

        // Expected beat
        if (is_data) begin
          expected_t item;
          logic [31:0] pattern;
          item.beat = '0;
          item.codeword = codeword;
          pattern = fec ? pattern_of(codeword, index) : '0;
          if (fec && (codeword.failed || codeword.undecoded)) pattern = '0;
          item.beat.data = word.data ^ pattern;
          item.beat.has_data = 1'b1;
          item.beat.err = fec && (codeword.failed || codeword.undecoded);
          item.beat.burst_first = data_seen == 0;
          if (last_data) begin
            item.beat.cw_end = 1'b1;
            item.beat.cw_fec = fec;
            item.beat.cw_failed = fec && codeword.failed;
            item.beat.cw_undecoded = fec && codeword.undecoded;
            item.beat.cw_symbols = fec ? SymCountW'(codeword.symbols) : '0;
            item.beat.burst_last = !cut && last_chunk;
          end
          if (pattern != 0) corrected_words++;
          if (item.beat.err) damaged_words++;
          expect_beat(item);
          data_seen++;
        end
      end
      open = codeword_cut;
      open_codeword = codeword;
      last_codeword = codeword;
      if (fec && full_rate) long_run.push_back(codeword);
    end

    // Cut marker, right behind the last word or a little later
    if (cut) begin
      expected_t item;
      if (marker_delay == Random) begin
        if ($urandom_range(1) == 0) idle($urandom_range(3, 1));
      end else begin
        idle(marker_delay);
      end
      word = '0;
      word.fec = fec;
      word.cw_last = open;
      word.burst_last = 1'b1;
      word.cut = 1'b1;
      send(word);

      // A segment cut open is closed by its marker
      if (open) open_codeword.last_sent = cycle;
      item.beat = '0;
      item.beat.burst_last = 1'b1;
      item.beat.cut = 1'b1;
      item.codeword = null;
      expect_beat(item);
    end
  endtask

  // Every beat leaves in arrival order, each once, as the search side corrected it
  olv_buf_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   data_valid && data_ready |->
                   items_out != items_in && data_out == expected_ring[items_out % RingDepth]);

  // Hold the next burst back while the buffer could not take it
  task automatic wait_for_room(input int unsigned words);
    while (stored_sent - data_beats + words + 8 > Depth) idle(1);
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    ready_percent = 100;
    while (expected.size() != 0 || searched.size() != 0) begin
      idle(1);
      waited++;
      if (waited > WatchdogCycles) begin
        $fatal(1, "watchdog: %0d beats and %0d codewords outstanding", expected.size(),
               searched.size());
      end
    end
  endtask

  function automatic int unsigned random_data_words();
    case ($urandom_range(
        5
    ))
      0: return $urandom_range(4, 1);
      1: return $urandom_range(CwDataWords, 5);
      2: return CwDataWords;
      3: return $urandom_range(2 * CwDataWords + 3, CwDataWords + 1);
      default: return $urandom_range(300, 2);
    endcase
  endfunction

  // Bursts cut after one word, 7 cycles from start to start, first with nothing searched and
  // then behind a codeword whose search takes long
  task automatic truncated_run();
    codeword_c slow;
    codeword_c fast;
    repeat (3) begin
      send_burst(1'b1, CwDataWords, 1, 0, 0, 0, 1'b0, 0);
      idle(MinGap - 1);
    end
    drain();

    send_burst(1'b1, CwDataWords + 2, 0, 0, 200, 200, 1'b0, Random, ForceErrors);
    slow = last_codeword;
    idle(MinGap);
    repeat (3) begin
      send_burst(1'b1, CwDataWords, 1, 0, 0, 0, 1'b0, 0);
      idle(MinGap - 1);
    end
    send_burst(1'b1, 2, 0, 0, 20, 20, 1'b0, Random, ForceErrors);
    fast = last_codeword;
    drain();
    check(fast.first_beat > slow.last_beat, "truncated run: codeword released out of order");
  endtask

  // A codeword cut in its parity between two decoded codewords. It must follow the older one out
  // without waiting for the younger one's search, and must ignore the younger one's failure when
  // that search is already done.
  task automatic undecoded_between(input int unsigned younger_latency,
                                   input int unsigned younger_outcome);
    codeword_c older;
    codeword_c cut;
    codeword_c younger;
    send_burst(1'b1, 30, 0, 0, 60, 60, 1'b0, Random, ForceErrors);
    older = last_codeword;
    idle(MinGap);
    send_burst(1'b1, 40, 40 + 3, 0, 0, 0, 1'b0, Random);
    cut = last_codeword;
    idle(MinGap);
    send_burst(1'b1, 20, 0, 0, younger_latency, younger_latency, 1'b0, Random, younger_outcome);
    younger = last_codeword;
    drain();
    check(older.symbols != 0 && !older.failed, "undecoded between decoded: no errors set up");
    check(cut.first_beat > older.last_beat, "undecoded between decoded: released out of order");
    if (younger_latency > 100) begin
      check(cut.last_beat < younger.done_time, $sformatf(
            "undecoded between decoded: out in %0d to %0d, younger one done only in %0d",
            cut.first_beat,
            cut.last_beat,
            younger.done_time
            ));
    end else begin
      check(younger.done_time < cut.first_beat, "undecoded between decoded: younger one not done");
    end
  endtask

  // Hold the output until the ring is one word short of full, then let one beat out at a time
  // with a write at varying distances, so that a write meets the first read of its own row
  task automatic near_full();
    int unsigned fill;
    drain();
    ready_percent = 0;
    fill = Depth - 1 + OutBeats;
    while (stored_sent - data_beats < fill) begin
      int unsigned words;
      words = fill - (stored_sent - data_beats);
      if (words > 100) words = 100;
      send_burst(1'b0, words, 0, 0, 0, 0, 1'b0);
      idle(MinGap);
    end
    idle(20);
    check(32'(u_dut.occupancy) == Depth - 1, $sformatf(
          "near full: %0d words held, expected %0d", u_dut.occupancy, Depth - 1));
    for (int step = 0; step < 20; step++) begin
      ready_pulse = cycle + 1 + (step / 2) % 5;
      send_burst(1'b0, 1, 0, 0, 0, 0, 1'b0);
      idle(MinGap + 4);
    end
    ready_pulse = Never;
    drain();
    check(near_full_stalls != 0, "near full: no read met a write to its row");
  endtask

  initial begin
    int unsigned long_words;
    errors = 0;
    checks = 0;
    cycle = 0;
    stored_sent = 0;
    data_beats = 0;
    model_occupancy = 0;
    model_high = 0;
    last_done = 0;
    next_id = 0;
    beats = 0;
    markers = 0;
    pops = 0;
    frees = 0;
    corrected_words = 0;
    damaged_words = 0;
    full_rate_checked = 0;
    stalled_cycles = 0;
    back_to_back = 0;
    long_high = 0;
    stream_first = 0;
    stream_last = 0;
    undecoded_codewords = 0;
    near_full_stalls = 0;
    items_in = 0;
    items_out = 0;
    ready_percent = 100;
    ready_pulse = Never;
    rst_n = 1'b0;
    word_valid = 1'b0;
    word_in = '0;
    head_in = '0;
    data_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(10);

    // FEC-off bursts into an empty buffer stream out behind their writes
    for (int burst = 0; burst < 40; burst++) begin
      int unsigned data_words;
      data_words = $urandom_range(3 * CwDataWords, 1);
      send_burst(1'b0, data_words, ($urandom_range(3) == 0) ? $urandom_range(data_words, 1) : 0, 0,
                 0, 0, 1'b1);
      idle($urandom_range(12, 6));
    end
    drain();

    truncated_run();
    undecoded_between(300, ForceErrors);
    undecoded_between(1, ForceFailed);
    near_full();

    // Cuts on a codeword or segment boundary leave a marker on its own
    for (int burst = 0; burst < 8; burst++) begin
      send_burst(burst[0], CwDataWords + $urandom_range(20, 1), burst[0] ? CwWords : CwDataWords, 0,
                 12, 120, 1'b0);
      idle($urandom_range(12, 6));
    end

    // Random bursts, random readiness and search latency
    for (int burst = 0; burst < int'(RandomBursts); burst++) begin
      bit          fec;
      int unsigned data_words;
      int unsigned keep;
      if (burst % 50 == 0) ready_percent = $urandom_range(100, 40);
      fec = $urandom_range(99) < 60;
      data_words = random_data_words();
      keep = ($urandom_range(99) < 25) ? $urandom_range(data_words + 8, 1) : 0;
      wait_for_room(data_words);
      send_burst(fec, data_words, keep, ($urandom_range(3) == 0) ? 5 : 0, 12, ($urandom_range(4
                 ) == 0) ? 400 : 120, 1'b0);
      idle($urandom_range(12, 6));
    end

    // Long run of full codewords in bursts of eight, ready held high
    drain();
    long_words = 0;
    for (int burst = 0; burst < int'(LongCodewords / 8 + 1); burst++) begin
      send_burst(1'b1, 8 * CwDataWords, 0, 0, 30, 140, 1'b1);
      long_words += 8 * CwWords;
      idle(6);
    end

    drain();
    idle(20);

    // Streaming FEC-off segments
    foreach (streamed[index]) begin
      codeword_c segment;
      segment = streamed[index];
      // Two words committed, two cycles to read and one out of the FIFO; one more for a RAM row
      // shared with the write. The last word waits for whatever closes the segment.
      check(
          (segment.first_beat - segment.first_sent <= 6 ||
             segment.first_beat - segment.last_sent <= 6) &&
                segment.last_beat - segment.last_sent <= 6,
          $sformatf(
          "segment sent in cycles %0d to %0d came out in %0d to %0d",
          segment.first_sent,
          segment.last_sent,
          segment.first_beat,
          segment.last_beat
          ));
      if (segment.first_beat - segment.first_sent > stream_first) begin
        stream_first = segment.first_beat - segment.first_sent;
      end
      if (segment.last_beat - segment.last_sent > stream_last) begin
        stream_last = segment.last_beat - segment.last_sent;
      end
    end
    check(streamed.size() > 40, "too few streamed segments");

    // At the full rate a codeword comes out in consecutive cycles, and right behind the one
    // before when its search was done by the time that one's last word was read
    foreach (long_run[index]) begin
      codeword_c codeword;
      codeword = long_run[index];
      check(codeword.last_beat - codeword.first_beat == codeword.data_count - 1, $sformatf(
            "codeword %0d took cycles %0d to %0d",
            codeword.id,
            codeword.first_beat,
            codeword.last_beat
            ));
      full_rate_checked++;
      if (index != 0 && codeword.done_time + 2 <= long_run[index-1].last_beat) begin
        check(codeword.first_beat == long_run[index-1].last_beat + 1, $sformatf(
              "codeword %0d started in cycle %0d, %0d after the one before",
              codeword.id,
              codeword.first_beat,
              codeword.first_beat - long_run[index-1].last_beat
              ));
        back_to_back++;
      end
    end
    check(back_to_back > 10, $sformatf("only %0d codewords back to back", back_to_back));

    check(!data_valid, "beat left over at the end");
    check(pops != 0 && corrected_words != 0 && damaged_words != 0 && markers > 20, $sformatf(
          "too little variety: %0d pops, %0d corrected, %0d damaged, %0d markers",
          pops,
          corrected_words,
          damaged_words,
          markers
          ));
    check(long_words >= 3500, "long run too short");
    check(u_dut.occupancy_high <= Depth, $sformatf(
          "high-water mark %0d above %0d", u_dut.occupancy_high, Depth));
    check(32'(u_dut.occupancy_high) <= model_high && model_high <= 32'(u_dut.occupancy_high) + 5,
          $sformatf("high-water mark %0d, the model's %0d", u_dut.occupancy_high, model_high));
    $display("%0d beats (%0d markers), %0d frees, %0d pops, %0d corrected, %0d damaged", beats,
             markers, frees, pops, corrected_words, damaged_words);
    $display("high-water mark %0d words (model %0d), %0d stalled cycles", u_dut.occupancy_high,
             model_high, stalled_cycles);
    $display("long run: %0d codewords, %0d back to back, model high-water mark %0d words",
             full_rate_checked, back_to_back, long_high);
    $display("streamed segments: first beat at most %0d and last at most %0d cycles behind",
             stream_first, stream_last);
    check(undecoded_codewords > 20, $sformatf(
          "only %0d codewords closed by a cut", undecoded_codewords));
    $display("%0d codewords closed by a cut, %0d reads held back by a write near full",
             undecoded_codewords, near_full_stalls);
    $display("%0d checks", checks);
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("PASS");
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles * 2);
    $fatal(1, "watchdog: simulation ran too long");
  end

endmodule
