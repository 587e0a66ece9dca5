// Stimulus, drivers, monitors and scoreboard of the upstream burst receiver testbench

package olv_usrx_env_pkg;

  import olv_usrx_pkg::*;
  import olv_usrx_codec_pkg::*;
  import olv_usrx_model_pkg::*;

  localparam int MaxErrorsShown = 30;
  localparam int StaleCycles = 20_000;
  localparam int ResetLeaveEdge = 3;
  localparam int MinStartGap = 6;
  localparam int StallLimit = 3000;
  localparam int ParseSlack = 8;
  localparam int MinBurstWords = 11;

  typedef enum int {
    EventStart,
    EventLost,
    EventNone
  } event_e;

  // Register map
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegIdlePort = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h00c;
  localparam logic [ApbAddrW-1:0] RegIrqMask = 12'h010;
  localparam logic [ApbAddrW-1:0] RegOnuSel = 12'h020;
  localparam logic [ApbAddrW-1:0] RegOnuSymbols = 12'h024;
  localparam logic [ApbAddrW-1:0] RegCounter = 12'h100;
  localparam logic [ApbDataW-1:0] IdValue = 32'h5553_5258;

  // One burst on the line, with its descriptors, content, faults and schedule
  class usrx_plan;
    usrx_desc_t desc[$];
    logic [WordW-1:0] data[$];
    logic [WordW-1:0] line[$];
    int header_positions[$];
    int header_limits[$];
    int dbru_positions[$];

    // Data and line as sealed, before channel faults, and the bits flipped in headers before that
    logic [WordW-1:0] sealed_data[$];
    logic [WordW-1:0] sealed_line[$];
    logic [WordW-1:0] header_faults[int];

    event_e kind = EventStart;
    bit push = 1;
    bit late;
    logic [FrameW-1:0] frame;
    logic [TimeW-1:0] start_time;
    int send_words = -1;
    int extra_words;
    int gap = MinStartGap;
    int hole_percent;

    bit pushed;
    bit event_sent;

    // With start_after set, the event waits for that many of the plan's descriptors to be taken,
    // then start_delay cycles, and not for the rest
    int start_after;
    int start_delay;
    int taken;
    longint taken_cycle;

    function bit fec();
      return desc.size() > 0 && desc[0].fec;
    endfunction

    function int words_to_send();
      return (send_words < 0 || send_words > line.size()) ? line.size() : send_words;
    endfunction
  endclass

  // Builds FS bursts from descriptors with encoders of its own
  class usrx_builder;
    logic [PortW-1:0] idle_port = IdlePortDefault;
    int idle_percent = 10;
    int pli_zero_percent = 5;
    int max_payload_words = 24;
    int fill_percent = 10;
    int new_frame_percent = 25;
    logic [FrameW-1:0] frame = 16'd100;
    logic [TimeW-1:0] start_time = 16'd0;

    // Keys rise through StartTime and then the frame, which wraps
    function void next_key();
      if ($urandom_range(99, 0) < new_frame_percent || start_time > 16'hf000) begin
        frame++;
        start_time = TimeW'($urandom_range(200, 0));
      end else begin
        start_time += TimeW'($urandom_range(300, 1));
      end
    endfunction

    function logic [PortW-1:0] random_port();
      logic [PortW-1:0] port;
      do port = PortW'($urandom()); while (port == idle_port);
      return port;
    endfunction

    function logic [63:0] xgem_header(int pli, logic [PortW-1:0] port);
      logic [63:0] header = {$urandom(), $urandom()};
      header[63:50] = PliW'(pli);
      header[47:32] = port;
      return hec_encode(header, XgemHeaderW);
    endfunction

    // XGEM frames back to back over the words of an allocation, remainder left as filler
    function void payload(usrx_plan plan, int words);
      int limit = plan.data.size() + words;
      int remaining, frame_words, pli;
      logic [63:0] header;
      while (plan.data.size() < limit) begin
        remaining = limit - plan.data.size();
        if (remaining < HeaderWords) begin
          plan.data.push_back($urandom());
          continue;
        end
        if ($urandom_range(99, 0) < fill_percent) frame_words = remaining;
        else frame_words = $urandom_range(HeaderWords + max_payload_words, HeaderWords);
        if (frame_words > remaining) frame_words = remaining;
        if (frame_words == remaining - 1 && $urandom_range(1, 0)) frame_words--;
        pli = 0;
        if (frame_words > HeaderWords)
          pli = 4 * (frame_words - HeaderWords - 1) + $urandom_range(4, 1);
        else if ($urandom_range(99, 0) >= pli_zero_percent && remaining > HeaderWords) continue;
        header =
            xgem_header(pli, ($urandom_range(99, 0) < idle_percent) ? idle_port : random_port());
        plan.header_positions.push_back(plan.data.size());
        plan.header_limits.push_back(limit);
        plan.data.push_back(header[63:32]);
        plan.data.push_back(header[31:0]);
        for (int i = HeaderWords; i < frame_words; i++) plan.data.push_back($urandom());
      end
    endfunction

    // Descriptors and content up to the trailer
    function usrx_plan burst(int onu, bit fec, bit ploam, int grants[$], bit dbru[$],
                             int alloc_base = -1);
      usrx_plan plan = new();
      usrx_desc_t desc;
      logic [23:0] bufocc;
      next_key();
      plan.frame = frame;
      plan.start_time = start_time;
      foreach (grants[i]) begin
        desc = '0;
        desc.alloc_id = AllocW'(alloc_base < 0 ? $urandom() : alloc_base + i);
        desc.onu_id = (i == 0) ? OnuIdW'(onu) : OnuIdW'($urandom());
        desc.grant = GrantW'(grants[i]);
        desc.dbru = dbru[i];
        desc.ploam = (i == 0) ? ploam : 1'($urandom());
        desc.fec = (i == 0) ? fec : 1'($urandom());
        desc.frame = frame;
        desc.start_time = start_time;
        desc.last = i == grants.size() - 1;
        plan.desc.push_back(desc);
      end

      plan.data.push_back(32'(hec_encode({32'd0, OnuIdW'(onu), IndW'($urandom()), 13'd0}, FsHeaderW
                          )));
      if (ploam) repeat (MessageWords) plan.data.push_back($urandom());
      foreach (grants[i]) begin
        if (dbru[i] && grants[i] >= 1) begin
          bufocc = 24'($urandom());
          plan.dbru_positions.push_back(plan.data.size());
          plan.data.push_back(dbru_word(bufocc));
          payload(plan, grants[i] - 1);
        end else begin
          payload(plan, grants[i]);
        end
      end
      return plan;
    endfunction

    // A burst of random shape whose data words come to about the given length
    function usrx_plan random_burst(int onu, bit fec, int data_words, int max_allocs = 4);
      int allocs = $urandom_range(max_allocs, 1);
      bit ploam = $urandom_range(3, 0) == 0;
      int budget = data_words - 2 - (ploam ? MessageWords : 0);
      int grants[$];
      bit dbru[$];
      if (budget < allocs) budget = allocs;
      for (int i = 0; i < allocs; i++) begin
        grants.push_back(i == allocs - 1 ? budget : $urandom_range(budget - (allocs - 1 - i), 0));
        budget -= grants[i];
        dbru.push_back($urandom_range(1, 0));
      end
      return burst(onu, fec, ploam, grants, dbru);
    endfunction

    // Trailer and FEC; faults in the content go in before this
    function void seal(usrx_plan plan, logic [WordW-1:0] bip_fault = '0);
      logic [WordW-1:0] bip = bip_fault;
      logic [WordW-1:0] chunk[$];
      foreach (plan.data[i]) bip ^= plan.data[i];
      plan.data.push_back(bip);
      plan.sealed_data = plan.data;
      plan.line.delete();
      if (!plan.fec()) begin
        plan.line = plan.data;
        plan.sealed_line = plan.line;
        return;
      end
      for (int first = 0; first < plan.data.size(); first += DataPerCw) begin
        chunk = plan.data[first:((first+DataPerCw > plan.data.size()) ?
                                  plan.data.size() : first + DataPerCw) - 1];
        plan.line = {plan.line, chunk, rs_encode(chunk)};
      end
      plan.sealed_line = plan.line;
    endfunction

    function void fault(usrx_plan plan, int position, logic [WordW-1:0] mask);
      if (!plan.header_faults.exists(position)) plan.header_faults[position] = '0;
      plan.header_faults[position] ^= mask;
      plan.data[position] ^= mask;
    endfunction

    function usrx_plan sealed_burst(int onu, bit fec, bit ploam, int grants[$], bit dbru[$]);
      usrx_plan plan = burst(onu, fec, ploam, grants, dbru);
      seal(plan);
      return plan;
    endfunction

    // Content faults
    function void flip_fs_header(usrx_plan plan, int bits);
      int positions [$];
      int bit_index;
      while (positions.size() < bits) begin
        bit_index = $urandom_range(FsHeaderW - 1, 0);
        if (!(bit_index inside {positions})) positions.push_back(bit_index);
      end
      foreach (positions[i]) fault(plan, 0, 32'd1 << positions[i]);
    endfunction

    function void wrong_onu(usrx_plan plan);
      logic [OnuIdW-1:0] onu = plan.desc[0].onu_id + OnuIdW'($urandom_range(1023, 1));
      plan.data[0] = 32'(hec_encode({32'd0, onu, plan.data[0][21:13], 13'd0}, FsHeaderW));
      plan.header_faults.delete(0);
    endfunction

    function void flip_xgem_header(usrx_plan plan, int index, int bits);
      int positions[$];
      int bit_index, word;
      while (positions.size() < bits) begin
        bit_index = $urandom_range(XgemHeaderW - 1, 0);
        if (!(bit_index inside {positions})) positions.push_back(bit_index);
      end
      word = plan.header_positions[index];
      foreach (positions[i])
      if (positions[i] >= 32) fault(plan, word, 32'd1 << (positions[i] - 32));
      else fault(plan, word + 1, 32'd1 << positions[i]);
    endfunction

    // A header whose frame runs past its allocation
    function void overrun_pli(usrx_plan plan, int index);
      int word = plan.header_positions[index];
      int room = plan.header_limits[index] - word - HeaderWords;
      int pli = 4 * room + $urandom_range(4, 1);
      logic [63:0] header = {plan.data[word], plan.data[word+1]};
      if (pli > 16383) pli = 16383;
      header[63:50] = PliW'(pli);
      header = hec_encode(header, XgemHeaderW);
      plan.data[word] = header[63:32];
      plan.data[word+1] = header[31:0];
      plan.header_faults.delete(word);
      plan.header_faults.delete(word + 1);
    endfunction

    function void bad_crc(usrx_plan plan, int index);
      plan.data[plan.dbru_positions[index]][7:0] ^= 8'($urandom_range(255, 1));
    endfunction

    // Channel faults: symbol errors in one codeword; region 0 anywhere, 1 early data, 2 parity
    function void symbol_errors(usrx_plan plan, int codeword, int count, int region = 0,
                                bit clustered = 0);
      int data_total = plan.data.size();
      int first_word = codeword * LineWordsPerCw;
      int data_words = data_total - codeword * DataPerCw;
      int symbols, low, high, position, start;
      int positions[$];
      if (data_words > DataPerCw) data_words = DataPerCw;
      symbols = 4 * (data_words + ParityPerCw);
      if (count > symbols) count = symbols;
      case (region)
        1: begin
          low  = 0;
          high = (4 * data_words < 2 * count + 8) ? 4 * data_words - 1 : 2 * count + 7;
        end
        2: begin
          low  = symbols - 4 * ParityPerCw;
          high = symbols - 1;
        end
        default: begin
          low  = 0;
          high = symbols - 1;
        end
      endcase
      if (high - low + 1 < count) begin
        low  = 0;
        high = symbols - 1;
      end
      start = $urandom_range(high - count + 1, low);
      while (positions.size() < count) begin
        position = clustered ? start + positions.size() : $urandom_range(high, low);
        if (!(position inside {positions})) positions.push_back(position);
      end
      foreach (positions[i])
      plan.line[first_word+positions[i]/4][8*(3-positions[i]%4)+:8] ^= 8'($urandom_range(255, 1));
    endfunction

    function int codewords(usrx_plan plan);
      return plan.fec() ? (plan.data.size() + DataPerCw - 1) / DataPerCw : 0;
    endfunction

    // Indices drawn first, so that the compound assignment reads and writes one bit
    function void line_bit_errors(usrx_plan plan, int count);
      int word, bit_index;
      repeat (count) begin
        word = $urandom_range(plan.line.size() - 1, 0);
        bit_index = $urandom_range(31, 0);
        plan.line[word][bit_index] ^= 1'b1;
      end
    endfunction

    // An event for a key nobody pushed: random words, no descriptors
    function usrx_plan undescribed(int words);
      usrx_plan plan = new();
      next_key();
      plan.frame = frame;
      plan.start_time = start_time;
      plan.push = 0;
      repeat (words) plan.line.push_back($urandom());
      return plan;
    endfunction
  endclass

  // PLOAMu message as seen at the port
  typedef struct {
    logic [WordW-1:0]  words[$];
    logic [OnuIdW-1:0] onu_id;
    logic              err;
    longint            last_cycle;
    bit                framing_ok;
    int                stalled;
  } seen_ploam_t;

  // Samples for the testbench's covergroups; region is 1 for errors in data symbols only, 2 for
  // parity symbols only, 0 otherwise
  typedef struct {
    int errors;
    int region;
  } cover_codeword_t;

  typedef struct {
    bit xgem;
    int flips;
    int corrected;
  } cover_header_t;

  typedef struct {
    ploam_fate_e fate;
    int          stalled;
  } cover_ploam_t;

  typedef struct {
    int gap;
    int run;
  } cover_gap_t;

  typedef enum int {
    ResetIdle,
    ResetDraining,
    ResetReceiving
  } reset_phase_e;

  class usrx_env;
    virtual olv_usrx_if vif;
    usrx_config_t config_;
    usrx_model model;
    usrx_builder builder;
    string test_name;

    // Results
    int checks;
    int errors;
    longint cycle;
    int stalls;
    int max_stall;

    // Reset tracking
    int edges_out_of_reset;
    int edges_in_reset;
    int ready_edges;
    int ready_rise_edge;
    bit active;
    bit was_active;

    // Observed outputs waiting for the model
    usrx_status_t seen_status[$];
    usrx_report_t seen_report[$];
    usrx_report_t report_log[$];
    longint seen_report_records[$];
    usrx_frame_t seen_beat[$];
    longint seen_status_cycles[$];
    longint seen_report_cycles[$];
    longint seen_beat_cycles[$];
    seen_ploam_t seen_ploam[$];
    seen_ploam_t ploam_partial;
    bit ploam_open;
    longint records_seen;
    longint stored_pop_cycles[$];

    // Counts for the figures
    longint status_matched;
    longint reports_matched;
    longint beats_matched;
    longint ploam_matched;
    longint ploam_dropped_seen;
    longint last_output_cycle;
    longint last_report_cycle;
    longint last_record_cycle;
    longint start_cycles[$];
    longint sof_cycles[$];
    longint words_sent;
    longint first_word_cycle;
    longint last_word_cycle;

    // Counter events in the cycle of their output transfer, for reads in mid-traffic
    typedef struct {
      longint cycle;
      int     index;
      longint amount;
    } counter_event_t;
    counter_event_t counter_events[$];
    bit log_counters;
    longint last_apb_cycle;
    longint live_last[NumCounters];

    typedef struct {
      longint cycle;
      int     onu;
      longint amount[NumOnuCounters];
    } onu_event_t;
    onu_event_t onu_events[$];

    // Hold checks of the valid/ready ports
    bit pl_waiting;
    usrx_ploam_t pl_held;
    int ploam_stall;

    // Functional coverage: the plan on the line and the samples the testbench takes
    usrx_plan line_plan;
    usrx_plan matched_plan;
    int idle_cycles;
    int burst_words;
    int minimum_run;
    cover_codeword_t cover_codewords[$];
    int cover_last_codewords[$];
    cover_header_t cover_headers[$];
    seen_frame_t cover_frames[$];
    seen_burst_t cover_bursts[$];
    seen_event_t cover_events[$];
    seen_long_t cover_long_bursts[$];
    int long_orders[3];
    int long_lost;
    cover_ploam_t cover_ploams[$];
    cover_gap_t cover_gaps[$];
    reset_phase_e cover_resets[$];

    // APB
    semaphore apb_lock;

    bit trace = $test$plusargs("trace");

    function void trace_start();
      string text = "";
      if (model.line_state != model.LineReceiving) begin
        $display("[%0d] start of frame %0d time %0d undescribed", cycle, vif.phy_frame,
                 vif.phy_start_time);
        return;
      end
      foreach (model.current.desc[i])
      text = {
        text,
        $sformatf(" %0d%s", model.current.desc[i].grant, model.current.desc[i].dbru ? "d" : "")
      };
      $display("[%0d] start of frame %0d time %0d fec %0d ploam %0d length %0d grants%s", cycle,
               vif.phy_frame, vif.phy_start_time, model.current.desc[0].fec,
               model.current.desc[0].ploam, model.line_length, text);
    endfunction

    bit strict_queue_limits;
    int held_breaches;
    longint held_max;

    // Descriptors taken, each checked against the hold rule once its parse slack has passed
    typedef struct {
      longint cycle;
      longint count;
    } take_t;
    take_t takes[$];

    // Stimulus knobs
    int ready_percent = 100;
    int desc_gap_max;
    bit stall_is_error;
    int onus_used[int];

    function new(virtual olv_usrx_if vif_value, usrx_config_t config_value, string name);
      vif = vif_value;
      config_ = config_value;
      test_name = name;
      model = new(config_value);
      builder = new();
      apb_lock = new(1);
      void'($value$plusargs("max_errors=%d", errors_shown));
    endfunction

    int errors_shown = MaxErrorsShown;

    function void error(string message);
      errors++;
      if (errors <= errors_shown) $error("[%0d] %s", cycle, message);
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) error(message);
    endfunction

    // Drive every input to its idle value
    function void idle_inputs();
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.desc_valid <= 0;
      vif.desc <= '0;
      vif.phy_valid <= 0;
      vif.phy_data <= '0;
      vif.phy_start <= 0;
      vif.phy_lost <= 0;
      vif.phy_frame <= '0;
      vif.phy_start_time <= '0;
    endfunction

    task wait_cycles(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    task reset(int cycles = 4);
      @(negedge vif.clk);
      vif.rst_n = 0;
      idle_inputs();
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1;
      do @(posedge vif.clk); while (!active);
    endtask

    // ------------------------------------------------------------------
    // Monitor and scoreboard, once per clock edge
    // ------------------------------------------------------------------

    function void sample ();
      usrx_phy_t phy;
      bit push, matched, access;
      usrx_plan receiving_plan = matched_plan;
      cycle++;

      if (!vif.rst_n) begin
        if (was_active) on_reset();
        edges_out_of_reset = 0;
        if (edges_in_reset < 2) edges_in_reset++;
      end else if (edges_out_of_reset < ResetLeaveEdge) begin
        edges_out_of_reset++;
        edges_in_reset = 2;
      end
      active = vif.rst_n && edges_out_of_reset >= ResetLeaveEdge;

      // A random start state holds until the first edge in reset, so the outputs are checked from
      // the second
      if (!active && edges_in_reset >= 2) begin
        check(
            !vif.desc_ready && !vif.pready && !vif.xg_valid && !vif.st_valid && !vif.pl_valid
              && !vif.br_valid,
            $sformatf(
            "output active during reset: desc_ready %0d pready %0d xg %0d st %0d pl %0d br %0d",
            vif.desc_ready,
            vif.pready,
            vif.xg_valid,
            vif.st_valid,
            vif.pl_valid,
            vif.br_valid
            ));
      end
      if (!active) begin
        pl_waiting  = 0;
        ploam_stall = 0;
        return;
      end
      if (!was_active) begin
        was_active = 1;
        ready_edges = ResetLeaveEdge;
        ready_rise_edge = 0;
      end
      if (ready_edges > 0) begin
        if (vif.desc_ready) begin
          ready_rise_edge = ready_edges;
          ready_edges = 0;
        end else begin
          ready_edges++;
        end
      end

      monitor_outputs();
      check_held();

      phy.valid = vif.phy_valid;
      phy.data = vif.phy_data;
      phy.start = vif.phy_start;
      phy.lost = vif.phy_lost;
      phy.frame = vif.phy_frame;
      phy.start_time = vif.phy_start_time;
      push = vif.desc_valid && vif.desc_ready;
      if (push) check_queue_room();
      if (phy.start) start_cycles.push_back(cycle);
      if (phy.valid) begin
        words_sent++;
        if (first_word_cycle == 0) first_word_cycle = cycle;
        last_word_cycle = cycle;
      end
      sample_gap(phy);

      // A cause set in the cycle of its W1C write stays set, so the write goes first. A counter
      // event in the cycle of a CTRL clear is lost, so that write goes after the step and after
      // the outputs of the cycle are compared.
      access = vif.psel && vif.penable && vif.pready;
      if (access) last_apb_cycle = cycle;
      if (access && vif.pwrite && vif.paddr == RegIrqStatus) model.apb_write(vif.paddr, vif.pwdata);
      model.step(phy, push, vif.desc, cycle);
      matched = phy.start && model.seen_events.size() > 0 &&
          model.seen_events[$].kind == PhyMatchedStart;
      take_cover(receiving_plan);
      if (matched) matched_plan = plan_on_line(phy);
      if (trace && phy.start) trace_start();

      compare();
      if (access && vif.pwrite && vif.paddr != RegIrqStatus) model.apb_write(vif.paddr, vif.pwdata);
    endfunction

    // The queue limits that desc_ready must keep. Tests of the queues fail on a breach, the others
    // count it.
    function void check_queue_room();
      takes.push_back('{cycle, model.descriptors_taken + 1});
      checks++;
      if (model.waiting.size() >= config_.burst_depth && !vif.phy_start && !vif.phy_lost) begin
        held_breaches++;
        if (strict_queue_limits)
          error($sformatf("descriptor taken with %0d complete bursts waiting", model.waiting.size()
                ));
      end
    endfunction

    // A descriptor taken in cycle c finds at most desc_depth taken up to c without a record by
    // c + 8. Records come in descriptor order, so those are the last ones taken.
    function void check_held();
      longint held;
      while (takes.size() > 0 && takes[0].cycle + ParseSlack <= cycle) begin
        take_t take = takes.pop_front();
        held = take.count - records_seen;
        checks++;
        if (held > config_.desc_depth) begin
          held_breaches++;
          if (held > held_max) held_max = held;
          if (strict_queue_limits)
            error($sformatf(
                  "descriptor taken at %0d with %0d held at %0d (depth %0d)",
                  take.cycle,
                  held,
                  take.cycle + ParseSlack,
                  config_.desc_depth
                  ));
        end
      end
    endfunction

    function void monitor_outputs();
      usrx_ploam_t word;
      if (vif.st_valid) begin
        seen_status.push_back(vif.st);
        seen_status_cycles.push_back(cycle);
        records_seen++;
        last_output_cycle = cycle;
        last_record_cycle = cycle;
        if (log_counters && vif.st.crc_fail) log_event(CntCrcFailures, 1);
      end
      if (vif.br_valid) begin
        seen_report.push_back(vif.br);
        report_log.push_back(vif.br);
        seen_report_records.push_back(records_seen);
        seen_report_cycles.push_back(cycle);
        last_output_cycle = cycle;
        last_report_cycle = cycle;
        if (log_counters) log_report(vif.br);
      end
      if (vif.xg_valid) begin
        seen_beat.push_back(vif.xg);
        seen_beat_cycles.push_back(cycle);
        if (vif.xg.sof) sof_cycles.push_back(cycle);
        last_output_cycle = cycle;
        if (log_counters && vif.xg.sof) log_event(CntXgemFrames, 1);
      end

      // PLOAMu: payload held while offered, words gathered into messages
      word = vif.pl;
      if (pl_waiting) check(vif.pl_valid && word == pl_held, "pl_* changed before it was taken");
      pl_waiting = vif.pl_valid && !vif.pl_ready;
      if (pl_waiting) ploam_stall++;
      pl_held = word;
      if (vif.pl_valid && vif.pl_ready) begin
        last_output_cycle = cycle;
        if (word.first || !ploam_open) begin
          if (ploam_open) error("PLOAMu message cut short at the port");
          ploam_partial.words.delete();
          ploam_partial.onu_id = word.onu_id;
          ploam_partial.err = word.err;
          ploam_partial.framing_ok = word.first;
          ploam_open = 1;
        end
        ploam_partial.words.push_back(word.data);
        if (word.onu_id != ploam_partial.onu_id || word.err != ploam_partial.err)
          ploam_partial.framing_ok = 0;
        if (word.last != (ploam_partial.words.size() == MessageWords)) ploam_partial.framing_ok = 0;
        if (word.last || ploam_partial.words.size() >= MessageWords) begin
          check(ploam_partial.framing_ok, "PLOAMu message framing: pl_first, pl_last or 12 words");
          ploam_partial.last_cycle = cycle;
          ploam_partial.stalled = ploam_stall;
          ploam_stall = 0;
          seen_ploam.push_back(ploam_partial);
          ploam_open = 0;
        end
      end
    endfunction

    function void log_event(counter_e index, longint amount);
      if (amount != 0) counter_events.push_back('{cycle, index, amount});
    endfunction

    function void log_report(usrx_report_t report);
      bit received = report.outcome inside {OutcomeOk, OutcomeHeaderFail, OutcomeOnuMismatch,
                                            OutcomeTruncated};
      log_event(CntBursts, received);
      log_event(CntLost, report.outcome == OutcomeLost);
      log_event(CntMissed, report.outcome == OutcomeMissed);
      log_event(CntTruncated, report.outcome == OutcomeTruncated);
      log_event(CntCodewords, report.cw_count);
      log_event(CntCwCorrected, report.cw_corrected);
      log_event(CntSymbols, report.symbols);
      log_event(CntCwFailed, report.cw_failed);
      log_event(CntHeaderErrors, report.outcome inside {OutcomeHeaderFail, OutcomeOnuMismatch});
      log_event(CntBipErrors, report.bip_errors);
      if (received && report.onu_id < config_.num_onu)
        onu_events.push_back(
            '{cycle, int'(report.onu_id),
            '{report.symbols, report.cw_failed, report.bip_errors, report.hec_failures}});
    endfunction

    // Per-ONU updates of one ONU up to a cycle
    function longint onu_logged(int onu, int index, longint last_cycle);
      longint total = 0;
      foreach (onu_events[i])
      if (onu_events[i].onu == onu && onu_events[i].cycle <= last_cycle)
        total += onu_events[i].amount[index];
      return total;
    endfunction

    // Events of a counter up to a cycle, from the port log
    function longint logged(int index, longint last_cycle);
      longint total = 0;
      foreach (counter_events[i])
      if (counter_events[i].index == index && counter_events[i].cycle <= last_cycle)
        total += counter_events[i].amount;
      return total;
    endfunction

    // A counter read in mid-traffic sees every event at least four cycles old and none of its
    // own cycle
    task live_counter_read(int index);
      logic [ApbDataW-1:0] value;
      bit err;
      longint access, low, high;
      apb(0, RegCounter + ApbAddrW'(4 * index), '0, value, err);
      @(negedge vif.clk);
      access = last_apb_cycle;
      check(!err, "pslverr on a counter read");

      // Counters of events with no output transfer only rise, up to their final value
      if (!(index inside {[CntBursts : CntTruncated], [CntCodewords : CntXgemFrames],
                          CntCrcFailures})) begin
        check(value >= live_last[index], $sformatf(
              "COUNTER[%0d] fell from %0d to %0d", index, live_last[index], value));
        live_last[index] = value;
        return;
      end
      low  = logged(index, access - 4);
      high = logged(index, access - 1);
      check(value >= low && value <= high, $sformatf(
            "COUNTER[%0d] read %0d in mid-traffic, expected %0d to %0d", index, value, low, high));
    endtask

    function void check_live_final();
      foreach (live_last[i])
      check(live_last[i] <= model.counters[i], $sformatf(
            "COUNTER[%0d] read %0d in mid-traffic, above its final %0d",
            i,
            live_last[i],
            model.counters[i]
            ));
    endfunction

    function string status_text(usrx_status_t record);
      return $sformatf(
          "alloc %0d frame %0d dbru %0d bufocc %06x crc_fail %0d words %0d",
          record.alloc_id,
          record.frame,
          record.dbru,
          record.bufocc,
          record.crc_fail,
          record.words
      );
    endfunction

    function string report_text(usrx_report_t report);
      return $sformatf(
          {
            "onu %0d frame %0d start %0d ind %03x outcome %0d bip %0d cw %0d/%0d/%0d",
            " symbols %0d hec %0d"
          },
          report.onu_id,
          report.frame,
          report.start_time,
          report.ind,
          report.outcome,
          report.bip_errors,
          report.cw_count,
          report.cw_corrected,
          report.cw_failed,
          report.symbols,
          report.hec_failures
      );
    endfunction

    function string beat_text(usrx_frame_t beat);
      return $sformatf(
          {
            "data %08x sof %0d eof %0d bytes %0d err %0d pli %0d key %0d port %04x options %05x",
            " lf %0d alloc %0d onu %0d"
          },
          beat.data,
          beat.sof,
          beat.eof,
          beat.bytes,
          beat.err,
          beat.pli,
          beat.key_index,
          beat.port_id,
          beat.options,
          beat.lf,
          beat.alloc_id,
          beat.onu_id
      );
    endfunction

    // Pad bytes of the last beat carry no meaning; everything else must match
    function bit beat_equal(usrx_frame_t seen, usrx_frame_t expected);
      usrx_frame_t a = seen, b = expected;
      logic [WordW-1:0] mask = '1;
      if (b.bytes inside {[1 : 3]}) mask = ~(32'hffff_ffff >> (8 * b.bytes));
      a.data &= mask;
      b.data &= mask;
      return a == b;
    endfunction

    function void compare();
      while (seen_status.size() > 0 && model.exp_status.size() > 0) begin
        usrx_status_t seen = seen_status.pop_front();
        exp_status_t  expected = model.exp_status.pop_front();
        if (seen_status_cycles.pop_front() <= model.cleared_cycle)
          model.count_record(expected.record, -1);
        checks++;
        status_matched++;
        if (seen != expected.record)
          error($sformatf(
                "status record\n  seen     %s\n  expected %s",
                status_text(
                    seen
                ),
                status_text(
                    expected.record
                )
                ));
      end

      while (seen_report.size() > 0 && model.exp_report.size() > 0) begin
        usrx_report_t seen = seen_report.pop_front();
        longint records_before = seen_report_records.pop_front();
        exp_report_t expected = model.exp_report.pop_front();
        if (seen_report_cycles.pop_front() <= model.cleared_cycle)
          model.count_report(expected.report, -1);
        checks += 2;
        reports_matched++;
        if (seen != expected.report)
          error($sformatf(
                "burst report\n  seen     %s\n  expected %s",
                report_text(
                    seen
                ),
                report_text(
                    expected.report
                )
                ));
        if (records_before < expected.records)
          error($sformatf(
                "report of frame %0d ahead of its records (%0d seen, %0d due)",
                seen.frame,
                records_before,
                expected.records
                ));
        onus_used[int'(seen.onu_id)] = 1;
      end

      while (seen_beat.size() > 0 && model.exp_beat.size() > 0) begin
        usrx_frame_t seen = seen_beat.pop_front();
        exp_beat_t   expected = model.exp_beat.pop_front();
        if (seen_beat_cycles.pop_front() <= model.cleared_cycle)
          model.count_beat(expected.beat, -1);
        checks++;
        beats_matched++;
        if (!beat_equal(seen, expected.beat))
          error($sformatf(
                "XGEM beat %0d\n  seen     %s\n  expected %s",
                beats_matched,
                beat_text(
                    seen
                ),
                beat_text(
                    expected.beat
                )
                ));
      end

      while (seen_ploam.size() > 0) begin
        if (!match_ploam(seen_ploam[0])) break;
        void'(seen_ploam.pop_front());
      end
    endfunction

    function bit ploam_equal(seen_ploam_t seen, ploam_msg_t expected);
      if (seen.words.size() != MessageWords) return 0;
      foreach (expected.words[i]) if (seen.words[i] != expected.words[i]) return 0;
      return seen.onu_id == expected.onu_id && seen.err == expected.err;
    endfunction

    // A message the block dropped must have met a full FIFO when it was parsed
    function void ploam_dropped(ploam_msg_t message);
      int occupied = 0;
      foreach (stored_pop_cycles[i]) if (stored_pop_cycles[i] >= message.first_cycle) occupied++;
      checks++;
      ploam_dropped_seen++;
      if (occupied < config_.ploam_depth)
        error($sformatf(
              "PLOAMu message %08x.. dropped with %0d of %0d slots in use",
              message.words[0],
              occupied,
              config_.ploam_depth
              ));
      cover_ploams.push_back('{PloamDroppedFull, 0});
      model.ploam_outcome(0);
    endfunction

    // Returns 0 when the expected messages do not yet reach the one seen
    function bit match_ploam(seen_ploam_t seen);
      int found = -1;
      foreach (model.exp_ploam[i])
      if (ploam_equal(seen, model.exp_ploam[i])) begin
        found = i;
        break;
      end
      if (found < 0) begin
        // The message may belong to the burst still on the line
        if (model.line_state == model.LineReceiving) return 0;
        error($sformatf(
              "PLOAMu message %08x.. onu %0d err %0d not expected",
              seen.words[0],
              seen.onu_id,
              seen.err
              ));
        return 1;
      end
      repeat (found) ploam_dropped(model.exp_ploam.pop_front());
      void'(model.exp_ploam.pop_front());
      stored_pop_cycles.push_back(seen.last_cycle);
      cover_ploams.push_back('{PloamStored, seen.stalled});
      model.ploam_outcome(1);
      ploam_matched++;
      return 1;
    endfunction

    // Start gaps and runs of minimum bursts at the minimum gap
    function void sample_gap(usrx_phy_t phy);
      if (phy.start) begin
        if (idle_cycles == MinStartGap && burst_words > 0 && burst_words <= MinBurstWords)
          minimum_run++;
        else minimum_run = 0;
        cover_gaps.push_back('{idle_cycles, minimum_run});
        burst_words = 0;
      end
      if (phy.valid) begin
        burst_words++;
        idle_cycles = 0;
      end else begin
        idle_cycles++;
      end
    endfunction

    // The plan whose start the model matched, if the driver put it on the line
    function usrx_plan plan_on_line(usrx_phy_t phy);
      if (line_plan == null || line_plan.sealed_line.size() == 0) return null;
      if (line_plan.frame != phy.frame || line_plan.start_time != phy.start_time) return null;
      return line_plan;
    endfunction

    // Model observations into covergroup samples. Error counts come from the plan: the line as
    // sent against the line as sealed, and the header bits against their content before faults.
    function void take_cover(usrx_plan plan);
      while (model.seen_codewords.size() > 0) begin
        seen_codeword_t codeword = model.seen_codewords.pop_front();
        if (codeword.last) cover_last_codewords.push_back(codeword.data_words);
        if (plan != null) cover_codewords.push_back(codeword_errors(plan, codeword));
      end
      while (model.seen_headers.size() > 0) begin
        seen_header_t header = model.seen_headers.pop_front();
        if (plan != null)
          cover_headers.push_back('{header.xgem, header_flips(plan, header), header.corrected});
      end
      while (model.seen_frames.size() > 0) cover_frames.push_back(model.seen_frames.pop_front());
      while (model.seen_bursts.size() > 0) cover_bursts.push_back(model.seen_bursts.pop_front());
      while (model.seen_events.size() > 0) cover_events.push_back(model.seen_events.pop_front());
      while (model.seen_long_bursts.size() > 0) begin
        seen_long_t burst = model.seen_long_bursts.pop_front();
        long_orders[burst.order]++;
        long_lost += burst.lost;
        cover_long_bursts.push_back(burst);
      end
      for (; model.ploam_cuts > 0; model.ploam_cuts--)
      cover_ploams.push_back('{PloamDroppedCut, 0});
    endfunction

    function cover_codeword_t codeword_errors(usrx_plan plan, seen_codeword_t codeword);
      int first = codeword.index * LineWordsPerCw;
      int data_symbols = 4 * codeword.data_words;
      int in_data = 0, in_parity = 0, symbol;
      cover_codeword_t result;
      for (int w = 0; w < codeword.data_words + ParityPerCw; w++)
      for (int b = 0; b < 4; b++) begin
        symbol = 4 * w + b;
        if (plan.line[first+w][8*(3-b)+:8] != plan.sealed_line[first+w][8*(3-b)+:8]) begin
          if (symbol < data_symbols) in_data++;
          else in_parity++;
        end
      end
      result.errors = in_data + in_parity;
      result.region = (in_data > 0 && in_parity == 0) ? 1 : (in_parity > 0 && in_data == 0) ? 2 : 0;
      return result;
    endfunction

    function int header_flips(usrx_plan plan, seen_header_t header);
      logic [63:0] clean = '0;
      int words = header.xgem ? 2 : 1;
      for (int i = 0; i < words; i++) begin
        int position = header.position + i;
        logic [WordW-1:0] word = plan.sealed_data[position];
        if (plan.header_faults.exists(position)) word ^= plan.header_faults[position];
        clean = {clean[31:0], word};
      end
      return popcount32(
          clean[63:32] ^ header.received[63:32]
      ) + popcount32(
          clean[31:0] ^ header.received[31:0]
      );
    endfunction

    // Outputs left at a reset: what came out must have been expected, what did not is gone
    function void on_reset();
      if (model.line_state == model.LineReceiving) cover_resets.push_back(ResetReceiving);
      else if (model.exp_status.size() > 0 || model.exp_report.size() > 0 ||
               model.exp_beat.size() > 0 || model.exp_ploam.size() > 0)
        cover_resets.push_back(ResetDraining);
      else cover_resets.push_back(ResetIdle);
      model.cut_at_reset(cycle);
      take_cover(matched_plan);
      matched_plan = null;
      idle_cycles  = 0;
      minimum_run  = 0;
      burst_words  = 0;
      compare();
      check(seen_status.size() == 0 && seen_report.size() == 0 && seen_beat.size() == 0, $sformatf(
            "outputs before the reset that the model did not expect: %0d/%0d/%0d",
            seen_status.size(),
            seen_report.size(),
            seen_beat.size()
            ));
      foreach (model.exp_status[i])
      if (model.exp_status[i].cycle < cycle - StaleCycles)
        error($sformatf("status record never came: %s", status_text(model.exp_status[i].record)));
      foreach (model.exp_report[i])
      if (model.exp_report[i].cycle < cycle - StaleCycles)
        error($sformatf("report never came: %s", report_text(model.exp_report[i].report)));
      seen_status.delete();
      seen_report.delete();
      seen_report_records.delete();
      seen_beat.delete();
      seen_status_cycles.delete();
      seen_report_cycles.delete();
      seen_beat_cycles.delete();
      seen_ploam.delete();
      ploam_open = 0;
      stored_pop_cycles.delete();
      takes.delete();
      records_seen = 0;
      model.descriptors_taken = 0;
      model.records_predicted = 0;
      model.hard_reset();
      was_active = 0;
    endfunction

    // ------------------------------------------------------------------
    // Drivers
    // ------------------------------------------------------------------

    task push_desc(usrx_desc_t desc);
      vif.desc_valid <= 1;
      vif.desc <= desc;
      do @(posedge vif.clk); while (!vif.desc_ready);
      vif.desc_valid <= 0;
    endtask

    task drive_descriptors(usrx_plan plans[$]);
      foreach (plans[i]) begin
        if (!plans[i].push) continue;
        while (plans[i].late && !plans[i].event_sent) @(posedge vif.clk);
        foreach (plans[i].desc[j]) begin
          push_desc(plans[i].desc[j]);
          plans[i].taken++;
          if (plans[i].taken == plans[i].start_after) plans[i].taken_cycle = cycle;
          if (desc_gap_max > 0) wait_cycles($urandom_range(desc_gap_max, 0));
        end
        plans[i].pushed = 1;
      end
    endtask

    task drive_line(usrx_plan plans[$]);
      int stall, words;
      foreach (plans[i]) begin
        usrx_plan plan = plans[i];
        if (plan.kind == EventNone) continue;

        // Gap, then wait for the descriptors unless they are meant to come late
        repeat (plan.gap < 1 ? 1 : plan.gap) @(posedge vif.clk);
        // A line that waits too long goes ahead, and the burst turns undescribed. Otherwise missed
        // bursts that fill the queue would wait for an event that waits for them.
        stall = 0;
        if (plan.start_after > 0) begin
          wait_taken(plan);
        end else begin
          while (plan.push && !plan.late && !plan.pushed && stall < StallLimit) begin
            @(posedge vif.clk);
            stall++;
          end
          if (stall > 0) begin
            stalls++;
            if (stall > max_stall) max_stall = stall;
            if (stall_is_error) error($sformatf("line held %0d cycles for descriptors", stall));
          end
        end

        vif.phy_frame <= plan.frame;
        vif.phy_start_time <= plan.start_time;
        if (plan.kind == EventLost) begin
          vif.phy_lost <= 1;
          @(posedge vif.clk);
          plan.event_sent = 1;
          vif.phy_lost <= 0;
          continue;
        end

        words = plan.words_to_send();
        line_plan = plan;
        for (int w = 0; w < words + plan.extra_words; w++) begin
          while (w > 0 && plan.hole_percent > 0 && $urandom_range(
              99, 0
          ) < plan.hole_percent) begin
            vif.phy_valid <= 0;
            vif.phy_start <= 0;
            @(posedge vif.clk);
          end
          vif.phy_valid <= 1;
          vif.phy_start <= w == 0;
          vif.phy_data  <= (w < words) ? plan.line[w] : $urandom();
          @(posedge vif.clk);
          if (w == 0) plan.event_sent = 1;
        end
        vif.phy_valid <= 0;
        vif.phy_start <= 0;
      end
    endtask

    // The event of a plan whose descriptors outrun the queue
    task wait_taken(usrx_plan plan);
      int waited = 0;
      while (plan.taken < plan.start_after && waited < StallLimit) begin
        @(posedge vif.clk);
        waited++;
      end
      if (plan.taken < plan.start_after) begin
        error($sformatf(
              "line went ahead with %0d of the %0d descriptors due taken",
              plan.taken,
              plan.start_after
              ));
        return;
      end
      while (cycle < plan.taken_cycle + plan.start_delay) @(posedge vif.clk);
    endtask

    task drive_ready();
      forever begin
        vif.pl_ready <= $urandom_range(99, 0) < ready_percent;
        @(posedge vif.clk);
      end
    endtask

    // Descriptors ahead of the line, with the line waiting for them
    task run(usrx_plan plans[$]);
      fork
        drive_descriptors(plans);
        drive_line(plans);
      join
    endtask

    task apb(bit write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata,
             output logic [ApbDataW-1:0] rdata, output bit err);
      int waits;
      apb_lock.get();
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      @(posedge vif.clk);
      vif.penable <= 1;
      waits = -1;
      do begin
        @(posedge vif.clk);
        waits++;
      end while (!vif.pready);
      check(waits == 0 || addr inside {[RegOnuSel : RegOnuSymbols + 12]}, $sformatf(
            "pready low for %0d cycles on an access to %03x", waits, addr));
      rdata = vif.prdata;
      err   = vif.pslverr;
      vif.psel <= 0;
      vif.penable <= 0;
      apb_lock.put();
    endtask

    task reg_read(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
      bit err;
      apb(0, addr, '0, data, err);
      check(!err, $sformatf("pslverr reading %03x", addr));
    endtask

    task reg_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
      logic [ApbDataW-1:0] unused;
      bit err;
      apb(1, addr, data, unused, err);
      check(!err, $sformatf("pslverr writing %03x", addr));
    endtask

    // ------------------------------------------------------------------
    // End of a test
    // ------------------------------------------------------------------

    // Wait until every expected output has come and the ports have been quiet for a while
    task drain(int quiet_cycles = 2000, int limit = 200_000);
      int waited = 0;
      ready_percent = 100;
      while (waited < limit) begin
        @(posedge vif.clk);
        waited++;
        if (model.exp_status.size() == 0 && model.exp_report.size() == 0 &&
            model.exp_beat.size() == 0 && model.exp_ploam.size() == 0 &&
            seen_ploam.size() == 0 && cycle - last_output_cycle > quiet_cycles &&
            model.line_state != model.LineReceiving)
          break;
      end
      compare();
      // Messages still expected after a quiet spell were dropped
      while (model.exp_ploam.size() > 0) ploam_dropped(model.exp_ploam.pop_front());
      check(model.exp_status.size() == 0, $sformatf(
            "%0d status records never came", model.exp_status.size()));
      if (model.exp_status.size() > 0)
        error($sformatf("first missing record: %s", status_text(model.exp_status[0].record)));
      check(model.exp_report.size() == 0, $sformatf(
            "%0d reports never came", model.exp_report.size()));
      if (model.exp_report.size() > 0)
        error($sformatf("first missing report: %s", report_text(model.exp_report[0].report)));
      check(model.exp_beat.size() == 0, $sformatf("%0d XGEM beats never came", model.exp_beat.size()
            ));
      check(
          seen_status.size() == 0 && seen_report.size() == 0 && seen_beat.size() == 0 &&
            seen_ploam.size() == 0,
          $sformatf(
          "outputs the model did not expect: %0d records, %0d reports, %0d beats, %0d messages",
          seen_status.size(),
          seen_report.size(),
          seen_beat.size(),
          seen_ploam.size()
          ));
      if (seen_beat.size() > 0) error($sformatf("first extra beat: %s", beat_text(seen_beat[0])));
      if (seen_status.size() > 0)
        error($sformatf("first extra record: %s", status_text(seen_status[0])));
      if (seen_report.size() > 0)
        error($sformatf("first extra report: %s", report_text(seen_report[0])));

      // One record per descriptor taken, except for bursts still waiting for an event
      begin
        longint waiting_desc = 0;
        foreach (model.waiting[i]) waiting_desc += model.waiting[i].desc.size();
        if (model.building != null) waiting_desc += model.building.desc.size();
        check(records_seen + waiting_desc == model.descriptors_taken, $sformatf(
              "%0d descriptors taken, %0d records, %0d still waiting",
              model.descriptors_taken,
              records_seen,
              waiting_desc
              ));
      end
    endtask

    // Global counters, per-ONU counters and interrupt causes against the model
    task check_registers();
      logic [ApbDataW-1:0] value;
      counter_e name;
      for (int i = 0; i < NumCounters; i++) begin
        reg_read(RegCounter + ApbAddrW'(4 * i), value);
        name = counter_e'(i);
        check(value == 32'(model.counters[i]), $sformatf(
              "COUNTER[%0d] %s: expected %0d, read %0d", i, name.name(), model.counters[i], value));
      end
      reg_read(RegIrqStatus, value);
      check(value[7:0] == model.irq_causes, $sformatf(
            "IRQ_STATUS: expected %02x, read %02x", model.irq_causes, value[7:0]));
      foreach (onus_used[onu]) check_onu(onu);
    endtask

    task check_onu(int onu, bit clear = 0);
      logic [ApbDataW-1:0] value;
      string names[NumOnuCounters] = '{"symbols", "failed codewords", "BIP", "HEC"};
      reg_write(RegOnuSel, (clear ? 32'h1_0000 : 32'h0) | 32'(onu));
      for (int i = 0; i < NumOnuCounters; i++) begin
        reg_read(RegOnuSymbols + ApbAddrW'(4 * i), value);
        if (onu < config_.num_onu) begin
          check(
              value == 32'(model.onu_counters[onu][i]), $sformatf(
              "ONU %0d %s: expected %0d, read %0d", onu, names[i], model.onu_counters[onu][i], value
              ));
          if (clear) model.onu_counters[onu][i] = 0;
        end else begin
          check(value == 0, $sformatf("ONU %0d beyond num_onu reads %0d", onu, value));
        end
      end
    endtask

    // Summary and the PASS line
    function void finish();
      $display("checks %0d: records %0d, reports %0d, beats %0d, PLOAMu %0d stored and %0d dropped",
               checks, status_matched, reports_matched, beats_matched, ploam_matched,
               ploam_dropped_seen);
      if (held_breaches > 0)
        $display(
            "descriptor queue limits breached %0d times, up to %0d held of %0d",
            held_breaches,
            held_max,
            config_.desc_depth
        );
      if (errors == 0 && checks > 0 && reports_matched > 0) begin
        $display("test %s: %0d checks passed", test_name, checks);
        $display("PASS");
      end else begin
        $error("test %s: %0d errors in %0d checks, %0d reports compared", test_name, errors,
               checks, reports_matched);
      end
    endfunction
  endclass

endpackage
