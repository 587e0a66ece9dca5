// Transaction-level reference model of the upstream burst receiver

package olv_usrx_model_pkg;

  import olv_usrx_pkg::*;
  import olv_usrx_codec_pkg::*;

  // Signed copies of the package sizes, to keep comparisons signed
  localparam int HeaderWords = int'(XgemHeaderWords);
  localparam int MessageWords = int'(PloamWords);
  localparam int DataPerCw = int'(CwDataWords);
  localparam int ParityPerCw = int'(CwParityWords);
  localparam int LineWordsPerCw = int'(CwWords);

  localparam int NumCounters = 20;
  localparam int NumOnuCounters = 4;

  typedef enum int {
    CntBursts,
    CntLost,
    CntMissed,
    CntTruncated,
    CntUndescribed,
    CntExcessWords,
    CntCodewords,
    CntCwCorrected,
    CntSymbols,
    CntCwFailed,
    CntHeaderErrors,
    CntBipErrors,
    CntXgemFrames,
    CntHecCorrected,
    CntHecFailed,
    CntDelineationLosses,
    CntPloamReceived,
    CntPloamDropped,
    CntCrcFailures,
    CntLongBursts
  } counter_e;

  typedef enum int {
    IrqHeader,
    IrqCwFailed,
    IrqLostMissed,
    IrqUndescribed,
    IrqTruncated,
    IrqXgemHec,
    IrqPloamDropped,
    IrqPloamStored
  } irq_cause_e;

  // One expected PLOAMu message; first_cycle is when its first word came off the line
  typedef struct {
    logic [WordW-1:0]  words[PloamWords];
    logic [OnuIdW-1:0] onu_id;
    logic              err;
    longint            first_cycle;
  } ploam_msg_t;

  typedef struct {
    usrx_frame_t beat;
    longint      cycle;
  } exp_beat_t;

  typedef struct {
    usrx_status_t record;
    longint       cycle;
  } exp_status_t;

  // A counter event at the input, raised a fixed number of cycles after it
  typedef struct {
    counter_e        index;
    longint unsigned amount;
    longint          cycle;
  } raised_event_t;

  // Cycles from an input to the counter event that it raises
  localparam int UndescribedRaise = 2;
  localparam int ExcessWordRaise = 3;
  localparam int LongBurstRaise = 1;

  // Observations for the testbench's covergroups, drained by the environment every cycle
  typedef enum int {
    PhyMatchedStart,
    PhyMatchedLost,
    PhyUndescribedStart,
    PhyUndescribedLost
  } phy_event_e;

  typedef enum int {
    PloamStored,
    PloamDroppedFull,
    PloamDroppedCut
  } ploam_fate_e;

  // A codeword decoded whole: its place in the burst and its data words
  typedef struct {
    int index;
    int data_words;
    bit last;
  } seen_codeword_t;

  // A header as it reached the HEC decoder; position is its first word among the data words
  typedef struct {
    bit          xgem;
    int          position;
    logic [63:0] received;
    int          corrected;
  } seen_header_t;

  // A delineated frame; spans is 0 without FEC, 1 inside one codeword and 2 across several
  typedef struct {
    bit idle;
    int spans;
    bit failed;
    bit cut;
  } seen_frame_t;

  typedef struct {
    bit            fec;
    usrx_outcome_e outcome;
  } seen_burst_t;

  typedef struct {
    phy_event_e kind;
    bit         cut;
  } seen_event_t;

  // Where the event of a dropped burst fell among its descriptors
  typedef enum int {
    LongEventBeforeDrop,
    LongEventBeforeLast,
    LongEventAfterLast
  } long_event_e;

  typedef struct {
    int          extra;
    long_event_e order;
    bit          lost;
  } seen_long_t;

  // records counts the status records up to the burst's last one
  typedef struct {
    usrx_report_t report;
    longint       cycle;
    longint       records;
  } exp_report_t;

  // One burst as described: its descriptors in push order
  class usrx_burst;
    usrx_desc_t desc[$];
    bit dropped;
    bit event_seen;
    long_event_e event_order;
    bit event_lost;

    function logic [FrameW-1:0] frame();
      return desc[0].frame;
    endfunction

    function logic [TimeW-1:0] start_time();
      return desc[0].start_time;
    endfunction

    function int data_words();
      int total = 2 + (desc[0].ploam ? MessageWords : 0);
      foreach (desc[i]) total += desc[i].grant;
      return total;
    endfunction

    function int line_words();
      int data = data_words();
      if (!desc[0].fec) return data;
      return data + ParityPerCw * ((data + DataPerCw - 1) / DataPerCw);
    endfunction
  endclass

  class usrx_model;
    usrx_config_t config_;

    // Registers the parser depends on
    bit enable = 1;
    bit trace = $test$plusargs("trace");
    logic [PortW-1:0] idle_port = IdlePortDefault;

    // Descriptor side
    usrx_burst waiting[$];
    usrx_burst building;
    usrx_burst dropped[$];
    longint descriptors_taken;
    longint records_predicted;

    // Line side
    typedef enum int {
      LineExcess,
      LineReceiving,
      LineUndescribed
    } line_state_e;
    line_state_e line_state = LineExcess;
    usrx_burst current;
    logic [WordW-1:0] line_words[$];
    longint line_cycles[$];
    int line_length;

    // Predicted outputs, in port order
    exp_status_t exp_status[$];
    exp_report_t exp_report[$];
    exp_beat_t exp_beat[$];
    ploam_msg_t exp_ploam[$];

    // Counters and interrupt causes
    longint unsigned counters[NumCounters];
    longint unsigned onu_counters[][NumOnuCounters];
    logic [7:0] irq_causes;

    longint unsigned counter_max;

    // A CTRL clear drops every event raised in its cycle or before. Events of an output transfer
    // are raised with the transfer, those below at a fixed cycle after their input.
    raised_event_t raising[$];
    longint cleared_cycle = -1;
    longint now;

    // Codeword totals for the measured figures
    longint cw_corrected_total;
    longint cw_failed_total;
    longint bursts_received;

    // Coverage observations, kept across a reset until the environment takes them
    seen_codeword_t seen_codewords[$];
    seen_header_t seen_headers[$];
    seen_frame_t seen_frames[$];
    seen_burst_t seen_bursts[$];
    seen_event_t seen_events[$];
    seen_long_t seen_long_bursts[$];
    int ploam_cuts;

    // Data words of failed codewords, of the burst being parsed
    bit word_failed[$];

    function new(usrx_config_t config_value);
      config_ = config_value;
      counter_max = (longint'(1) << config_value.counter_w) - 1;
      onu_counters = new[config_value.num_onu];
      hard_reset();
    endfunction

    function void bump(counter_e index, longint unsigned amount = 1);
      counters[index] += amount;
      if (counters[index] > counter_max) counters[index] = counter_max;
    endfunction

    function void clear_counters();
      foreach (counters[i]) counters[i] = 0;
    endfunction

    function void raise_later(counter_e index, longint cycle);
      bump(index);
      raising.push_back('{index, 1, cycle});
    endfunction

    // Counts of one report, at its output transfer
    function void count_report(usrx_report_t report, int sign = 1);
      bit received = report.outcome inside {OutcomeOk, OutcomeHeaderFail, OutcomeOnuMismatch,
                                            OutcomeTruncated};
      count(CntBursts, received, sign);
      count(CntLost, report.outcome == OutcomeLost, sign);
      count(CntMissed, report.outcome == OutcomeMissed, sign);
      count(CntTruncated, report.outcome == OutcomeTruncated, sign);
      count(CntHeaderErrors, report.outcome inside {OutcomeHeaderFail, OutcomeOnuMismatch}, sign);
      count(CntCodewords, report.cw_count, sign);
      count(CntCwCorrected, report.cw_corrected, sign);
      count(CntSymbols, report.symbols, sign);
      count(CntCwFailed, report.cw_failed, sign);
      count(CntBipErrors, report.bip_errors, sign);
    endfunction

    function void count_record(usrx_status_t record, int sign = 1);
      count(CntCrcFailures, record.crc_fail, sign);
    endfunction

    function void count_beat(usrx_frame_t beat, int sign = 1);
      count(CntXgemFrames, beat.sof, sign);
    endfunction

    // An output transfer seen before a clear and predicted after it is taken back. A saturated
    // counter is left alone.
    function void count(counter_e index, longint unsigned amount, int sign);
      if (sign > 0) bump(index, amount);
      else if (counters[index] < counter_max)
        counters[index] = counters[index] > amount ? counters[index] - amount : 0;
    endfunction

    // CTRL bit 1: what is left are the outputs still to come and the input events raised later.
    // The HEC, delineation and PLOAMu counts are taken as raised when the model predicts them,
    // which the specification allows anywhere from the start word to the report.
    function void clear_at(longint cycle);
      raised_event_t later[$];
      clear_counters();
      foreach (exp_report[i]) count_report(exp_report[i].report);
      foreach (exp_status[i]) count_record(exp_status[i].record);
      foreach (exp_beat[i]) count_beat(exp_beat[i].beat);
      foreach (raising[i])
      if (raising[i].cycle > cycle) begin
        bump(raising[i].index, raising[i].amount);
        later.push_back(raising[i]);
      end
      raising = later;
      cleared_cycle = cycle;
    endfunction

    // Every state a reset discards
    function void hard_reset();
      enable = 1;
      idle_port = IdlePortDefault;
      waiting.delete();
      building = null;
      dropped.delete();
      current = null;
      line_state = LineExcess;
      line_words.delete();
      line_cycles.delete();
      exp_status.delete();
      exp_report.delete();
      exp_beat.delete();
      exp_ploam.delete();
      clear_counters();
      raising.delete();
      foreach (onu_counters[i, j]) onu_counters[i][j] = 0;
      irq_causes = 0;
    endfunction

    // The burst in flight as if cut at the reset, for outputs that may already have left
    function void cut_at_reset(longint cycle);
      if (line_state == LineReceiving) finish_burst(1, cycle);
      line_state = LineExcess;
    endfunction

    // Register writes as seen at the APB port
    function void apb_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
      case (addr)
        12'h004: begin
          enable = data[0];
          if (data[1]) clear_at(now);
        end
        12'h008: idle_port = data[PortW-1:0];
        12'h00c: irq_causes &= ~data[7:0];
        default: ;
      endcase
    endfunction

    // One clock edge out of reset: the event, the word, then the descriptor pushed
    function void step(usrx_phy_t phy, bit push, usrx_desc_t desc, longint cycle);
      now = cycle;
      while (raising.size() > 0 && raising[0].cycle <= cycle) void'(raising.pop_front());

      if (enable && (phy.start || phy.lost)) take_event(phy, cycle);

      if (phy.valid) begin
        case (line_state)
          LineReceiving: begin
            line_words.push_back(phy.data);
            line_cycles.push_back(cycle);
            if (line_words.size() == line_length) finish_burst(0, cycle);
          end
          LineUndescribed: ;
          default: raise_later(CntExcessWords, cycle + ExcessWordRaise);
        endcase
      end

      if (push) begin
        descriptors_taken++;
        if (building == null) building = new();
        building.desc.push_back(desc);
        if (building.dropped) push_record(empty_record(desc), cycle);
        else if (building.desc.size() == config_.desc_depth && !desc.last) drop_burst(cycle);
        if (desc.last) begin
          if (building.dropped) close_dropped(cycle);
          else waiting.push_back(building);
          building = null;
        end
      end
    endfunction

    // A burst of more than desc_depth descriptors, known at its desc_depth-th: empty records for
    // the descriptors held now and for each one still to come, no event needed
    function void drop_burst(longint cycle);
      building.dropped = 1;
      foreach (building.desc[i]) push_record(empty_record(building.desc[i]), cycle);
      raise_later(CntLongBursts, cycle + LongBurstRaise);
    endfunction

    // Its last descriptor taken: the missed report, and the burst kept only to cover its event
    function void close_dropped(longint cycle);
      report_retired(building, OutcomeMissed, cycle);
      if (building.event_seen) sample_long(building);
      else dropped.push_back(building);
    endfunction

    function void sample_long(usrx_burst burst);
      seen_long_bursts.push_back('{burst.desc.size() - config_.desc_depth, burst.event_order,
                                 burst.event_lost});
    endfunction

    // The undescribed event of a dropped burst, or of one still being pushed
    function void note_long_event(usrx_phy_t phy);
      while (dropped.size() > 0 && key_older(
          dropped[0].frame(), dropped[0].start_time(), phy.frame, phy.start_time
      ))
      void'(dropped.pop_front());
      if (dropped.size() > 0 && dropped[0].frame() == phy.frame &&
          dropped[0].start_time() == phy.start_time) begin
        dropped[0].event_order = LongEventAfterLast;
        dropped[0].event_lost  = phy.lost;
        sample_long(dropped.pop_front());
      end else if (building != null && !building.event_seen && building.frame() == phy.frame &&
                   building.start_time() == phy.start_time) begin
        building.event_seen  = 1;
        building.event_order = building.dropped ? LongEventBeforeLast : LongEventBeforeDrop;
        building.event_lost  = phy.lost;
      end
    endfunction

    function void take_event(usrx_phy_t phy, longint cycle);
      seen_event_t seen;
      seen.cut = line_state == LineReceiving;
      if (line_state == LineReceiving) finish_burst(1, cycle);
      line_state = LineExcess;

      while (waiting.size() > 0 && key_older(
          waiting[0].frame(), waiting[0].start_time(), phy.frame, phy.start_time
      ))
      retire_burst(waiting.pop_front(), OutcomeMissed, cycle);

      if (waiting.size() > 0 && waiting[0].frame() == phy.frame &&
          waiting[0].start_time() == phy.start_time) begin
        if (phy.lost) begin
          seen.kind = PhyMatchedLost;
          retire_burst(waiting.pop_front(), OutcomeLost, cycle);
        end else begin
          seen.kind = PhyMatchedStart;
          current = waiting.pop_front();
          line_state = LineReceiving;
          line_length = current.line_words();
          line_words.delete();
          line_cycles.delete();
        end
      end else begin
        seen.kind = phy.lost ? PhyUndescribedLost : PhyUndescribedStart;
        note_long_event(phy);
        raise_later(CntUndescribed, cycle + UndescribedRaise);
        irq_causes[IrqUndescribed] = 1;
        if (phy.start) line_state = LineUndescribed;
      end
      seen_events.push_back(seen);
    endfunction

    function usrx_status_t empty_record(usrx_desc_t desc);
      usrx_status_t record = '0;
      record.alloc_id = desc.alloc_id;
      record.frame = desc.frame;
      return record;
    endfunction

    function void push_record(usrx_status_t record, longint cycle);
      exp_status.push_back('{record, cycle});
      records_predicted++;
      count_record(record);
    endfunction

    function usrx_report_t base_report(usrx_burst burst, usrx_outcome_e outcome);
      usrx_report_t report = '0;
      report.onu_id = burst.desc[0].onu_id;
      report.frame = burst.frame();
      report.start_time = burst.start_time();
      report.outcome = outcome;
      return report;
    endfunction

    // Lost and missed bursts: empty records, a report with every count 0
    function void retire_burst(usrx_burst burst, usrx_outcome_e outcome, longint cycle);
      foreach (burst.desc[i]) push_record(empty_record(burst.desc[i]), cycle);
      report_retired(burst, outcome, cycle);
    endfunction

    function void report_retired(usrx_burst burst, usrx_outcome_e outcome, longint cycle);
      exp_report.push_back('{base_report(burst, outcome), cycle, records_predicted});
      seen_bursts.push_back('{burst.desc[0].fec, outcome});
      count_report(exp_report[$].report);
      irq_causes[IrqLostMissed] = 1;
    endfunction

    // Codewords of the received line words: data words, their damage and the counts
    function void decode_line(output logic [WordW-1:0] data[$], output bit damaged[$],
                              output longint data_cycles[$], inout usrx_report_t report);
      int total_data = current.data_words();
      int received = line_words.size();
      logic [WordW-1:0] codeword[$];
      int symbols, offset, cw_data;
      bit ok;

      data.delete();
      damaged.delete();
      data_cycles.delete();
      word_failed.delete();
      if (!current.desc[0].fec) begin
        data = line_words;
        data_cycles = line_cycles;
        foreach (data[i]) begin
          damaged.push_back(0);
          word_failed.push_back(0);
        end
        return;
      end

      offset = 0;
      for (int first = 0; first < total_data; first += DataPerCw) begin
        cw_data = (total_data - first < DataPerCw) ? total_data - first : DataPerCw;
        if (offset + cw_data + ParityPerCw <= received) begin
          codeword = line_words[offset:offset+cw_data+ParityPerCw-1];
          ok = rs_decode(codeword, symbols);
          seen_codewords.push_back('{first / DataPerCw, cw_data, first + cw_data == total_data});
          report.cw_count++;
          if (ok) begin
            if (symbols > 0) report.cw_corrected++;
            report.symbols += CountW'(symbols);
          end else begin
            report.cw_failed++;
          end
          for (int i = 0; i < cw_data; i++) begin
            data.push_back(codeword[i]);
            damaged.push_back(!ok);
            word_failed.push_back(!ok);
            data_cycles.push_back(line_cycles[offset+i]);
          end
        end else begin
          // Open codeword at a cut: data as received, damaged, not counted
          for (int i = offset; i < received && i < offset + cw_data; i++) begin
            data.push_back(line_words[i]);
            damaged.push_back(1);
            word_failed.push_back(0);
            data_cycles.push_back(line_cycles[i]);
          end
          break;
        end
        offset += cw_data + ParityPerCw;
      end
    endfunction

    // A matched burst has ended: complete, or cut by an event or a reset
    function void finish_burst(bit truncated, longint cycle);
      logic [WordW-1:0] data[$];
      bit damaged[$];
      longint data_cycles[$];
      usrx_report_t report = base_report(current, OutcomeOk);
      logic [63:0] header;
      int flipped, position, received, grant, payload_first;
      bit header_ok;
      usrx_status_t record;
      logic [WordW-1:0] bip;

      line_state = LineExcess;
      bursts_received++;
      decode_line(data, damaged, data_cycles, report);
      received  = data.size();

      // FS header
      header_ok = hec_decode({32'd0, data[0]}, FsHeaderW, header, flipped);
      seen_headers.push_back('{0, 0, {32'd0, data[0]}, header_ok ? flipped : -1});
      if (!header_ok || header[31:22] != current.desc[0].onu_id) begin
        report.outcome = header_ok ? OutcomeOnuMismatch : OutcomeHeaderFail;
        report.ind = header_ok ? header[21:13] : '0;
        foreach (current.desc[i]) push_record(empty_record(current.desc[i]), cycle);
        close_report(report, cycle);
        return;
      end
      report.ind = header[21:13];

      // PLOAMu
      position   = 1;
      if (current.desc[0].ploam) begin
        if (received >= position + MessageWords) begin
          ploam_msg_t message;
          message.err = 0;
          for (int i = 0; i < MessageWords; i++) begin
            message.words[i] = data[position+i];
            message.err |= damaged[position+i];
          end
          message.onu_id = current.desc[0].onu_id;
          message.first_cycle = data_cycles[position];
          exp_ploam.push_back(message);
        end else if (received > position) begin
          // Cut short: dropped and counted once, but only if at least one word came
          bump(CntPloamDropped);
          irq_causes[IrqPloamDropped] = 1;
          ploam_cuts++;
        end
        position += MessageWords;
      end

      // Allocations
      foreach (current.desc[i]) begin
        record = empty_record(current.desc[i]);
        grant = current.desc[i].grant;
        payload_first = position;
        if (current.desc[i].dbru && grant >= 1) begin
          payload_first++;
          if (position < received) begin
            record.dbru = 1;
            record.bufocc = data[position][31:8];
            record.crc_fail = crc8(data[position][31:8]) != data[position][7:0];
          end
        end
        record.words = RxWordsW'(delineate(
            data,
            damaged,
            payload_first,
            position + grant - payload_first,
            current.desc[i],
            report,
            cycle
        ));
        push_record(record, cycle);
        position += grant;
      end

      if (truncated) begin
        report.outcome = OutcomeTruncated;
      end else begin
        bip = '0;
        foreach (data[i]) bip ^= data[i];
        report.bip_errors = BipW'(popcount32(bip));
      end
      close_report(report, cycle);
    endfunction

    // XGEM delineation of one allocation; returns the words of non-idle frames received
    function int delineate(const ref logic [WordW-1:0] data[$], const ref bit damaged[$],
                           input int first, input int length, input usrx_desc_t desc,
                           inout usrx_report_t report, input longint cycle);
      int received = data.size() - first;
      int position = 0;
      int words = 0;
      int frame_words, payload_received, flipped;
      logic [63:0] header;
      logic [PliW-1:0] pli;
      bit err, cut, header_ok;
      usrx_frame_t beat;

      if (received > length) received = length;
      while (length - position >= HeaderWords && position + HeaderWords <= received) begin
        header_ok = hec_decode({data[first+position], data[first+position+1]}, XgemHeaderW, header,
                               flipped);
        seen_headers.push_back('{1, first + position,
                               {data[first+position], data[first+position+1]},
                               header_ok ? flipped : -1});
        if (!header_ok) begin
          report.hec_failures++;
          bump(CntHecFailed);
          bump(CntDelineationLosses);
          irq_causes[IrqXgemHec] = 1;
          break;
        end
        if (flipped > 0) bump(CntHecCorrected);

        pli = header[63:50];
        frame_words = HeaderWords + (int'(pli) + 3) / 4;
        if (frame_words > length - position) begin
          if (trace)
            $display(
                "model: alloc %0d frame of %0d words at %0d of %0d does not fit",
                desc.alloc_id,
                frame_words,
                position,
                length
            );
          bump(CntDelineationLosses);
          irq_causes[IrqXgemHec] = 1;
          break;
        end

        // Frame passed on or consumed, maybe cut short
        payload_received = received - position - HeaderWords;
        if (payload_received > frame_words - HeaderWords)
          payload_received = frame_words - HeaderWords;
        cut = payload_received < frame_words - HeaderWords;
        seen_frames.push_back(
            frame_seen(
            first + position, HeaderWords + payload_received, header[47:32] == idle_port, cut));

        if (header[47:32] == idle_port) begin
          position += frame_words;
          continue;
        end
        err = damaged[first+position] | damaged[first+position+1];
        for (int i = 0; i < payload_received; i++) err |= damaged[first+position+2+i];
        words += HeaderWords + payload_received;
        bump(CntXgemFrames);

        beat = '0;
        beat.pli = pli;
        beat.key_index = header[49:48];
        beat.port_id = header[47:32];
        beat.options = header[31:14];
        beat.lf = header[13];
        beat.alloc_id = desc.alloc_id;
        beat.onu_id = current.desc[0].onu_id;
        if (pli == 0) begin
          beat.sof   = 1;
          beat.eof   = 1;
          beat.bytes = 0;
          beat.err   = err;
          exp_beat.push_back('{beat, cycle});
        end else begin
          for (int i = 0; i < payload_received; i++) begin
            beat.data  = data[first+position+2+i];
            beat.sof   = i == 0;
            beat.eof   = !cut && i == payload_received - 1;
            beat.bytes = (beat.eof && pli[1:0] != 0) ? ByteCountW'(pli[1:0]) : ByteCountW'(4);
            beat.err   = beat.eof ? err : 1'b0;
            exp_beat.push_back('{beat, cycle});
          end
          if (cut) begin
            beat.data  = '0;
            beat.sof   = payload_received == 0;
            beat.eof   = 1;
            beat.bytes = 0;
            beat.err   = 1;
            exp_beat.push_back('{beat, cycle});
          end
        end
        if (cut) break;
        position += frame_words;
      end
      return words;
    endfunction

    // Codewords and failed words under a frame's received words
    function seen_frame_t frame_seen(int first, int words, bit idle, bit cut);
      seen_frame_t seen;
      seen.idle = idle;
      seen.cut = cut;
      seen.failed = 0;
      for (int i = first; i < first + words; i++) seen.failed |= word_failed[i];
      seen.spans = 0;
      if (current.desc[0].fec)
        seen.spans = (first / DataPerCw == (first + words - 1) / DataPerCw) ? 1 : 2;
      return seen;
    endfunction

    function void close_report(usrx_report_t report, longint cycle);
      exp_report.push_back('{report, cycle, records_predicted});
      seen_bursts.push_back('{current.desc[0].fec, report.outcome});
      cw_corrected_total += report.cw_corrected;
      cw_failed_total += report.cw_failed;

      count_report(report);
      if (report.outcome == OutcomeTruncated) irq_causes[IrqTruncated] = 1;
      if (report.outcome inside {OutcomeHeaderFail, OutcomeOnuMismatch}) irq_causes[IrqHeader] = 1;
      if (report.cw_failed > 0) irq_causes[IrqCwFailed] = 1;

      if (report.onu_id < config_.num_onu) begin
        onu_add(report.onu_id, 0, report.symbols);
        onu_add(report.onu_id, 1, report.cw_failed);
        onu_add(report.onu_id, 2, report.bip_errors);
        onu_add(report.onu_id, 3, report.hec_failures);
      end
    endfunction

    function void onu_add(int onu, int index, longint unsigned amount);
      onu_counters[onu][index] += amount;
      if (onu_counters[onu][index] > counter_max) onu_counters[onu][index] = counter_max;
    endfunction

    // The scoreboard tells the model whether the block stored or dropped each message
    function void ploam_outcome(bit stored);
      bump(stored ? CntPloamReceived : CntPloamDropped);
      irq_causes[stored?IrqPloamStored : IrqPloamDropped] = 1;
    endfunction
  endclass

endpackage
