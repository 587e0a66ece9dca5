// Self-test of the line codes and the reference model of the upstream burst receiver
module tb;
  import olv_usrx_pkg::*;
  import olv_usrx_codec_pkg::*;
  import olv_usrx_model_pkg::*;

  localparam int MaxErrorsShown = 20;
  localparam int WatchdogCycles = 2_000_000;

  int checks;
  int failures;

  function automatic void fail(string message);
    failures++;
    if (failures <= MaxErrorsShown) $error("%s", message);
  endfunction

  function automatic void expect_int(string label, longint seen, longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: expected %0d, seen %0d", label, expected, seen));
  endfunction

  // Bit-serial reference codes written the long way
  function automatic logic [7:0] crc8_bytewise(byte unsigned bytes[$]);
    logic [7:0] crc = 0;
    foreach (bytes[i]) begin
      crc ^= bytes[i];
      for (int b = 0; b < 8; b++) crc = crc[7] ? {crc[6:0], 1'b0} ^ 8'h07 : {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic logic [11:0] long_division(logic [63:0] bits, int width);
    logic [75:0] dividend = 76'(bits) << 12;
    for (int i = width + 11; i >= 12; i--)
    if (dividend[i]) dividend ^= 76'(HecGenerator) << (i - 12);
    return dividend[11:0];
  endfunction

  function automatic sym_t gf_mul_slow(sym_t a, sym_t b);
    logic [8:0] x = {1'b0, a};
    sym_t result = 0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) result ^= x[7:0];
      x = x << 1;
      if (x[8]) x ^= 9'h11d;
    end
    return result;
  endfunction

  // Field arithmetic against shift-and-add
  task automatic test_field();
    sym_t a, b;
    gf_init();
    expect_int("alpha^255", gf_pow(255), 1);
    expect_int("alpha^8", gf_pow(8), 'h1d);
    for (int i = 0; i < 2000; i++) begin
      a = sym_t'($urandom());
      b = sym_t'($urandom());
      checks++;
      if (gf_mul(a, b) != gf_mul_slow(a, b)) fail($sformatf("gf_mul %02x %02x", a, b));
      if (a != 0) begin
        checks++;
        if (gf_mul(a, gf_inv(a)) != 1) fail($sformatf("gf_inv %02x", a));
      end
    end
  endtask

  task automatic test_rs_generator();
    sym_t generator[$] = rs_generator();
    expect_int("generator size", generator.size(), 33);
    expect_int("generator lead", generator[32], 1);
    for (int i = 0; i < 40; i++) begin
      checks++;
      if ((poly_eval(generator, gf_pow(i)) == 0) != (i < 32))
        fail($sformatf("generator at alpha^%0d", i));
    end
  endtask

  // Errors at distinct random symbols of a codeword; contiguous when clustered
  function automatic void add_errors(ref logic [31:0] words[$], input int count,
                                     input bit clustered);
    int positions[$];
    int length = words.size() * 4;
    int start = $urandom_range(length - count, 0);
    int position, word, lane;
    while (positions.size() < count) begin
      position = clustered ? start + positions.size() : $urandom_range(length - 1, 0);
      if (!(position inside {positions})) positions.push_back(position);
    end
    foreach (positions[i]) begin
      word = positions[i] / 4;
      lane = 3 - positions[i] % 4;
      words[word][8*lane+:8] ^= 8'($urandom_range(255, 1));
    end
  endfunction

  task automatic test_rs_codec(int trials);
    logic [31:0] data[$], parity[$], sent[$], received[$];
    sym_t symbols[$], syndromes[$];
    int data_words, errors, corrected, distance, ok_count, fail_count;
    bit ok;
    for (int trial = 0; trial < trials; trial++) begin
      data_words = (trial % 3 == 0) ? CwDataWords : $urandom_range(CwDataWords, 1);
      data.delete();
      repeat (data_words) data.push_back($urandom());
      parity = rs_encode(data);
      expect_int("parity words", parity.size(), CwParityWords);
      sent = {data, parity};
      symbols = words_to_symbols(sent);
      syndromes = rs_syndromes(symbols);
      foreach (syndromes[i]) begin
        checks++;
        if (syndromes[i] != 0) fail($sformatf("encoded syndrome %0d nonzero, trial %0d", i, trial));
      end

      errors   = (trial % 4 == 3) ? $urandom_range(24, 17) : $urandom_range(16, 0);
      received = sent;
      add_errors(received, errors, trial % 2);
      ok = rs_decode(received, corrected);
      if (errors <= CorrectLimit) begin
        checks += 2;
        if (!ok) fail($sformatf("trial %0d: %0d errors not corrected", trial, errors));
        else if (received != sent || corrected != errors)
          fail($sformatf(
               "trial %0d: %0d errors, %0d corrected, word differs %0d",
               trial,
               errors,
               corrected,
               received != sent
               ));
      end else begin
        // Beyond the limit the only wrong answer is the sent word or a word too far away
        checks++;
        if (ok) begin
          distance = 0;
          symbols  = words_to_symbols(received);
          if (received == sent)
            fail($sformatf("trial %0d: %0d errors decoded to the sent word", trial, errors));
          ok_count++;
        end else begin
          fail_count++;
        end
      end
    end
    $display("RS codec: %0d trials, beyond the limit %0d failed and %0d miscorrected", trials,
             fail_count, ok_count);
  endtask

  // Syndromes 1, 0, ..., 0 are 32 symbols from every codeword; sparse syndromes come out as asked
  task automatic test_lone_syndrome();
    logic [31:0] data[$], words[$];
    sym_t lone[$] = lone_syndrome_error();
    sym_t target[$], error[$], symbols[$], syndromes[$];
    int corrected, lowest, index;
    expect_int("lone error terms", lone.size(), 32);
    expect_int("lone error at 1", poly_eval(lone, 8'd1), 1);
    for (int trial = 0; trial < 40; trial++) begin
      data.delete();
      repeat (CwDataWords) data.push_back($urandom());
      words = {data, rs_encode(data)};
      target.delete();
      repeat (32) target.push_back(0);
      if (trial == 0) begin
        target[0] = 1;
        error = lone;
        lowest = 100;
      end else begin
        repeat ($urandom_range(
            3, 1
        ))
        target[$urandom_range(31, 0)] = sym_t'($urandom_range(255, 1));
        lowest = $urandom_range(4 * CwWords - 32, 0);
        error  = error_for_syndromes(target, lowest);
      end
      symbols = words_to_symbols(words);
      foreach (error[k]) begin
        index = symbols.size() - 1 - (lowest + k);
        symbols[index] ^= error[k];
      end
      syndromes = rs_syndromes(symbols);
      foreach (target[i])
      expect_int($sformatf("trial %0d syndrome %0d", trial, i), syndromes[i], target[i]);
      if (trial == 0) begin
        words = symbols_to_words(symbols);
        expect_int("lone syndrome word decodes", rs_decode(words, corrected), 0);
      end
    end
  endtask

  task automatic test_hec();
    logic [63:0] header, received, corrected;
    int width, flipped, first, second, third;
    bit ok;
    byte unsigned digits[$];

    // CRC-8 check value of "123456789", then the DBRu function against it
    digits = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    expect_int("crc8 check value", crc8_bytewise(digits), 'hf4);
    for (int i = 0; i < 500; i++) begin
      logic [23:0] bufocc = 24'($urandom());
      digits = '{bufocc[23:16], bufocc[15:8], bufocc[7:0]};
      expect_int("crc8", crc8(bufocc), crc8_bytewise(digits));
    end

    for (int trial = 0; trial < 400; trial++) begin
      width  = (trial % 2) ? XgemHeaderW : FsHeaderW;
      header = {$urandom(), $urandom()};
      if (width == FsHeaderW) header[63:32] = 0;
      header = hec_encode(header, width);
      expect_int("hec long division", header[12:1], long_division(header >> 13, width - 13));
      expect_int("hec parity", ^header, 0);
      ok = hec_decode(header, width, corrected, flipped);
      expect_int("hec clean", ok && corrected == header && flipped == 0, 1);

      first = $urandom_range(width - 1, 0);
      do second = $urandom_range(width - 1, 0); while (second == first);
      do third = $urandom_range(width - 1, 0); while (third == first || third == second);

      received = header ^ (64'd1 << first);
      ok = hec_decode(received, width, corrected, flipped);
      expect_int("hec one bit", ok && corrected == header && flipped == 1, 1);

      received ^= 64'd1 << second;
      ok = hec_decode(received, width, corrected, flipped);
      expect_int("hec two bits", ok && corrected == header && flipped == 2, 1);

      received ^= 64'd1 << third;
      ok = hec_decode(received, width, corrected, flipped);
      expect_int("hec three bits detected", ok, 0);
    end

    // Every single and double flip of one header of each size
    for (int k = 0; k < 2; k++) begin
      width  = k == 0 ? FsHeaderW : XgemHeaderW;
      header = hec_encode(width == FsHeaderW ? 64'h1234_5000 : 64'h0123_4567_89ab_c000, width);
      for (int i = 0; i < width; i++)
      for (int j = i; j < width; j++) begin
        received = header ^ (64'd1 << i) ^ (i == j ? 64'd0 : 64'd1 << j);
        ok = hec_decode(received, width, corrected, flipped);
        checks++;
        if (!ok || corrected != header) fail($sformatf("hec width %0d flips %0d %0d", width, i, j));
      end
    end
  endtask

  // Model: a hand-built burst through the line-side model
  function automatic usrx_desc_t make_desc(int alloc_id, int onu, int grant, bit dbru, bit ploam,
                                           bit fec, int frame, int start_time, bit last);
    usrx_desc_t desc;
    desc.alloc_id = AllocW'(alloc_id);
    desc.onu_id = OnuIdW'(onu);
    desc.grant = GrantW'(grant);
    desc.dbru = dbru;
    desc.ploam = ploam;
    desc.fec = fec;
    desc.frame = FrameW'(frame);
    desc.start_time = TimeW'(start_time);
    desc.last = last;
    return desc;
  endfunction

  function automatic logic [63:0] xgem_header(int pli, int port, int options);
    logic [63:0] header = '0;
    header[63:50] = PliW'(pli);
    header[49:48] = 2'd1;
    header[47:32] = PortW'(port);
    header[31:14] = OptionsW'(options);
    header[13] = 1;
    return hec_encode(header, XgemHeaderW);
  endfunction

  task automatic drive(usrx_model model, logic [31:0] words[$], int frame, int start_time,
                       ref longint cycle);
    usrx_phy_t  phy;
    usrx_desc_t none = '0;
    foreach (words[i]) begin
      phy = '0;
      phy.valid = 1;
      phy.data = words[i];
      phy.start = i == 0;
      phy.frame = FrameW'(frame);
      phy.start_time = TimeW'(start_time);
      model.step(phy, 0, none, cycle++);
    end
  endtask

  task automatic test_model();
    usrx_model model = new(UsrxDefaultConfig);
    usrx_desc_t desc[$];
    logic [31:0] data[$], line[$], chunk[$], bip;
    logic [63:0] header;
    usrx_phy_t phy;
    longint cycle = 0;
    int onu = 37;

    // Allocation 5: DBRu, a 5-byte frame (4 words), an idle frame (2 words), one spare word.
    // Allocation 9: a PLI 0 frame, then a header that fails its HEC.
    desc.push_back(make_desc(5, onu, 8, 1, 1, 1, 100, 20, 0));
    desc.push_back(make_desc(9, onu, 6, 0, 0, 0, 100, 20, 1));
    foreach (desc[i]) model.step('0, 1, desc[i], cycle++);
    expect_int("waiting bursts", model.waiting.size(), 1);

    data.push_back(32'(hec_encode({32'd0, 10'(onu), 9'h0a5, 13'd0}, FsHeaderW)));
    for (int i = 0; i < PloamWords; i++) data.push_back(32'hcafe_0000 + 32'(i));
    data.push_back(dbru_word(24'h00_1234));
    header = xgem_header(5, 16'h0042, 3);
    data.push_back(header[63:32]);
    data.push_back(header[31:0]);
    data.push_back(32'h1111_1111);
    data.push_back(32'h2222_2222);
    header = xgem_header(0, 16'hffff, 0);
    data.push_back(header[63:32]);
    data.push_back(header[31:0]);
    data.push_back(32'h3333_3333);
    header = xgem_header(0, 16'h0007, 0);
    data.push_back(header[63:32]);
    data.push_back(header[31:0]);
    header = xgem_header(4, 16'h0008, 0) ^ 64'h7;
    data.push_back(header[63:32]);
    data.push_back(header[31:0]);
    data.push_back(32'h4444_4444);
    data.push_back(32'h5555_5555);
    bip = 0;
    foreach (data[i]) bip ^= data[i];
    data.push_back(bip ^ 32'h0000_0003);
    expect_int("data words", data.size(), 2 + 12 + 14);

    // One codeword with three symbol errors
    line = {data, rs_encode(data)};
    line[2][7:0] ^= 8'h5a;
    line[20][31:24] ^= 8'h01;
    line[35][15:8] ^= 8'hff;
    phy = '0;
    model.step(phy, 0, '0, cycle++);
    drive(model, line, 100, 20, cycle);

    expect_int("records", model.exp_status.size(), 2);
    expect_int("reports", model.exp_report.size(), 1);
    expect_int("ploam", model.exp_ploam.size(), 1);
    expect_int("beats", model.exp_beat.size(), 3);
    if (model.exp_status.size() == 2 && model.exp_report.size() == 1 && model.exp_beat.size() == 3)
    begin
      expect_int("record 5 dbru", model.exp_status[0].record.dbru, 1);
      expect_int("record 5 bufocc", model.exp_status[0].record.bufocc, 'h1234);
      expect_int("record 5 crc", model.exp_status[0].record.crc_fail, 0);
      expect_int("record 5 words", model.exp_status[0].record.words, 4);
      expect_int("record 9 words", model.exp_status[1].record.words, 2);
      expect_int("outcome", model.exp_report[0].report.outcome, OutcomeOk);
      expect_int("ind", model.exp_report[0].report.ind, 'h0a5);
      expect_int("bip", model.exp_report[0].report.bip_errors, 2);
      expect_int("cw count", model.exp_report[0].report.cw_count, 1);
      expect_int("cw corrected", model.exp_report[0].report.cw_corrected, 1);
      expect_int("symbols", model.exp_report[0].report.symbols, 3);
      expect_int("hec failures", model.exp_report[0].report.hec_failures, 1);
      expect_int("beat 0",
                 model.exp_beat[0].beat.sof && !model.exp_beat[0].beat.eof &&
                 model.exp_beat[0].beat.data == 32'h1111_1111 && model.exp_beat[0].beat.bytes == 4,
                 1);
      expect_int("beat 1",
                 model.exp_beat[1].beat.eof && model.exp_beat[1].beat.bytes == 1 &&
                 model.exp_beat[1].beat.port_id == 16'h0042 && model.exp_beat[1].beat.alloc_id == 5,
                 1);
      expect_int("beat 2",
                 model.exp_beat[2].beat.sof && model.exp_beat[2].beat.eof &&
                 model.exp_beat[2].beat.bytes == 0 && model.exp_beat[2].beat.alloc_id == 9,
                 1);
    end
    expect_int("xgem frames", model.counters[CntXgemFrames], 2);
    expect_int("hec failed", model.counters[CntHecFailed], 1);
    expect_int("delineation", model.counters[CntDelineationLosses], 1);
    expect_int("onu hec", model.onu_counters[onu][3], 1);
    expect_int("onu symbols", model.onu_counters[onu][0], 3);

    // Same burst cut inside its first codeword's parity, then a lost event for nothing
    desc[0].frame = 101;
    desc[1].frame = 101;
    foreach (desc[i]) model.step('0, 1, desc[i], cycle++);
    model.step('0, 0, '0, cycle++);
    chunk = line[0:line.size()-3];
    drive(model, chunk, 101, 20, cycle);
    phy = '0;
    phy.lost = 1;
    phy.frame = 102;
    model.step(phy, 0, '0, cycle++);
    expect_int("cut reports", model.exp_report.size(), 2);
    expect_int("cut outcome", model.exp_report[1].report.outcome, OutcomeTruncated);
    expect_int("cut cw count", model.exp_report[1].report.cw_count, 0);
    expect_int("cut bip", model.exp_report[1].report.bip_errors, 0);
    expect_int("undescribed", model.counters[CntUndescribed], 1);
    expect_int("cut beats damaged", model.exp_beat[4].beat.err, 1);

    // PLOAMu cut right after the header is not counted, one cut after three words is dropped
    desc[0].frame = 103;
    desc[1].frame = 103;
    foreach (desc[i]) model.step('0, 1, desc[i], cycle++);
    model.step('0, 0, '0, cycle++);
    chunk = line[0:0];
    drive(model, chunk, 103, 20, cycle);
    desc[0].frame = 104;
    desc[1].frame = 104;
    foreach (desc[i]) model.step('0, 1, desc[i], cycle++);
    model.step('0, 0, '0, cycle++);
    expect_int("ploam not started", model.counters[CntPloamDropped], 0);
    chunk = line[0:3];
    drive(model, chunk, 104, 20, cycle);
    phy = '0;
    phy.lost = 1;
    phy.frame = 105;
    model.step(phy, 0, '0, cycle++);
    expect_int("ploam cut", model.counters[CntPloamDropped], 1);
    expect_int("ploam cut reports", model.exp_report.size(), 4);
    expect_int("ploam cut outcome", model.exp_report[3].report.outcome, OutcomeTruncated);

    // Excess words after the lost event
    phy = '0;
    phy.valid = 1;
    repeat (3) model.step(phy, 0, '0, cycle++);
    expect_int("excess", model.counters[CntExcessWords], 3);
  endtask

  initial begin
    test_field();
    test_rs_generator();
    test_rs_codec(600);
    test_lone_syndrome();
    test_hec();
    test_model();
    if (failures == 0 && checks > 0) begin
      $display("model self-test: %0d checks passed", checks);
      $display("PASS");
    end else begin
      $error("model self-test: %0d of %0d checks failed", failures, checks);
    end
    $finish;
  end

  initial begin
    #(WatchdogCycles * 1ns);
    $fatal(1, "watchdog: self-test did not finish");
  end

endmodule
