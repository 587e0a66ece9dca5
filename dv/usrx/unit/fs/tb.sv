// Unit test of the FS burst parser
//
// We build every burst here with our own header code, CRC-8 and BIP trailer, damage it on
// purpose, and predict each payload word, status record, report and PLOAMu message from the
// Parsing section. Beats and PLOAMu words are checked in order as they come out, under random
// stalls on every input and random pl_ready.

module tb;
  import olv_usrx_pkg::*;

  localparam usrx_config_t Config = '{
      num_onu: 16,
      desc_depth: 16,
      burst_depth: 4,
      token_depth: 4,
      ploam_depth: 3,
      buf_depth: 128,
      ring_depth: 2,
      counter_w: 32
  };
  localparam int unsigned PloamSlots = Config.ploam_depth;
  localparam int unsigned MaxAllocs = 6;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned DrainCycles = 200_000;
  localparam logic [HecW-1:0] HecPoly = 13'h1539;
  localparam logic [CrcW:0] CrcPoly = 9'h107;

  logic clk;
  logic rst_n;

  logic data_valid;
  logic data_ready;
  usrx_data_t data_in;
  logic token_valid;
  logic token_ready;
  usrx_token_t token_in;
  logic alloc_valid;
  logic alloc_ready;
  usrx_desc_t alloc_in;
  logic beat_valid;
  usrx_beat_t beat_out;
  logic pl_valid;
  logic pl_ready;
  usrx_ploam_t pl_out;
  usrx_fs_events_t events;

  olv_usrx_fs #(
      .Config     (Config),
      .data_t     (usrx_data_t),
      .desc_t     (usrx_desc_t),
      .token_t    (usrx_token_t),
      .beat_t     (usrx_beat_t),
      .ploam_t    (usrx_ploam_t),
      .fs_events_t(usrx_fs_events_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .data_valid (data_valid),
      .data_ready (data_ready),
      .data_in    (data_in),
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token_in   (token_in),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_in   (alloc_in),
      .beat_valid (beat_valid),
      .beat_out   (beat_out),
      .pl_valid   (pl_valid),
      .pl_ready   (pl_ready),
      .pl_out     (pl_out),
      .events     (events)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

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
  // Expected outputs

  typedef enum int {
    ItemPayload,
    ItemRecord,
    ItemReport
  } item_kind_e;

  // A record rides on its last payload word or has a beat without payload
  typedef enum int {
    OnPayload,
    OwnBeat
  } placement_e;

  typedef struct {
    item_kind_e        kind;
    logic [WordW-1:0]  data;
    logic              err;
    logic              alloc_first;
    logic [GrantW-1:0] alloc_words;
    logic [AllocW-1:0] alloc_id;
    logic [OnuIdW-1:0] onu_id;
    placement_e        placement;
    usrx_status_t      record;
    usrx_report_t      report;
  } item_t;

  class message_c;
    logic [WordW-1:0] words[PloamWords];
    int unsigned received;
    logic err;
    logic [OnuIdW-1:0] onu_id;
    bit accepted;
    int occ_min;
    int occ_max;
  endclass

  item_t items[$];

  function automatic item_t blank_item(input item_kind_e kind);
    item_t item;
    item.kind = kind;
    item.data = '0;
    item.err = 1'b0;
    item.alloc_first = 1'b0;
    item.alloc_words = '0;
    item.alloc_id = '0;
    item.onu_id = '0;
    item.placement = OwnBeat;
    item.record = '0;
    item.report = '0;
    return item;
  endfunction
  message_c messages[$];
  message_c pl_expected[$];

  // Stimulus
  usrx_data_t stream[$];
  message_c stream_tag[$];
  usrx_token_t tokens[$];
  usrx_desc_t descs[$];

  int unsigned data_rate;
  int unsigned token_rate;
  int unsigned desc_rate;
  int unsigned pl_rate;
  bit pl_hold;

  // Tallies
  int unsigned beats_seen;
  int unsigned payload_seen;
  int unsigned records_seen;
  int unsigned reports_seen;
  int unsigned ploam_words_seen;
  int unsigned ploam_stored;
  int unsigned ploam_dropped;
  int unsigned desc_pops;
  int unsigned outcome_seen[8];
  int unsigned crc_fail_seen;
  int unsigned bip_seen;
  int unsigned cut_open_seen;
  int unsigned cycle;
  bit count_stalls;
  int unsigned stalls;

  // ---------------------------------------------------------------------------------------------
  // Line codes, written from the Line format section

  function automatic logic [FsHeaderW-1:0] fs_header(input logic [OnuIdW-1:0] onu_id,
                                                     input logic [IndW-1:0] ind);
    logic [FsHeaderW-2:0] remainder;
    logic [FsHeaderW-1:0] header;
    remainder = {onu_id, ind, 12'h000};
    for (int bit_index = FsHeaderW - 2; bit_index >= 12; bit_index--) begin
      if (remainder[bit_index]) remainder[bit_index-:HecW] ^= HecPoly;
    end
    header = {onu_id, ind, remainder[11:0], 1'b0};
    header[0] = ^header;
    return header;
  endfunction

  function automatic logic [CrcW-1:0] crc8(input logic [BufOccW-1:0] bufocc);
    logic [BufOccW+CrcW-1:0] remainder;
    remainder = {bufocc, 8'h00};
    for (int bit_index = BufOccW + CrcW - 1; bit_index >= CrcW; bit_index--) begin
      if (remainder[bit_index]) remainder[bit_index-:CrcW+1] ^= CrcPoly;
    end
    return remainder[CrcW-1:0];
  endfunction

  function automatic logic [WordW-1:0] flip_bits(input logic [WordW-1:0] word,
                                                 input int unsigned count);
    logic [WordW-1:0] mask;
    mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(WordW-1, 0)] = 1'b1;
    return word ^ mask;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Burst shapes

  typedef struct {
    int unsigned allocs;
    int unsigned grant[MaxAllocs];
    bit          dbru[MaxAllocs];
    bit          ploam;
    bit          fec;
    int unsigned header_flips;
    bit          onu_wrong;
    int unsigned dbru_flips;
    int unsigned word_flips;
    int unsigned fail_percent;
    int unsigned cut_at;            // words delivered before the end, 0 for a whole burst
    bit          early_end;         // end on a data word with burst_last instead of a cut marker
    bit          cut_in_parity;
    int unsigned stray_errs;        // err on single words, beyond what whole codewords give
  } shape_t;

  int unsigned next_frame;

  function automatic int unsigned burst_length(input shape_t shape);
    int unsigned length;
    length = 2 + (shape.ploam ? PloamWords : 0);
    for (int unsigned index = 0; index < shape.allocs; index++) length += shape.grant[index];
    return length;
  endfunction

  function automatic int unsigned alloc_start(input shape_t shape, input int unsigned alloc);
    int unsigned start;
    start = 1 + (shape.ploam ? PloamWords : 0);
    for (int unsigned index = 0; index < alloc; index++) start += shape.grant[index];
    return start;
  endfunction

  function automatic shape_t clean_shape(input int unsigned allocs, input int unsigned grant,
                                         input bit dbru, input bit ploam);
    shape_t shape;
    shape = '{default: 0};
    shape.allocs = allocs;
    for (int unsigned index = 0; index < MaxAllocs; index++) begin
      shape.grant[index] = grant;
      shape.dbru[index]  = dbru;
    end
    shape.ploam = ploam;
    shape.fec   = 1'b1;
    return shape;
  endfunction

  function automatic int unsigned random_grant();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 10) return 0;
    if (pick < 20) return 1;
    if (pick < 80) return $urandom_range(16, 2);
    return $urandom_range(70, 17);
  endfunction

  function automatic shape_t random_shape(input bit damage, input bit cuts);
    shape_t shape;
    int unsigned pick;
    shape = '{default: 0};
    shape.allocs = $urandom_range(MaxAllocs - 1, 1);
    for (int unsigned index = 0; index < MaxAllocs; index++) begin
      shape.grant[index] = random_grant();
      shape.dbru[index]  = $urandom_range(1, 0);
    end
    shape.ploam = $urandom_range(99, 0) < 40;
    shape.fec   = $urandom_range(99, 0) < 60;
    if (damage) begin
      pick = $urandom_range(99, 0);
      shape.header_flips = (pick < 80) ? 0 : (pick < 88) ? 1 : (pick < 94) ? 2 : 3;
      shape.onu_wrong = $urandom_range(99, 0) < 5;
      shape.dbru_flips = ($urandom_range(99, 0) < 15) ? $urandom_range(3, 1) : 0;
      shape.word_flips = ($urandom_range(99, 0) < 20) ? $urandom_range(3, 1) : 0;
      shape.fail_percent = 15;
      shape.stray_errs = ($urandom_range(99, 0) < 15) ? $urandom_range(3, 1) : 0;
    end
    if (cuts && $urandom_range(99, 0) < 25) begin
      shape.cut_at = $urandom_range(burst_length(shape) - 1, 1);
      shape.early_end = $urandom_range(99, 0) < 30;
      shape.cut_in_parity = $urandom_range(1, 0);
    end
    return shape;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scenario builder and model

  usrx_desc_t burst_descs[$];

  function automatic void make_descs(input shape_t shape);
    logic [OnuIdW-1:0] onu_id;
    onu_id = OnuIdW'($urandom);
    burst_descs.delete();
    for (int unsigned index = 0; index < shape.allocs; index++) begin
      usrx_desc_t desc;
      desc.alloc_id = AllocW'($urandom);
      // Fields that only the first descriptor carries are noise on the others
      desc.onu_id = (index == 0) ? onu_id : OnuIdW'($urandom);
      desc.grant = GrantW'(shape.grant[index]);
      desc.dbru = shape.dbru[index];
      desc.ploam = (index == 0) ? shape.ploam : 1'($urandom);
      desc.fec = (index == 0) ? shape.fec : 1'($urandom);
      desc.frame = (index == 0) ? FrameW'(next_frame) : FrameW'($urandom);
      desc.start_time = (index == 0) ? TimeW'(next_frame * 7) : TimeW'($urandom);
      desc.last = index == shape.allocs - 1;
      burst_descs.push_back(desc);
    end
    next_frame++;
  endfunction

  function automatic usrx_status_t empty_record(input usrx_desc_t desc);
    usrx_status_t record;
    record = '0;
    record.alloc_id = desc.alloc_id;
    record.frame = desc.frame;
    return record;
  endfunction

  function automatic void expect_record(input usrx_desc_t desc, input logic [OnuIdW-1:0] onu_id,
                                        input usrx_status_t record, input placement_e placement);
    item_t item;
    item = blank_item(ItemRecord);
    item.alloc_id = desc.alloc_id;
    item.onu_id = onu_id;
    item.record = record;
    item.placement = placement;
    items.push_back(item);
  endfunction

  function automatic void expect_report(input usrx_report_t report);
    item_t item;
    item = blank_item(ItemReport);
    item.report = report;
    items.push_back(item);
  endfunction

  // Missed and lost bursts: empty records and a report without counts
  function automatic void add_empty_burst(input usrx_outcome_e outcome, input shape_t shape);
    usrx_report_t report;
    make_descs(shape);
    foreach (burst_descs[index]) begin
      descs.push_back(burst_descs[index]);
      expect_record(burst_descs[index], burst_descs[0].onu_id, empty_record(burst_descs[index]),
                    OwnBeat);
    end
    report = '0;
    report.onu_id = burst_descs[0].onu_id;
    report.frame = burst_descs[0].frame;
    report.start_time = burst_descs[0].start_time;
    report.outcome = outcome;
    expect_report(report);
  endfunction

  function automatic void add_received_burst(input shape_t shape);
    int unsigned length;
    int unsigned delivered;
    logic [WordW-1:0] words[$];
    logic [WordW-1:0] trailer;
    logic [IndW-1:0] ind;
    logic [OnuIdW-1:0] onu_id;
    usrx_data_t beats[$];
    usrx_data_t beat;
    usrx_data_t closing;
    int unsigned position;
    int unsigned cw_start;
    bit end_on_marker;
    bit cw_last;
    bit failed;
    bit undecoded;
    logic [SymCountW-1:0] symbols;
    bit header_failed;
    bit header_ok;
    bit complete;
    usrx_report_t report;
    logic [WordW-1:0] bip;
    message_c message;
    int unsigned dbru_alloc;

    make_descs(shape);
    onu_id = burst_descs[0].onu_id;
    length = burst_length(shape);
    ind = IndW'($urandom);

    // Words as sent
    words.push_back(fs_header(
                    shape.onu_wrong ? onu_id ^ OnuIdW'($urandom_range(1023, 1)) : onu_id, ind));
    if (shape.ploam) repeat (PloamWords) words.push_back($urandom);
    for (int unsigned alloc = 0; alloc < shape.allocs; alloc++) begin
      for (int unsigned index = 0; index < shape.grant[alloc]; index++) begin
        if (index == 0 && shape.dbru[alloc]) begin
          logic [BufOccW-1:0] bufocc;
          bufocc = BufOccW'($urandom);
          words.push_back({bufocc, crc8(bufocc)});
        end else begin
          words.push_back($urandom);
        end
      end
    end
    trailer = '0;
    foreach (words[index]) trailer ^= words[index];
    words.push_back(trailer);

    // Damage on the line
    words[0] = flip_bits(words[0], shape.header_flips);
    if (shape.dbru_flips != 0) begin
      dbru_alloc = $urandom_range(shape.allocs - 1, 0);
      if (shape.dbru[dbru_alloc] && shape.grant[dbru_alloc] != 0) begin
        position = alloc_start(shape, dbru_alloc);
        words[position] = flip_bits(words[position], shape.dbru_flips);
      end
    end
    repeat (shape.word_flips) begin
      position = $urandom_range(length - 1, 1);
      words[position] = flip_bits(words[position], 1);
    end

    // Codewords or segments of 54 data words; fields off the codeword end are noise
    delivered = (shape.cut_at != 0) ? shape.cut_at : length;
    complete = delivered == length;
    cw_start = 0;
    end_on_marker = 1'b0;
    for (position = 0; position < delivered; position++) begin
      beat = '0;
      beat.data = words[position];
      beat.has_data = 1'b1;
      beat.cw_fec = shape.fec;
      beat.cw_failed = 1'($urandom);
      beat.cw_symbols = SymCountW'($urandom);
      beat.cw_undecoded = 1'($urandom);
      beat.burst_first = position == 0;
      beats.push_back(beat);
      cw_last = (position % CwDataWords == CwDataWords - 1) || position == length - 1;
      if (cw_last || position == delivered - 1) begin
        // The codeword open at a cut is not decoded, unless only its parity was lost
        undecoded = shape.fec && !complete && position == delivered - 1 &&
            (!cw_last || shape.cut_in_parity);
        failed = shape.fec && !undecoded && $urandom_range(99, 0) < shape.fail_percent;
        symbols = (shape.fec && !failed && !undecoded && $urandom_range(1, 0) == 1) ?
            SymCountW'($urandom_range(CorrT, 1)) : '0;
        for (int unsigned index = cw_start; index <= position; index++) begin
          beats[index].err = failed || undecoded;
        end
        closing = beats[position];
        closing.cw_end = 1'b1;
        closing.cw_failed = failed;
        closing.cw_undecoded = undecoded;
        closing.cw_symbols = symbols;
        // A segment cut short may be closed by the cut marker instead of its last word
        if (!cw_last && !complete && !shape.early_end && $urandom_range(1, 0) == 1) begin
          end_on_marker = 1'b1;
        end else begin
          beats[position] = closing;
        end
        cw_start = position + 1;
      end
    end
    repeat (shape.stray_errs) beats[$urandom_range(delivered-1, 0)].err = 1'b1;
    if (complete || shape.early_end) begin
      beats[delivered-1].burst_last = 1'b1;
    end else begin
      beat = '0;
      beat.burst_last = 1'b1;
      beat.cut = 1'b1;
      if (end_on_marker) begin
        beat.cw_end = 1'b1;
        beat.cw_fec = closing.cw_fec;
        beat.cw_undecoded = closing.cw_undecoded;
        beat.cw_failed = closing.cw_failed;
        beat.cw_symbols = closing.cw_symbols;
      end
      beats.push_back(beat);
    end

    // Header as the decoder must see it: three flips are always detected
    header_failed = shape.header_flips >= 3;
    header_ok = !header_failed && !shape.onu_wrong;

    foreach (burst_descs[index]) descs.push_back(burst_descs[index]);

    // PLOAMu message
    message = null;
    if (header_ok && shape.ploam && delivered > 1) begin
      message = new();
      message.received = (delivered - 1 > PloamWords) ? PloamWords : delivered - 1;
      message.err = 1'b0;
      message.onu_id = onu_id;
      for (int unsigned index = 0; index < message.received; index++) begin
        message.words[index] = beats[1+index].data;
        message.err |= beats[1+index].err;
      end
      messages.push_back(message);
    end
    foreach (beats[index]) begin
      stream.push_back(beats[index]);
      stream_tag.push_back((index == 1 && message != null) ? message : null);
    end

    // Allocations
    for (int unsigned alloc = 0; alloc < shape.allocs; alloc++) begin
      usrx_status_t record;
      int unsigned start;
      int unsigned taken;
      int unsigned dbru_words;
      bit first;
      record = empty_record(burst_descs[alloc]);
      start  = alloc_start(shape, alloc);
      taken  = (delivered <= start) ? 0 : (delivered - start);
      if (taken > shape.grant[alloc]) taken = shape.grant[alloc];
      dbru_words = (shape.dbru[alloc] && shape.grant[alloc] != 0) ? 1 : 0;
      if (!header_ok) begin
        expect_record(burst_descs[alloc], onu_id, record, OwnBeat);
        continue;
      end
      if (dbru_words != 0 && taken != 0) begin
        record.dbru = 1'b1;
        record.bufocc = beats[start].data[WordW-1-:BufOccW];
        record.crc_fail = crc8(record.bufocc) != beats[start].data[CrcW-1:0];
      end
      first = 1'b1;
      for (int unsigned index = dbru_words; index < taken; index++) begin
        item_t item;
        item = blank_item(ItemPayload);
        item.data = beats[start+index].data;
        item.err = beats[start+index].err;
        item.alloc_first = first;
        item.alloc_words = GrantW'(shape.grant[alloc] - dbru_words);
        item.alloc_id = burst_descs[alloc].alloc_id;
        item.onu_id = onu_id;
        items.push_back(item);
        first = 1'b0;
      end
      expect_record(burst_descs[alloc], onu_id, record,
                    (taken == shape.grant[alloc] && taken > dbru_words) ? OnPayload : OwnBeat);
    end

    // Report
    report = '0;
    report.onu_id = onu_id;
    report.frame = burst_descs[0].frame;
    report.start_time = burst_descs[0].start_time;
    report.ind = header_failed ? '0 : ind;
    report.outcome = header_failed ? OutcomeHeaderFail : shape.onu_wrong ? OutcomeOnuMismatch :
        !complete ? OutcomeTruncated : OutcomeOk;
    bip = '0;
    foreach (beats[index]) begin
      if (beats[index].has_data) bip ^= beats[index].data;
      if (beats[index].cw_end && beats[index].cw_fec && !beats[index].cw_undecoded) begin
        report.cw_count++;
        if (beats[index].cw_failed) begin
          report.cw_failed++;
        end else begin
          report.symbols += CountW'(beats[index].cw_symbols);
          if (beats[index].cw_symbols != 0) report.cw_corrected++;
        end
      end
    end
    report.bip_errors = (report.outcome == OutcomeOk) ? BipW'($countones(bip)) : '0;
    expect_report(report);
  endfunction

  // One token: its missed bursts, then its own event
  function automatic void add_token(input usrx_token_kind_e kind, input int unsigned missed,
                                    input shape_t shape);
    usrx_token_t token;
    int unsigned retire;
    retire = 0;
    repeat (missed) begin
      add_empty_burst(OutcomeMissed, random_shape(1'b0, 1'b0));
      retire += burst_descs.size();
    end
    token.kind = kind;
    token.retire = RetireW'(retire);
    token.frame = FrameW'($urandom);
    token.start_time = TimeW'($urandom);
    if (kind == TokenReceived) begin
      add_received_burst(shape);
    end else if (kind == TokenLost) begin
      add_empty_burst(OutcomeLost, shape);
    end
    if (kind != TokenUndescribed) begin
      token.frame = burst_descs[0].frame;
      token.start_time = burst_descs[0].start_time;
    end
    tokens.push_back(token);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drivers, on the falling edge

  bit data_taken;
  bit token_taken;
  bit desc_taken;

  always @(negedge clk) begin
    if (!rst_n) begin
      data_valid  <= 1'b0;
      token_valid <= 1'b0;
      alloc_valid <= 1'b0;
      pl_ready    <= 1'b0;
    end else begin
      if (!(data_valid && !data_taken)) begin
        data_valid <= stream.size() != 0 && $urandom_range(99, 0) < data_rate;
        if (stream.size() != 0) data_in <= stream[0];
      end
      if (!(token_valid && !token_taken)) begin
        token_valid <= tokens.size() != 0 && $urandom_range(99, 0) < token_rate;
        if (tokens.size() != 0) token_in <= tokens[0];
      end
      if (!(alloc_valid && !desc_taken)) begin
        alloc_valid <= descs.size() != 0 && $urandom_range(99, 0) < desc_rate;
        if (descs.size() != 0) alloc_in <= descs[0];
      end
      pl_ready <= !pl_hold && $urandom_range(99, 0) < pl_rate;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Monitors, on the rising edge

  int unsigned stored_events;
  int unsigned reads_done;
  int unsigned pl_word;
  logic pl_prev_stalled;
  usrx_ploam_t pl_prev;

  function automatic string item_name(input item_kind_e kind);
    return (kind == ItemPayload) ? "payload word" : (kind == ItemRecord) ? "record" : "report";
  endfunction

  task automatic take_item(input item_kind_e kind, output item_t item, output bit found);
    found = 1'b0;
    if (items.size() == 0) begin
      check(1'b0, $sformatf("%s with nothing expected", item_name(kind)));
      return;
    end
    item = items.pop_front();
    check(item.kind == kind, $sformatf(
          "%s where a %s was expected", item_name(kind), item_name(item.kind)));
    found = item.kind == kind;
  endtask

  task automatic check_beat();
    item_t item;
    bit found;
    beats_seen++;
    check(beat_out.payload || beat_out.alloc_last || beat_out.burst_last, "beat carries nothing");
    if (beat_out.payload) begin
      payload_seen++;
      take_item(ItemPayload, item, found);
      if (found) begin
        check(beat_out.data == item.data, $sformatf(
              "payload word %h, expected %h", beat_out.data, item.data));
        check(beat_out.err == item.err, "payload err");
        check(beat_out.alloc_first == item.alloc_first, $sformatf(
              "alloc_first %0d, expected %0d", beat_out.alloc_first, item.alloc_first));
        if (item.alloc_first) begin
          check(beat_out.alloc_words == item.alloc_words, $sformatf(
                "alloc_words %0d, expected %0d", beat_out.alloc_words, item.alloc_words));
        end
        check(beat_out.alloc_id == item.alloc_id, "payload alloc_id");
        check(beat_out.onu_id == item.onu_id, "payload onu_id");
      end
    end else begin
      check(!beat_out.alloc_first, "alloc_first without payload");
    end
    if (beat_out.alloc_last) begin
      records_seen++;
      take_item(ItemRecord, item, found);
      if (found) begin
        check(beat_out.record == item.record, $sformatf(
              "record %p, expected %p", beat_out.record, item.record));
        check(beat_out.alloc_id == item.alloc_id, "record beat alloc_id");
        check(beat_out.onu_id == item.onu_id, "record beat onu_id");
        check(beat_out.payload == (item.placement == OnPayload), $sformatf(
              "record on a beat with payload %0d", beat_out.payload));
        if (beat_out.record.crc_fail) crc_fail_seen++;
        if (item.record.dbru && item.placement == OwnBeat) cut_open_seen++;
      end
    end
    if (beat_out.burst_last) begin
      reports_seen++;
      take_item(ItemReport, item, found);
      if (found) begin
        check(beat_out.report == item.report, $sformatf(
              "report %p, expected %p", beat_out.report, item.report));
        outcome_seen[beat_out.report.outcome]++;
        if (beat_out.report.bip_errors != 0) bip_seen++;
      end
    end
  endtask

  task automatic check_ploam_event();
    message_c message;
    check(!(events.ploam_received && events.ploam_dropped), "both PLOAMu events at once");
    if (messages.size() == 0) begin
      check(1'b0, "PLOAMu event without a message");
      return;
    end
    message = messages.pop_front();
    check(message.accepted, "PLOAMu event before the message's first word was taken");
    if (events.ploam_received) begin
      ploam_stored++;
      check(message.received == PloamWords, $sformatf(
            "message of %0d words stored", message.received));
      check(message.occ_min < int'(PloamSlots), "message stored while every slot was taken");
      pl_expected.push_back(message);
    end else begin
      ploam_dropped++;
      if (message.received == PloamWords) begin
        check(message.occ_max >= int'(PloamSlots), "whole message dropped with a slot free");
      end
    end
  endtask

  task automatic check_ploam_word();
    message_c message;
    ploam_words_seen++;
    if (pl_expected.size() == 0) begin
      check(1'b0, "PLOAMu word without a stored message");
      return;
    end
    message = pl_expected[0];
    check(pl_out.data == message.words[pl_word], $sformatf(
          "PLOAMu word %0d %h, expected %h", pl_word, pl_out.data, message.words[pl_word]));
    check(pl_out.first == (pl_word == 0), "pl_first");
    check(pl_out.last == (pl_word == PloamWords - 1), "pl_last");
    check(pl_out.onu_id == message.onu_id, "pl_onu_id");
    check(pl_out.err == message.err, "pl_err");
    pl_word++;
    if (pl_word == PloamWords) begin
      pl_word = 0;
      void'(pl_expected.pop_front());
      reads_done++;
    end
  endtask

  always @(posedge clk) begin
    int occupancy;
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    data_taken  = 1'b0;
    token_taken = 1'b0;
    desc_taken  = 1'b0;
    if (!rst_n) begin
      pl_prev_stalled = 1'b0;
    end else begin
      // Stored messages as the FIFO counts them in this cycle
      if (events.ploam_received) stored_events++;
      occupancy = int'(stored_events) - int'(reads_done);

      if (count_stalls && data_valid && !data_ready) stalls++;
      if (data_valid && data_ready) begin
        data_taken = 1'b1;
        if (stream_tag[0] != null) begin
          stream_tag[0].accepted = 1'b1;
          stream_tag[0].occ_min  = occupancy;
          stream_tag[0].occ_max  = occupancy;
        end
        void'(stream.pop_front());
        void'(stream_tag.pop_front());
      end
      foreach (messages[index]) begin
        if (messages[index].accepted) begin
          if (occupancy < messages[index].occ_min) messages[index].occ_min = occupancy;
          if (occupancy > messages[index].occ_max) messages[index].occ_max = occupancy;
        end
      end
      if (events.ploam_received || events.ploam_dropped) check_ploam_event();

      if (pl_prev_stalled) begin
        check(pl_valid && pl_out == pl_prev, "PLOAMu offer changed while stalled");
      end
      if (pl_valid && pl_ready) check_ploam_word();
      pl_prev_stalled = pl_valid && !pl_ready;
      pl_prev = pl_out;

      if (beat_valid) check_beat();

      if (token_valid && token_ready) begin
        token_taken = 1'b1;
        void'(tokens.pop_front());
      end
      if (alloc_valid && alloc_ready) begin
        desc_taken = 1'b1;
        desc_pops++;
        void'(descs.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test steps

  function automatic bit all_done(input bit with_ploam_port);
    return stream.size() == 0 && tokens.size() == 0 && descs.size() == 0 && items.size() == 0 &&
        messages.size() == 0 && (!with_ploam_port || pl_expected.size() == 0);
  endfunction

  task automatic drain(input bit with_ploam_port);
    int unsigned waited;
    waited = 0;
    while (!all_done(
        with_ploam_port
    )) begin
      @(posedge clk);
      waited++;
      if (waited > DrainCycles) begin
        $display("stuck: %0d words, %0d tokens, %0d descriptors, %0d items, %0d messages",
                 stream.size(), tokens.size(), descs.size(), items.size(), messages.size());
        $fatal(1, "outputs stopped");
      end
    end
    repeat (30) @(posedge clk);
    check(all_done(with_ploam_port), "output after the expected ones");
  endtask

  task automatic set_rates(input int unsigned data, input int unsigned token,
                           input int unsigned desc, input int unsigned ploam);
    data_rate  = data;
    token_rate = token;
    desc_rate  = desc;
    pl_rate    = ploam;
  endtask

  task automatic random_rates();
    set_rates($urandom_range(100, 30), $urandom_range(100, 20), $urandom_range(100, 40),
              $urandom_range(100, 5));
  endtask

  // Clean bursts, damage of every kind, the other token kinds, zero grants
  task automatic test_basic();
    shape_t shape;
    set_rates(100, 100, 100, 100);

    // Clean bursts back to back at full rate: no word is ever held back
    count_stalls = 1'b1;
    repeat (8) add_token(TokenReceived, 0, clean_shape(2, 20, 1'b1, 1'b1));
    repeat (8) add_token(TokenReceived, 0, clean_shape(1, 3, 1'b0, 1'b0));
    drain(1'b1);
    count_stalls = 1'b0;
    check(stalls == 0, $sformatf("data_ready low for %0d cycles on clean bursts", stalls));

    add_token(TokenReceived, 0, clean_shape(1, 8, 1'b1, 1'b0));
    add_token(TokenReceived, 0, clean_shape(3, 5, 1'b1, 1'b1));
    add_token(TokenReceived, 0, clean_shape(2, 60, 1'b0, 1'b1));
    drain(1'b1);

    random_rates();
    shape = clean_shape(3, 6, 1'b1, 1'b0);
    shape.dbru_flips = 1;
    add_token(TokenReceived, 0, shape);
    shape = clean_shape(2, 9, 1'b0, 1'b1);
    shape.word_flips = 3;
    add_token(TokenReceived, 0, shape);
    for (int unsigned flips = 1; flips <= 3; flips++) begin
      shape = clean_shape(2, 4, 1'b1, 1'b1);
      shape.header_flips = flips;
      add_token(TokenReceived, 0, shape);
    end
    shape = clean_shape(2, 4, 1'b1, 1'b1);
    shape.onu_wrong = 1'b1;
    add_token(TokenReceived, 0, shape);
    shape = clean_shape(2, 4, 1'b1, 1'b1);
    shape.stray_errs = 2;
    repeat (4) add_token(TokenReceived, 0, shape);
    shape = clean_shape(4, 30, 1'b1, 1'b0);
    shape.fail_percent = 50;
    add_token(TokenReceived, 0, shape);
    shape.fec = 1'b0;
    add_token(TokenReceived, 0, shape);
    drain(1'b1);

    // Missed, lost and undescribed
    add_token(TokenReceived, 2, clean_shape(1, 3, 1'b0, 1'b0));
    add_token(TokenLost, 0, clean_shape(3, 3, 1'b1, 1'b1));
    add_token(TokenLost, 1, clean_shape(1, 3, 1'b1, 1'b0));
    add_token(TokenUndescribed, 0, clean_shape(1, 1, 1'b0, 1'b0));
    add_token(TokenUndescribed, 3, clean_shape(1, 1, 1'b0, 1'b0));
    add_token(TokenReceived, 1, clean_shape(2, 2, 1'b1, 1'b0));
    drain(1'b1);

    // Zero grants: first, between, last, alone and DBRu-only
    shape = clean_shape(4, 0, 1'b1, 1'b0);
    add_token(TokenReceived, 0, shape);
    shape.grant[1] = 5;
    add_token(TokenReceived, 0, shape);
    shape = clean_shape(3, 1, 1'b1, 1'b1);
    shape.grant[2] = 0;
    add_token(TokenReceived, 0, shape);
    shape = clean_shape(5, 0, 1'b0, 1'b0);
    shape.grant[0] = 1;
    shape.grant[3] = 7;
    add_token(TokenReceived, 0, shape);
    drain(1'b1);

    // PLOAMu FIFO full: with pl_ready low the slots fill and the rest are dropped
    pl_hold = 1'b1;
    begin
      int unsigned stored_before;
      int unsigned dropped_before;
      stored_before  = ploam_stored;
      dropped_before = ploam_dropped;
      repeat (PloamSlots + 2) add_token(TokenReceived, 0, clean_shape(1, 2, 1'b1, 1'b1));
      drain(1'b0);
      check(ploam_stored - stored_before == PloamSlots, $sformatf(
            "%0d messages stored with pl_ready low", ploam_stored - stored_before));
      check(ploam_dropped - dropped_before == 2, $sformatf(
            "%0d messages dropped with the FIFO full", ploam_dropped - dropped_before));
      check(pl_valid, "stored messages offered");
    end
    pl_hold = 1'b0;
    drain(1'b1);
  endtask

  // The burst cut at every kind of position, by a cut marker and by an early end
  task automatic cut_at(input shape_t shape, input int unsigned delivered);
    shape_t cut;
    for (int unsigned early = 0; early < 2; early++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        cut = shape;
        cut.cut_at = delivered;
        cut.early_end = early[0];
        cut.cut_in_parity = parity[0];
        add_token(TokenReceived, 0, cut);
      end
    end
  endtask

  task automatic test_truncate();
    shape_t shape;
    int unsigned start;
    random_rates();

    // In the header, in the PLOAMu message and right after it
    shape = clean_shape(2, 5, 1'b1, 1'b1);
    cut_at(shape, 1);
    cut_at(shape, 2);
    cut_at(shape, 7);
    cut_at(shape, PloamWords);
    cut_at(shape, 1 + PloamWords);

    // At, in and after a DBRu word, in a payload, between allocations, before the trailer
    shape = clean_shape(3, 6, 1'b1, 1'b0);
    shape.grant[1] = 1;
    start = alloc_start(shape, 0);
    cut_at(shape, start);
    cut_at(shape, start + 1);
    cut_at(shape, start + 3);
    cut_at(shape, start + 5);
    cut_at(shape, start + 6);
    cut_at(shape, start + 7);
    cut_at(shape, burst_length(shape) - 1);
    drain(1'b1);

    // Zero grants behind the cut, a cut in a long FEC burst and one without FEC
    shape = clean_shape(4, 0, 1'b0, 1'b0);
    shape.grant[0] = 4;
    cut_at(shape, 3);
    cut_at(shape, 5);
    shape = clean_shape(2, 70, 1'b1, 1'b0);
    cut_at(shape, 54);
    cut_at(shape, 55);
    cut_at(shape, 100);
    shape.fec = 1'b0;
    cut_at(shape, 54);
    cut_at(shape, 100);
    drain(1'b1);

    // A header error wins over the cut
    shape = clean_shape(2, 5, 1'b1, 1'b1);
    shape.header_flips = 3;
    cut_at(shape, 1);
    cut_at(shape, 6);
    shape.header_flips = 1;
    shape.onu_wrong = 1'b1;
    cut_at(shape, 1);
    cut_at(shape, 9);
    drain(1'b1);

    // A message cut short while the FIFO is full is dropped once
    pl_hold = 1'b1;
    shape   = clean_shape(1, 3, 1'b1, 1'b1);
    repeat (PloamSlots) add_token(TokenReceived, 0, shape);
    cut_at(shape, 6);
    add_token(TokenReceived, 0, shape);
    drain(1'b0);
    pl_hold = 1'b0;
    drain(1'b1);
  endtask

  task automatic test_random();
    for (int unsigned round = 0; round < 8; round++) begin
      random_rates();
      repeat (60) begin
        int unsigned pick;
        int unsigned missed;
        pick   = $urandom_range(99, 0);
        missed = ($urandom_range(99, 0) < 15) ? $urandom_range(2, 1) : 0;
        if (pick < 75) add_token(TokenReceived, missed, random_shape(1'b1, 1'b1));
        else if (pick < 88) add_token(TokenLost, missed, random_shape(1'b0, 1'b0));
        else add_token(TokenUndescribed, missed, random_shape(1'b0, 1'b0));
      end
      // Now and then the PLOAMu port stops for a while
      pl_hold = $urandom_range(99, 0) < 30;
      repeat ($urandom_range(3000, 200)) @(posedge clk);
      pl_hold = 1'b0;
      drain(1'b1);
    end
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    string test;
    errors = 0;
    checks = 0;
    cycle = 0;
    count_stalls = 1'b0;
    stalls = 0;
    next_frame = 1;
    pl_hold = 1'b0;
    pl_word = 0;
    stored_events = 0;
    reads_done = 0;
    data_in = '0;
    token_in = '0;
    alloc_in = '0;
    set_rates(100, 100, 100, 100);
    if (!$value$plusargs("TEST=%s", test)) test = "basic";

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    check(!pl_valid && !beat_valid, "outputs quiet in reset");
    rst_n = 1'b1;

    case (test)
      "basic": test_basic();
      "truncate": test_truncate();
      "random": test_random();
      default: $fatal(1, "unknown test %s", test);
    endcase

    check(desc_pops == records_seen, $sformatf(
          "%0d descriptors popped, %0d records", desc_pops, records_seen));
    check(ploam_words_seen == PloamWords * ploam_stored, "PLOAMu words against stored messages");
    check(reports_seen > 0 && records_seen > 0, "reports and records came out");
    if (test == "truncate") begin
      check(outcome_seen[OutcomeTruncated] > 40 && cut_open_seen != 0, "truncated reports");
    end
    if (test == "basic") begin
      check(
          outcome_seen[OutcomeHeaderFail] != 0 && outcome_seen[OutcomeOnuMismatch] != 0 &&
                outcome_seen[OutcomeMissed] != 0 && outcome_seen[OutcomeLost] != 0 &&
                crc_fail_seen != 0 && bip_seen != 0 && ploam_dropped != 0,
          "every basic case reached");
    end
    if (test == "random") begin
      for (int outcome = 0; outcome <= 5; outcome++) begin
        check(outcome_seen[outcome] != 0, $sformatf("outcome %0d reached", outcome));
      end
      check(crc_fail_seen != 0 && bip_seen != 0 && cut_open_seen != 0 && ploam_dropped != 0,
            "random damage reached");
    end

    $display(
        "fs %s: %0d beats (%0d payload, %0d records, %0d reports), %0d messages stored, %0d dropped",
        test, beats_seen, payload_seen, records_seen, reports_seen, ploam_stored, ploam_dropped);
    if (errors == 0) begin
      $display("fs %s: %0d checks passed", test, checks);
      $display("PASS");
    end else begin
      $error("fs %s: %0d of %0d checks failed", test, errors, checks);
    end
    $finish;
  end

endmodule
