// Top-level test environment of Olivet-DBA
//
// Tests run inside module tb and reach the block only through one olv_env object, env. Tasks
// consume clock cycles and return between clock edges. The calls a test needs:
//
//   env.start()                         reset the block, wait for initialization, start the framer
//   env.reset_dut(cycles)               reset in mid-traffic, then wait for initialization
//   env.run_frames(count)               wait for count strobes
//   env.wait_cycles(count)
//   env.wait_map_done()                 wait until the map of the current frame has ended
//   env.wait_quiet_point()              as above, with room before the next strobe for reads
//
//   env.tcont_set(alloc_id, onu, src, fixed_rate, assured_rate, max_words, weight, hint_en)
//   env.tcont_del(alloc_id), env.onu_set(onu, profile, active), env.profile_set(profile, words)
//   env.param_set(param, value), env.commit()
//   env.command(op, arg0, arg1, arg2, arg3, pslverr)   any CMD_OP push, retried while the queue is full
//   env.add_backlogged(count, num_onus, src, fixed_rate, assured_rate, max_words, weight)
//                                       provision Alloc-IDs 0 to count-1 with a backlog and commit
//
//   env.reg_read(addr, data, pslverr), env.reg_write(addr, data, pslverr)
//   env.read_map_cycles(last, highest)  the MAP_CYCLES fields
//   env.check_counters(), env.check_cmd_result(), env.check_tcont(alloc_id), env.check_onu(onu),
//   env.check_frame_reg(), env.check_quantum() (QUANTUM and LEVEL), env.check_irq(enable), env.check_map_cycles(),
//   env.check_live_regs()
//   env.resync_deficits()               after a fallback map or a map the model cannot predict
//   env.run_frames_resync(count)        the same after each of count frames
//   env.force_strobe(delay)             the next strobe comes early
//
//   env.traffic(alloc_id, kind, words)  per-frame arrivals of a T-CONT (olv_traffic_e)
//   env.population.get(alloc_id)        the T-CONT's queue, served words, mute and force_dbru
//   env.inject_status(alloc_id, st_frame, dbru, bufocc, crc_fail, words)   one extra record
//   env.quiet_port(offset, words), env.quiet_apb(offset, words, status)
//   env.ploam(onu), env.hint(alloc_id, offset, words)
//
//   env.cfg                             sizes and knobs (ready_percent, lateness_max, crc_permille)
//   env.maps[$]                         every ended map: frame, outcome, records, map_done cycle
//   env.current_frame(), env.frames_seen, env.error(message), env.finish()
//
// Every accepted input is passed to the reference model tagged with the frame that accepted it,
// and every map_done is compared with the model's prediction and checked against the invariants.

package olv_env_pkg;

  import olv_pkg::olv_config_t;
  import olv_pkg::BuildCo;
  import olv_pkg::AllocW;
  import olv_pkg::ApbAddrW;
  import olv_pkg::BufOccW;
  import olv_pkg::QuantumW;
  import olv_pkg::FrameW;
  import olv_pkg::SlotW;
  import olv_pkg::WordW;
  import olv_regs_pkg::*;
  import olv_model_pkg::olv_model;
  import olv_model_pkg::model_rec_t;
  import olv_model_pkg::model_ploam_answer_e;
  import olv_model_pkg::PloamTaken;
  import olv_model_pkg::PloamEither;
  import olv_scoreboard_pkg::compare;
  import olv_scoreboard_pkg::check_invariants;

  typedef enum int {
    TrafficIdle,
    TrafficConstant,
    TrafficRandom,
    TrafficBacklog,
    TrafficOnOff
  } olv_traffic_e;

  localparam longint BacklogWords = 1_000_000;
  localparam int BufOccMax = (1 << BufOccW) - 1;
  localparam int WordMax = (1 << WordW) - 1;
  localparam int MaxErrors = 20;
  localparam int NumProfileFields = 4;
  localparam int DbruWord = 1;
  localparam int ResumeTurnOpenBit = 16;
  localparam int ResumeUnfinishedBit = 17;

  // Sizes of the block and knobs of one test
  class olv_test_cfg;
    int num_tcont;
    int num_onu;
    int frame_words;
    int num_profile;
    int cmd_depth;
    int quiet_depth;
    int ploam_depth;
    int max_rounds;
    bit co;

    int ready_percent = 100;
    int lateness_max = 0;
    int crc_permille = 0;
    longint watchdog_cycles;
    bit strict_map_done = 1;
    int hint_ready_low_max = 8;

    function new(olv_config_t block_config);
      num_tcont = block_config.num_tcont;
      num_onu = block_config.num_onu;
      frame_words = block_config.frame_words;
      num_profile = block_config.num_profile;
      cmd_depth = block_config.cmd_depth;
      quiet_depth = block_config.quiet_depth;
      ploam_depth = block_config.ploam_depth;
      max_rounds = block_config.max_rounds;
      co = (block_config.build == BuildCo);
      watchdog_cycles = 100 * longint'(frame_words);
    endfunction
  endclass

  // One T-CONT of the ONU population
  class olv_tcont;
    int alloc_id;
    olv_traffic_e kind = TrafficIdle;
    int words = 0;
    int on_frames = 2;
    int off_frames = 2;
    longint queue = 0;
    longint served = 0;
    longint arrived = 0;
    bit mute = 0;
    bit force_dbru = 0;
    int phase = 0;

    function new(int alloc_id);
      this.alloc_id = alloc_id;
    endfunction

    function void arrive();
      longint words_in;
      case (kind)
        TrafficConstant: words_in = words;
        TrafficRandom: words_in = $urandom_range(2 * words, 0);
        TrafficBacklog: words_in = (queue < BacklogWords) ? BacklogWords - queue : 0;
        TrafficOnOff: begin
          words_in = (phase < on_frames) ? words : 0;
          phase = (phase + 1) % (on_frames + off_frames);
        end
        default: words_in = 0;
      endcase
      queue += words_in;
      arrived += words_in;
    endfunction

    function int send(int data_words);
      int sent;
      sent = (queue < data_words) ? int'(queue) : data_words;
      queue -= sent;
      served += sent;
      return sent;
    endfunction

    function int buffer_occupancy();
      return (queue > BufOccMax) ? BufOccMax : int'(queue);
    endfunction
  endclass

  // ONU population: per-T-CONT queues fed by traffic sources
  class olv_population;
    olv_tcont tconts[int];

    function olv_tcont get(int alloc_id);
      if (!tconts.exists(alloc_id)) tconts[alloc_id] = new(alloc_id);
      return tconts[alloc_id];
    endfunction

    function void arrive_all();
      foreach (tconts[alloc_id]) tconts[alloc_id].arrive();
    endfunction
  endclass

  // One APB access
  class olv_apb_item;
    bit write;
    int unsigned addr;
    int unsigned wdata;
    int unsigned rdata;
    bit pslverr;
    bit done;
    longint setup_cycle;
    longint done_cycle;
    int wait_states;
  endclass

  // APB requester
  class olv_apb_driver;
    virtual olv_dba_if vif;
    olv_apb_item pending[$];
    olv_apb_item current;
    bit access_phase;

    function new(virtual olv_dba_if vif);
      this.vif = vif;
    endfunction

    // Completed access of the sampled cycle, or null
    function olv_apb_item sample (longint now);
      olv_apb_item finished = null;
      if (current != null && access_phase) begin
        if (vif.pready === 1'b1) begin
          current.rdata = vif.prdata;
          current.pslverr = vif.pslverr;
          current.done_cycle = now;
          finished = current;
          current = null;
        end else begin
          current.wait_states++;
        end
      end else if (current != null) begin
        access_phase = 1;
      end
      return finished;
    endfunction

    function void drive(longint now);
      if (current == null && pending.size() > 0) begin
        current = pending.pop_front();
        current.setup_cycle = now + 1;
        access_phase = 0;
      end
      if (current == null) begin
        vif.psel <= 1'b0;
        vif.penable <= 1'b0;
        vif.pwrite <= 1'b0;
      end else begin
        vif.psel <= 1'b1;
        vif.penable <= access_phase;
        vif.pwrite <= current.write;
        vif.paddr <= current.addr[ApbAddrW-1:0];
        vif.pwdata <= current.wdata;
      end
    endfunction
  endclass

  // Allocation-status record on its way from the upstream framer
  typedef struct {
    int alloc_id;
    int st_frame;
    bit dbru;
    int bufocc;
    bit crc_fail;
    int words;
    longint limit_cycle;
  } olv_status_t;

  // Upstream framer: plays the bursts of the map in force and reports every allocation
  class olv_upstream_framer;
    virtual olv_dba_if vif;
    olv_test_cfg cfg;
    olv_population population;
    olv_status_t due[longint][$];
    olv_status_t ready[$];
    longint hold_until = 0;
    int late_records = 0;

    function new(virtual olv_dba_if vif, olv_test_cfg cfg, olv_population population);
      this.vif = vif;
      this.cfg = cfg;
      this.population = population;
    endfunction

    function void schedule(longint cycle, olv_status_t item);
      due[cycle].push_back(item);
    endfunction

    // Bursts of the map in force from the strobe at strobe_cycle
    function void play(model_rec_t records[$], int frame, longint strobe_cycle);
      foreach (records[index]) begin
        olv_tcont tcont;
        olv_status_t item;
        longint end_cycle;
        longint latest;
        int data_words;
        tcont = population.get(records[index].alloc_id);
        data_words = records[index].grant - (records[index].dbru ? DbruWord : 0);
        if (data_words < 0) data_words = 0;
        item.alloc_id = records[index].alloc_id;
        item.st_frame = frame;
        item.words = tcont.send(data_words);
        item.dbru = records[index].dbru || tcont.force_dbru;
        item.bufocc = tcont.buffer_occupancy();
        item.crc_fail = ($urandom_range(999, 0) < cfg.crc_permille);
        item.limit_cycle = strobe_cycle + 2 * longint'(cfg.frame_words) - 1;
        if (tcont.mute) continue;

        // Late records stay clear of the strobe that would make them too old
        end_cycle = strobe_cycle + records[index].start + records[index].grant;
        if (cfg.lateness_max > 0) end_cycle += $urandom_range(cfg.lateness_max, 0);
        latest = item.limit_cycle - 160;
        if (end_cycle > latest) end_cycle = latest;
        schedule(end_cycle, item);
      end
    endfunction

    function void drive(longint now, bit skip);
      olv_status_t item;
      longint cycle;
      while (due.first(
          cycle
      ) && cycle <= now + 1) begin
        olv_status_t arrived[$];
        arrived = due[cycle];
        foreach (arrived[index]) ready.push_back(arrived[index]);
        due.delete(cycle);
      end
      if (ready.size() > 0 && now + 1 >= hold_until && !skip) begin
        item = ready.pop_front();
        if (now + 1 > item.limit_cycle) late_records++;
        vif.st_valid <= 1'b1;
        vif.st_alloc_id <= item.alloc_id[AllocW-1:0];
        vif.st_frame <= item.st_frame[FrameW-1:0];
        vif.st_dbru <= item.dbru;
        vif.st_bufocc <= item.bufocc[BufOccW-1:0];
        vif.st_crc_fail <= item.crc_fail;
        vif.st_words <= item.words[WordW-1:0];
      end else begin
        vif.st_valid <= 1'b0;
      end
    endfunction

  endclass

  // One map as the downstream framer saw it
  class olv_map_result;
    int frame;
    int status;
    model_rec_t records[$];
    longint strobe_cycle;
    int done_cycle = -1;
    int first_record_cycle = -1;
    int first_offer_cycle = -1;
    int abort_cycles[$];
    int deadline;
    bit predictable;
    bit counted;
  endclass

  // Downstream framer: strobes, record collection and backpressure
  class olv_downstream_framer;
    virtual olv_dba_if vif;
    olv_test_cfg cfg;
    int next_frame;
    longint next_strobe;
    model_rec_t collected[$];

    // What the framer holds by its own rule, which does not see the block's reset
    model_rec_t held[$];
    int maps_taken = 0;
    longint ready_cycle = -1;

    function new(virtual olv_dba_if vif, olv_test_cfg cfg);
      this.vif = vif;
      this.cfg = cfg;
      if ($urandom_range(3, 0) == 0) begin
        next_frame = 65536 - $urandom_range(40, 1);
      end else begin
        next_frame = $urandom_range(65535, 0);
      end
    endfunction

    function void drive(longint now);
      bit ready;
      if (now + 1 == next_strobe) begin
        vif.fs_strobe <= 1'b1;
        vif.fs_frame  <= next_frame[FrameW-1:0];
      end else begin
        vif.fs_strobe <= 1'b0;
      end
      ready = ($urandom_range(99, 0) < cfg.ready_percent) || (now + 1 == ready_cycle);
      vif.rec_ready <= ready;
    endfunction

    function void strobe_taken();
      next_frame = (next_frame + 1) % 65536;
      next_strobe += cfg.frame_words;
    endfunction
  endclass

  // Quiet-window request
  typedef struct {
    int offset;
    int words;
  } olv_quiet_t;

  // Activation manager: quiet requests on the port
  class olv_activation_manager;
    virtual olv_dba_if vif;
    olv_quiet_t pending[$];
    bit busy;
    olv_quiet_t current;

    function new(virtual olv_dba_if vif);
      this.vif = vif;
    endfunction

    function void drive(bit allowed);
      if (!busy && pending.size() > 0 && allowed) begin
        current = pending.pop_front();
        busy = 1;
      end
      vif.qw_valid  <= busy;
      vif.qw_offset <= current.offset[3:0];
      vif.qw_words  <= current.words[WordW-1:0];
    endfunction
  endclass

  // Schedule hint
  typedef struct {
    int alloc_id;
    int offset;
    int words;
  } olv_hint_t;

  // DU: schedule hints on the port (co build)
  class olv_du;
    virtual olv_dba_if vif;
    olv_hint_t pending[$];
    bit busy;
    olv_hint_t current;

    function new(virtual olv_dba_if vif);
      this.vif = vif;
    endfunction

    function void drive(bit allowed);
      if (!busy && pending.size() > 0 && allowed) begin
        current = pending.pop_front();
        busy = 1;
      end
      vif.hint_valid <= busy;
      vif.hint_alloc_id <= current.alloc_id[AllocW-1:0];
      vif.hint_offset <= current.offset[2:0];
      vif.hint_words <= current.words[WordW-1:0];
    endfunction
  endclass

  // Accepted quiet window, for the quiet prefix of each map
  typedef struct {
    int frame;
    int offset;
    int words;
  } olv_window_t;

  // Scheduler parameters and overheads as the block holds them live
  typedef struct {
    int min_grant;
    int poll_interval;
    int deadline;
    int overhead[NumProfileFields];
  } olv_params_t;

  class olv_env;
    virtual olv_dba_if vif;
    olv_test_cfg cfg;
    olv_model model;
    olv_population population;
    olv_apb_driver apb;
    olv_upstream_framer upstream;
    olv_downstream_framer downstream;
    olv_activation_manager activation;
    olv_du du;

    // Cycle and block state
    longint now = 0;
    bit in_reset = 1;
    longint release_cycle = -1;
    bit init_known = 0;
    bit running = 0;
    int block_frame = 0;
    int frames_seen = 0;
    longint last_strobe_cycle = 0;

    // Maps
    olv_map_result open_map;
    olv_map_result maps[$];
    model_rec_t expected_normal[$];
    model_rec_t expected_fallback[$];
    bit expected_predictable;
    longint abort_due = -1;
    longint abort_optional = -1;
    longint reset_abort_due = -1;
    bit deadline_aborted = 0;

    // Shadow of what the testbench has configured
    int unsigned args[NumCmdArgs];
    olv_params_t shadow_params;
    olv_params_t armed_params;
    olv_params_t live_params;
    bit commit_armed = 0;
    bit args_known[NumCmdArgs];
    olv_window_t windows[$];

    // APB quiet requests
    longint apb_quiet_cycle = -100;
    int apb_quiet_expected = 0;
    int port_quiet_expected[$];

    // Checks
    int errors = 0;
    int checks = 0;
    int maps_checked = 0;
    int maps_compared = 0;
    int counter_base[NumCounters];
    int irq_base[NumCounters];
    int map_cycles_highest = 0;
    int status_frame[int];
    int hint_ready_low = 0;
    int hint_ready_low_longest = 0;
    bit hint_ready_reported = 0;
    longint last_status_cycle = -1000;
    longint quiet_port_done = 0;
    bit hold_inputs = 0;
    bit verbose = 0;
    int ploam_open_answers = 0;


    function new(virtual olv_dba_if vif, olv_test_cfg cfg);
      this.vif = vif;
      this.cfg = cfg;
      model = new(
          cfg.num_tcont,
          cfg.num_onu,
          cfg.frame_words,
          cfg.num_profile,
          cfg.cmd_depth,
          cfg.quiet_depth,
          cfg.ploam_depth,
          cfg.co
      );
      population = new();
      apb = new(vif);
      upstream = new(vif, cfg, population);
      downstream = new(vif, cfg);
      activation = new(vif);
      du = new(vif);
      reset_params();
      verbose = $test$plusargs("VERBOSE");
    endfunction

    // ---------------------------------------------------------------- reporting

    function void error(string message);
      errors++;
      $error("[%0d frame %0d] %s", now, block_frame, message);
      if (errors >= MaxErrors) $fatal(1, "too many errors");
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) error(message);
    endfunction

    function void finish();
      if (upstream.late_records > 0) begin
        error($sformatf(
              "%0d status records were sent later than the grant history allows",
              upstream.late_records
              ));
      end
      $display(
          "maps checked %0d, compared with the model %0d, taken by the framer %0d, checks %0d, errors %0d",
          maps_checked, maps_compared, downstream.maps_taken, checks, errors);
      if (ploam_open_answers > 0 || model.ploam_unsure_gone > 0) begin
        $display("PLOAM_REQ writes with either answer allowed %0d, unsure requests found gone %0d",
                 ploam_open_answers, model.ploam_unsure_gone);
      end
      if (errors == 0 && maps_checked > 0) begin
        $display("PASS");
      end else begin
        if (maps_checked == 0) $error("no map was checked");
        $error("FAIL");
      end
    endfunction

    function int current_frame();
      return block_frame;
    endfunction

    // ---------------------------------------------------------------- shadow configuration

    function void reset_params();
      shadow_params.min_grant = MinGrantReset;
      shadow_params.poll_interval = PollIntervalReset;
      shadow_params.deadline = DeadlineReset;
      foreach (shadow_params.overhead[profile]) shadow_params.overhead[profile] = 0;
      armed_params = shadow_params;
      live_params  = shadow_params;
      commit_armed = 0;
      windows.delete();
      foreach (args[index]) begin
        args[index] = 0;
        args_known[index] = 0;
      end
    endfunction

    // Track the parameters that the invariants need; the model decides everything else
    function void track_command(int op);
      if (op == OpProfileSet && args[0][1:0] < cfg.num_profile) begin
        shadow_params.overhead[args[0][1:0]] = args[1][15:0];
      end
      if (op == OpParamSet) begin
        case (args[0][1:0])
          ParamMinGrant: if (args[1] >= 1 && args[1] <= 65535) shadow_params.min_grant = args[1];
          ParamPollInterval:
          if (args[1] >= 1 && args[1] <= 255) shadow_params.poll_interval = args[1];
          ParamDeadline:
          if (args[1] >= 1 && args[1] <= DeadlineLimit) shadow_params.deadline = args[1];
          default: ;
        endcase
      end
      if (op == OpCommit) begin
        armed_params = shadow_params;
        commit_armed = 1;
      end
    endfunction

    function int quiet_prefix(int map_frame);
      int prefix = 0;
      foreach (windows[index]) begin
        int first;
        int ahead;
        longint left;
        first = (windows[index].frame + windows[index].offset) % 65536;
        ahead = (map_frame - first + 65536) % 65536;
        left  = longint'(windows[index].words) - longint'(ahead) * cfg.frame_words;
        if (ahead < 32768 && left > 0) begin
          if (left > cfg.frame_words) left = cfg.frame_words;
          if (left > prefix) prefix = int'(left);
        end
      end
      return prefix;
    endfunction

    // ---------------------------------------------------------------- cycle loop

    task run();
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask

    function void step();
      olv_apb_item finished;
      bit strobe;
      bit rst_n;

      now++;
      rst_n = (vif.rst_n === 1'b1);
      framer_sample();

      // Reset
      if (!rst_n) begin
        if (!in_reset) enter_reset();

        // With rst_n low from power-up the ports are closed from the first rising edge, so what
        // is sampled at that edge is not checked
        if ((release_cycle >= 0 || now > 1) && (vif.rec_valid === 1'b1 || vif.pready === 1'b1 ||
                                                vif.qw_ready === 1'b1 || vif.hint_ready === 1'b1))
        begin
          error($sformatf(
                "rec_valid %b, pready %b, qw_ready %b or hint_ready %b high while rst_n is low",
                vif.rec_valid,
                vif.pready,
                vif.qw_ready,
                vif.hint_ready
                ));
        end
        // No map_abort while rst_n is low, from the same edge on as the closed ports
        if ((release_cycle >= 0 || now > 1) && vif.map_abort !== 1'b0) begin
          error($sformatf("map_abort %b while rst_n is low", vif.map_abort));
        end
        finished = apb.sample(now);
        if (vif.fs_strobe === 1'b1) begin
          downstream.strobe_taken();
          upstream_play(vif.fs_frame, close_map());
        end
        drive_inputs();
        return;
      end
      // The block leaves reset at the second rising edge with rst_n high and raises map_abort
      // for the cycle that ends at the fourth. A reset that starts again before then clears the
      // expectation in enter_reset, so only its own release is owed the abort.
      if (in_reset) begin
        in_reset = 0;
        release_cycle = now;
        reset_abort_due = now + 3;
        init_known = 0;
      end

      // Strobe first: inputs of its cycle belong to the new frame
      strobe = (vif.fs_strobe === 1'b1);

      // The request ports open at the first strobe after initialization
      if (!running && (vif.qw_ready === 1'b1 || vif.hint_ready === 1'b1)) begin
        error("qw_ready or hint_ready high before the first strobe after initialization");
      end
      // A map_done in the strobe's own cycle is too late; close_map then expects map_abort
      if (strobe) take_strobe();

      // Inputs, in the order the block takes them
      sample_quiet_port();
      finished = apb.sample(now);
      if (finished != null) apb_done(finished);
      sample_status_port();
      sample_hint_port();

      // Outputs
      sample_records(strobe);
      if (!strobe) check_idle_records();

      drive_inputs();
      if (now > cfg.watchdog_cycles) $fatal(1, "watchdog: %0d cycles", now);
    endfunction

    function void enter_reset();
      in_reset = 1;
      running = 0;
      init_known = 0;
      block_frame = 0;
      abort_due = -1;
      abort_optional = -1;
      reset_abort_due = -1;
      deadline_aborted = 0;
      last_status_cycle = -1000;

      // A map that ended before the reset is still sent by the framer at the next strobe
      if (open_map != null && open_map.done_cycle < 0) open_map.status = 0;
      downstream.collected.delete();
      expected_normal.delete();
      expected_fallback.delete();
      activation.busy = 0;
      du.busy = 0;
      activation.pending.delete();
      du.pending.delete();
      port_quiet_expected.delete();
      model.reset();
      reset_params();
      foreach (counter_base[index]) begin
        counter_base[index] = 0;
        irq_base[index] = 0;
      end
      map_cycles_highest = 0;
    endfunction

    function void drive_inputs();
      apb.drive(now);
      downstream.drive(now);
      // No record in the cycle of the first strobe, which may or may not take it
      upstream.drive(now, init_known && !running && downstream.next_strobe == now + 1);
      activation.drive(!hold_inputs);
      du.drive(!hold_inputs);
    endfunction

    // ---------------------------------------------------------------- frames and maps

    function void take_strobe();
      int outcome;
      int frame;
      int frame_cycles;
      bit fallback_building;
      longint since_release;

      // Whether a fallback map had begun depends on the block's timing, so
      // we take it from the records seen since the deadline abort
      frame = vif.fs_frame;
      frame_cycles = int'(now - last_strobe_cycle);
      fallback_building = deadline_aborted && downstream.collected.size() > 0;
      downstream.strobe_taken();
      outcome = close_map();
      upstream_play(frame, outcome);

      // A strobe during initialization produces no map
      if (!running && !init_known) begin
        since_release = now - release_cycle;
        if (since_release > cfg.num_tcont / 2) begin
          error("strobe while the end of initialization is not yet known");
        end
        return;
      end

      // The pass of the new frame
      if (commit_armed) begin
        live_params  = armed_params;
        commit_armed = 0;
      end
      block_frame = frame;
      model.strobe(frame, outcome, frame_cycles, fallback_building);
      expected_normal = model.normal_map;
      expected_fallback = model.fallback_map;
      expected_predictable = model.predictable;
      running = 1;
      frames_seen++;
      last_strobe_cycle = now;
      deadline_aborted = 0;
      open_map = new();
      open_map.frame = frame;
      open_map.strobe_cycle = now;
      open_map.deadline = model.deadline_of_pass();
      open_map.predictable = expected_predictable;
    endfunction

    // The map that ends at a strobe goes to the upstream framer; returns its outcome
    function int close_map();
      int outcome = 0;
      if (open_map != null) begin
        outcome = open_map.status;
        if (open_map.done_cycle < 0 && running) begin
          if (cfg.strict_map_done) begin
            error($sformatf("map of frame %0d has no map_done before its strobe", open_map.frame));
          end

          // With no fallback record seen we cannot tell whether a fallback map was in progress
          if (!deadline_aborted || downstream.collected.size() > 0) begin
            abort_due = now + 1;
          end else begin
            abort_optional = now + 1;
          end
        end
        if (verbose && open_map.done_cycle < 0) begin
          $display("[%0d] map %0d: none", now, (open_map.frame + 1) % 65536);
        end
        maps.push_back(open_map);
        open_map = null;
      end
      downstream.collected.delete();
      return outcome;
    endfunction

    function void upstream_play(int frame, int outcome);
      population.arrive_all();
      if (outcome != 0) upstream.play(maps[$].records, frame, now);
    endfunction

    // Record on the port this cycle
    function model_rec_t port_record();
      model_rec_t record;
      record.alloc_id = vif.rec_alloc_id;
      record.start = vif.rec_start;
      record.grant = vif.rec_grant;
      record.dbru = vif.rec_dbru;
      record.ploam = vif.rec_ploam;
      record.profile = vif.rec_profile;
      return record;
    endfunction

    function void sample_records(bit strobe);
      int offset;
      model_rec_t record;
      offset = int'(now - last_strobe_cycle);

      if (vif.rec_valid === 1'b1 && open_map != null && open_map.first_offer_cycle < 0 &&
          open_map.done_cycle < 0 && !deadline_aborted && !strobe) begin
        open_map.first_offer_cycle = offset;
      end
      if (vif.rec_valid === 1'b1 && vif.rec_ready === 1'b1) begin
        record = port_record();
        if (open_map == null || open_map.done_cycle >= 0) begin
          error("record transferred outside a map in progress");
        end else if (open_map.first_record_cycle < 0) begin
          open_map.first_record_cycle = offset;
        end
        downstream.collected.push_back(record);
      end

      if (vif.map_abort === 1'b1) begin
        downstream.collected.delete();
        if (reset_abort_due >= 0 && now == reset_abort_due) begin
          reset_abort_due = -1;
        end else if (reset_abort_due >= 0) begin
          error($sformatf(
                "map_abort at edge %0d after rst_n rose, expected at edge 4 only",
                now - release_cycle + 1
                ));
        end else if (!running) begin
          error($sformatf(
                "map_abort at edge %0d after rst_n rose, with no pass since the reset",
                now - release_cycle + 1
                ));
        end else if (abort_due >= 0 && now == abort_due) begin
          abort_due = -1;
        end else if (abort_optional >= 0 && now == abort_optional) begin
          // A fallback map with no record out yet was lost to the strobe
          abort_optional = -1;
          model.fallback_lost();
          expected_predictable = 0;
          if (open_map != null) open_map.predictable = 0;
        end else if (open_map != null && open_map.done_cycle < 0 && !deadline_aborted) begin
          check(offset == open_map.deadline + 1, $sformatf(
                "map_abort in cycle %0d of the frame with deadline %0d", offset, open_map.deadline
                ));
          open_map.abort_cycles.push_back(offset);
          deadline_aborted = 1;
        end else begin
          error("map_abort with no map in progress");
        end
      end else if (abort_due >= 0 && now > abort_due) begin
        error("no map_abort in the cycle after a strobe that abandoned a map");
        abort_due = -1;
      end
      if (reset_abort_due >= 0 && now > reset_abort_due) begin
        error("no map_abort at the fourth rising edge of clk after rst_n rose");
        reset_abort_due = -1;
      end
      if (abort_optional >= 0 && now > abort_optional) abort_optional = -1;

      // Deadline passed with no map_done and no abort yet
      if (open_map != null && open_map.done_cycle < 0 && !deadline_aborted && running &&
          offset == open_map.deadline + 2) begin
        error($sformatf("no map_done by cycle %0d and no map_abort", open_map.deadline));
        deadline_aborted = 1;
      end

      if (vif.map_done === 1'b1 && !strobe) map_ended(offset);
    endfunction

    // The framer takes a record in every cycle with rec_valid and rec_ready, drops what it holds
    // at map_abort and sends what it holds at map_done. It runs through a reset of the block.
    function void framer_sample();
      model_rec_t sorted[$];
      if (vif.rec_valid === 1'b1 && vif.rec_ready === 1'b1)
        downstream.held.push_back(port_record());
      if (vif.map_abort === 1'b1) downstream.held.delete();
      if (vif.map_done !== 1'b1) return;

      downstream.maps_taken++;
      check(downstream.held.size() == vif.map_count, $sformatf(
            "the framer holds %0d records at a map_done with map_count %0d",
            downstream.held.size(),
            vif.map_count
            ));
      sorted = downstream.held;
      sorted.sort(record) with (record.start);
      foreach (sorted[index]) begin
        int ends;
        ends = sorted[index].start + sorted[index].grant;
        if (ends > cfg.frame_words) begin
          error($sformatf(
                "the framer holds Alloc-ID %0d at StartTime %0d with GrantSize %0d, past the frame",
                sorted[index].alloc_id,
                sorted[index].start,
                sorted[index].grant
                ));
          break;
        end
        if (index > 0 && sorted[index].start < sorted[index-1].start + sorted[index-1].grant) begin
          error($sformatf(
                "the framer holds overlapping records: Alloc-ID %0d at %0d for %0d, Alloc-ID %0d at %0d",
                sorted[index-1].alloc_id,
                sorted[index-1].start,
                sorted[index-1].grant,
                sorted[index].alloc_id,
                sorted[index].start
                ));
          break;
        end
      end
      checks++;
      downstream.held.delete();
    endfunction

    function void check_idle_records();
      if (!running && vif.rec_valid === 1'b1) error("rec_valid with no pass in progress");
    endfunction

    function void map_ended(int offset);
      int status;
      status = vif.map_status;
      if (open_map == null || open_map.done_cycle >= 0) begin
        error("map_done with no map in progress");
        return;
      end
      if (status == 1 && deadline_aborted) error("normal map_done after map_abort");
      if (status == 2 && !deadline_aborted) error("fallback map_done without a deadline abort");
      if (status == 1 && offset > open_map.deadline) begin
        error($sformatf("map_done in cycle %0d, after the deadline %0d", offset, open_map.deadline
              ));
      end
      open_map.status = status;
      open_map.done_cycle = offset;

      // Records are offered only in the pack, so one offered by the deadline shows that the
      // sweeps had ended. Without one the deadline may have cut them.
      if (status == 2 && (open_map.first_offer_cycle < 0 ||
                          open_map.first_offer_cycle > open_map.deadline)) begin
        model.cut_in_sweeps();
      end
      if (offset > map_cycles_highest) map_cycles_highest = offset;
      open_map.records = downstream.collected;
      downstream.collected.delete();
      model.ploam_map_done(open_map.records);
      if (verbose) begin
        $display("[%0d] map %0d: %s, %0d records, map_done in cycle %0d%s", now,
                 (open_map.frame + 1) % 65536, status == 2 ? "fallback" : "normal",
                 open_map.records.size(), offset, open_map.predictable ? "" : ", not predictable");
      end
      compare_map(open_map);
    endfunction

    function void compare_map(olv_map_result map);
      model_rec_t expected[$];
      if (map.status == 2) begin
        expected = expected_fallback;
      end else begin
        expected = expected_normal;
      end
      maps_checked++;
      if (map.predictable) begin
        maps_compared++;
        checks++;
        if (!compare(expected, map.records)) begin
          error($sformatf(
                "map %0d (%s) differs from the model",
                (map.frame + 1) % 65536,
                map.status == 2 ? "fallback" : "normal"
                ));
        end
      end
      check_map_invariants(map);
    endfunction

    function void check_map_invariants(olv_map_result map);
      int demand  [int];
      int maximum [int];
      int overhead[];
      int prefix;
      foreach (population.tconts[alloc_id]) begin
        demand[alloc_id]  = model.demand_for_invariant(alloc_id);
        maximum[alloc_id] = model.max_words(alloc_id);
      end
      foreach (map.records[index]) begin
        int alloc_id;
        alloc_id = map.records[index].alloc_id;
        if (!demand.exists(alloc_id)) begin
          demand[alloc_id]  = model.demand_for_invariant(alloc_id);
          maximum[alloc_id] = model.max_words(alloc_id);
        end
      end
      overhead = new[cfg.num_profile];
      foreach (overhead[profile]) overhead[profile] = live_params.overhead[profile];
      prefix = quiet_prefix((map.frame + 1) % 65536);
      checks++;
      if (!check_invariants(
              map.records,
              cfg.frame_words,
              prefix,
              overhead,
              demand,
              maximum,
              live_params.min_grant,
              model.shortfall()
          )) begin
        error($sformatf("map %0d breaks an invariant", (map.frame + 1) % 65536));
      end
    endfunction

    // ---------------------------------------------------------------- inputs to the model

    function void sample_quiet_port();
      int expected;
      if (port_quiet_expected.size() > 0) begin
        expected = port_quiet_expected.pop_front();
        check(vif.qw_rsp_valid === 1'b1 && vif.qw_rsp_status == expected, $sformatf(
              "quiet response %0d (valid %b), expected %0d",
              vif.qw_rsp_status,
              vif.qw_rsp_valid,
              expected
              ));
      end
      if (vif.qw_valid === 1'b1 && vif.qw_ready === 1'b1) begin
        expected = model.quiet(block_frame, vif.qw_offset, vif.qw_words, 0);
        note_window(expected, vif.qw_offset, vif.qw_words);
        port_quiet_expected.push_back(expected);
        activation.busy = 0;
        quiet_port_done = now;
      end
    endfunction

    function void note_window(int status, int offset, int words);
      olv_window_t window;
      if (status != QuietAccepted) return;
      window.frame  = block_frame;
      window.offset = offset;
      window.words  = words;
      windows.push_back(window);
    endfunction

    function void sample_status_port();
      if (vif.st_valid !== 1'b1 || !running) return;
      model.status(block_frame, vif.st_alloc_id, vif.st_frame, vif.st_dbru, vif.st_bufocc,
                   vif.st_crc_fail, vif.st_words);
      status_frame[int'(vif.st_alloc_id)] = block_frame;
      last_status_cycle = now;
      if (verbose) begin
        $display(
            "[%0d] status record: Alloc-ID %0d, frame %0d, DBRu %b, occupancy %0d, CRC fail %b, %0d words, cycle %0d of frame %0d",
            now, vif.st_alloc_id, vif.st_frame, vif.st_dbru, vif.st_bufocc, vif.st_crc_fail,
            vif.st_words, now - last_strobe_cycle, block_frame);
      end
    endfunction

    // hint_ready may stay low past the limit only while status records keep coming, and for at
    // most the limit after the last of them. Each low spell is reported once.
    function void sample_hint_port();
      if (vif.hint_ready === 1'b1 || !running || in_reset) begin
        hint_ready_low = 0;
        hint_ready_reported = 0;
      end else if (init_known) begin
        hint_ready_low++;
        if (hint_ready_low > hint_ready_low_longest) hint_ready_low_longest = hint_ready_low;
        if (cfg.co && !hint_ready_reported && hint_ready_low > cfg.hint_ready_low_max &&
            now - last_status_cycle > cfg.hint_ready_low_max) begin
          error($sformatf(
                "hint_ready low for %0d cycles, %0d cycles after the last status record",
                hint_ready_low,
                now - last_status_cycle
                ));
          hint_ready_reported = 1;
        end
      end
      if (vif.hint_valid === 1'b1 && vif.hint_ready === 1'b1) begin
        model.hint(block_frame, vif.hint_alloc_id, vif.hint_offset, vif.hint_words);
        du.busy = 0;
      end
    endfunction

    function void apb_done(olv_apb_item item);
      bit out_of_reset;
      item.done = 1;
      out_of_reset = (release_cycle >= 0 && item.setup_cycle >= release_cycle + 2);
      if (out_of_reset && item.wait_states > 0) begin
        error($sformatf("APB access to 0x%03x took %0d wait states", item.addr, item.wait_states));
      end
      if (!is_listed(item.addr)) begin
        check(item.pslverr, $sformatf("no PSLVERR at unlisted address 0x%03x", item.addr));
        if (!item.write) begin
          check(item.rdata == 0, $sformatf(
                "unlisted address 0x%03x read 0x%08x", item.addr, item.rdata));
        end
        return;
      end
      if (!item.write) begin
        check(!item.pslverr, $sformatf("PSLVERR reading 0x%03x", item.addr));
        return;
      end

      // Writes that reach the model
      if (item.addr >= RegCmdArg0 && item.addr <= RegCmdArg3) begin
        check(!item.pslverr, $sformatf("PSLVERR writing CMD_ARG at 0x%03x", item.addr));
        args[(item.addr-RegCmdArg0)/4] = item.wdata;
        args_known[(item.addr-RegCmdArg0)/4] = 1;
      end else if (item.addr == RegCmdOp) begin
        cmd_op_done(item);
      end else if (item.addr == RegQuietReq) begin
        if (item.pslverr) begin
          check(now - apb_quiet_cycle <= 8, "PSLVERR on a QUIET_REQ long after the previous one");
          return;
        end
        apb_quiet_expected = model.quiet(block_frame, item.wdata[3:0], item.wdata[31:16], 1);
        note_window(apb_quiet_expected, item.wdata[3:0], item.wdata[31:16]);
        apb_quiet_cycle = now;
      end else if (item.addr == RegPloamReq) begin
        model_ploam_answer_e expected;
        expected = model.ploam_judge(item.wdata[7:0], running && last_strobe_cycle == now);
        if (expected == PloamEither) ploam_open_answers++;
        if (expected != PloamEither) begin
          check(item.pslverr == (expected != PloamTaken), $sformatf(
                "PLOAM_REQ for ONU %0d: PSLVERR %b, expected %b",
                item.wdata[7:0],
                item.pslverr,
                expected != PloamTaken
                ));
        end
        if (expected == PloamTaken || (expected == PloamEither && !item.pslverr)) begin
          model.ploam_take(item.wdata[7:0]);
        end
      end else begin
        check(!item.pslverr, $sformatf("PSLVERR writing 0x%03x", item.addr));
        if (item.addr == RegMapCycles) map_cycles_highest = 0;
        if (item.addr == RegIrqStatus) begin
          foreach (irq_base[index]) begin
            if (item.wdata[index]) irq_base[index] = counted(index);
          end
        end
        if (item.addr >= RegCounter0) begin
          counter_base[(item.addr-RegCounter0)/4] = counted((item.addr - RegCounter0) / 4);
        end
      end
    endfunction

    function void cmd_op_done(olv_apb_item item);
      int op;
      op = item.wdata[3:0];
      if (!model.op_valid(op)) begin
        check(item.pslverr, $sformatf("no PSLVERR for CMD_OP %0d", op));
        return;
      end
      if (item.pslverr) return;
      model.cmd_push(block_frame, op, args);
      track_command(op);
    endfunction

    // ---------------------------------------------------------------- APB tasks

    task wait_cycles(int count);
      repeat (count) @(negedge vif.clk);
    endtask

    task apb_access(bit write, int unsigned addr, int unsigned wdata, output int unsigned rdata,
                    output bit pslverr);
      olv_apb_item item;
      item = new();
      item.write = write;
      item.addr = addr;
      item.wdata = wdata;
      apb.pending.push_back(item);
      while (!item.done) @(negedge vif.clk);
      rdata   = item.rdata;
      pslverr = item.pslverr;
    endtask

    task reg_read(int unsigned addr, output int unsigned data, output bit pslverr);
      apb_access(0, addr, 0, data, pslverr);
    endtask

    task reg_write(int unsigned addr, int unsigned data, output bit pslverr);
      int unsigned unused;
      apb_access(1, addr, data, unused, pslverr);
    endtask

    task read(int unsigned addr, output int unsigned data);
      bit pslverr;
      reg_read(addr, data, pslverr);
    endtask

    task write(int unsigned addr, int unsigned data);
      bit pslverr;
      reg_write(addr, data, pslverr);
    endtask

    // ---------------------------------------------------------------- commands

    // Push one command; a full queue answers PSLVERR, and we retry until it takes it
    task command(int op, int unsigned arg0, int unsigned arg1, int unsigned arg2, int unsigned arg3,
                 output bit pslverr);
      int unsigned values[NumCmdArgs];
      values[0] = arg0;
      values[1] = arg1;
      values[2] = arg2;
      values[3] = arg3;
      forever begin
        foreach (values[index]) begin
          if (values[index] != args[index] || !args_known[index]) begin
            write(RegCmdArg0 + 4 * index, values[index]);
          end
        end
        reg_write(RegCmdOp, op, pslverr);
        if (!pslverr || !model.op_valid(op)) break;
        wait_cycles(16);
      end
    endtask

    task tcont_set(int alloc_id, int onu, int src, int fixed_rate, int assured_rate, int max_words,
                   int weight, bit hint_en = 0);
      bit pslverr;
      int unsigned arg0;
      arg0 = (alloc_id & 'h3FFF) | ((onu & 'hFF) << 16) | ((src & 3) << 24) | (hint_en << 26);
      command(OpTcontSet, arg0, fixed_rate & 'hFFFFFF, assured_rate & 'hFFFFFF,
              (max_words & 'hFFFF) | ((weight & 'hFF) << 16), pslverr);
    endtask

    task tcont_del(int alloc_id);
      bit pslverr;
      command(OpTcontDel, alloc_id & 'h3FFF, args[1], args[2], args[3], pslverr);
    endtask

    task onu_set(int onu, int profile, bit active);
      bit pslverr;
      command(OpOnuSet, (onu & 'hFF) | ((profile & 3) << 8) | (active << 16), args[1], args[2],
              args[3], pslverr);
    endtask

    task profile_set(int profile, int overhead);
      bit pslverr;
      command(OpProfileSet, profile & 3, overhead & 'hFFFF, args[2], args[3], pslverr);
    endtask

    task param_set(int param, int value);
      bit pslverr;
      command(OpParamSet, param & 3, value, args[2], args[3], pslverr);
    endtask

    task commit();
      bit pslverr;
      command(OpCommit, args[0], args[1], args[2], args[3], pslverr);
    endtask

    // Alloc-IDs 0 to count-1 on ONUs 0 to num_onus-1, every one backlogged
    task add_backlogged(int count, int num_onus, int src, int fixed_rate, int assured_rate,
                        int max_words, int weight);
      for (int onu = 0; onu < num_onus; onu++) onu_set(onu, onu % cfg.num_profile, 1);
      for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
        tcont_set(alloc_id, alloc_id % num_onus, src, fixed_rate, assured_rate, max_words, weight);
        traffic(alloc_id, TrafficBacklog, 0);
      end
      commit();
    endtask

    function void traffic(int alloc_id, olv_traffic_e kind, int words);
      olv_tcont tcont;
      tcont = population.get(alloc_id);
      tcont.kind = kind;
      tcont.words = words;
    endfunction

    // ---------------------------------------------------------------- other inputs

    function void inject_status(int alloc_id, int st_frame, bit dbru, int bufocc, bit crc_fail,
                                int words, int delay = 1);
      olv_status_t item;
      item.alloc_id = alloc_id;
      item.st_frame = st_frame;
      item.dbru = dbru;
      item.bufocc = bufocc;
      item.crc_fail = crc_fail;
      item.words = words;
      item.limit_cycle = now + delay + 4 * longint'(cfg.frame_words);
      upstream.schedule(now + delay, item);
    endfunction

    function void quiet_port(int offset, int words);
      olv_quiet_t request;
      request.offset = offset;
      request.words  = words;
      activation.pending.push_back(request);
    endfunction

    task wait_quiet_port();
      while (activation.busy || activation.pending.size() > 0) @(negedge vif.clk);
      wait_cycles(2);
    endtask

    // APB quiet request; returns what QUIET_RESULT shows once the request is answered
    task quiet_apb(int offset, int words, output int status);
      bit pslverr;
      int unsigned result;
      while (downstream.next_strobe - now < 8) @(negedge vif.clk);
      reg_write(RegQuietReq, (offset & 'hF) | ((words & 'hFFFF) << 16), pslverr);
      check(!pslverr, "PSLVERR on a QUIET_REQ with no request busy");
      wait_cycles(6);
      read(RegQuietResult, result);
      status = result[1:0];
      check(result[2] == 0, "QUIET_RESULT still busy six cycles after the request");
      check(status == apb_quiet_expected, $sformatf(
            "QUIET_RESULT %0d, expected %0d", status, apb_quiet_expected));
    endtask

    task ploam(int onu);
      write(RegPloamReq, onu);
    endtask

    function void hint(int alloc_id, int offset, int words);
      olv_hint_t request;
      request.alloc_id = alloc_id;
      request.offset = offset;
      request.words = words;
      du.pending.push_back(request);
    endfunction

    task wait_hints();
      while (du.busy || du.pending.size() > 0) @(negedge vif.clk);
      wait_cycles(2);
    endtask

    // ---------------------------------------------------------------- reset and frames

    task start();
      vif.rst_n = 1'b0;
      vif.fs_strobe = 1'b0;
      vif.st_valid = 1'b0;
      vif.qw_valid = 1'b0;
      vif.hint_valid = 1'b0;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.rec_ready = 1'b0;
      fork
        run();
      join_none
      downstream.next_strobe = 16 + 2 * cfg.num_tcont + 100 + $urandom_range(cfg.frame_words, 0);
      wait_cycles(8);
      release_reset();
    endtask

    // The release is placed so that no strobe falls where initialization may just be ending
    task release_reset();
      longint guard;
      guard = 2 * cfg.num_tcont + 64;
      forever begin
        longint ahead;
        ahead = downstream.next_strobe - (now + 1);
        if (ahead < 0 || ahead > guard || ahead < cfg.num_tcont / 4) break;
        @(negedge vif.clk);
      end
      vif.rst_n = 1'b1;
      wait_init();
    endtask

    task reset_dut(int cycles);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      wait_cycles(cycles);
      release_reset();
    endtask

    task wait_init();
      int unsigned status;
      longint started;
      started = now;
      do begin
        read(RegStatus, status);
        if (now - started > 4 * cfg.num_tcont + 200) begin
          error("STATUS never shows initialization done");
          break;
        end
      end while (!status[StatusInitDone]);
      init_known = 1;
    endtask

    task run_frames(int count);
      int target;
      target = frames_seen + count;
      while (frames_seen < target) @(negedge vif.clk);
    endtask

    task wait_map_done();
      while (open_map == null) @(negedge vif.clk);
      while (open_map.done_cycle < 0 && now - last_strobe_cycle < cfg.frame_words - 64) begin
        @(negedge vif.clk);
      end
    endtask

    // After map_done, with the inputs quiet and room for reads before the next strobe
    task wait_quiet_point(int room = 400);
      longint started;
      started = now;
      forever begin
        wait_map_done();
        if (downstream.next_strobe - now > room && open_map.done_cycle >= 0) break;
        if (now - started > 4 * cfg.frame_words) begin
          error("no quiet point within four frames");
          break;
        end
        run_frames(1);
      end
      hold_inputs = 1;
      upstream.hold_until = now + room / 2;
      wait_cycles(24);
    endtask

    function void release_inputs();
      hold_inputs = 0;
    endfunction

    // ---------------------------------------------------------------- register checks

    // The block counts a deadline miss at its map_abort and a fallback map at its map_done, and
    // the model only at the next strobe
    function int counted(int index);
      int ahead = 0;
      if (running && open_map != null) begin
        if (index == CntDeadlineMiss && open_map.abort_cycles.size() > 0) ahead = 1;
        if (index == CntFallback && open_map.done_cycle >= 0 && open_map.status == 2) ahead = 1;
      end
      return model.counter(index) + ahead;
    endfunction

    // A counter may lie above the model's count by the model's slack, the events that an
    // abandoned pass may or may not have counted
    task check_counters();
      int unsigned value;
      wait_quiet_point();
      for (int index = 0; index < NumCounters; index++) begin
        int expected;
        int highest;
        read(RegCounter0 + 4 * index, value);
        expected = counted(index) - counter_base[index];
        highest  = expected + model.counter_slack(index);
        if (highest > WordMax) highest = WordMax;
        if (highest == expected) begin
          check(value == expected, $sformatf(
                "counter %0d reads %0d, expected %0d", index, value, expected));
        end else begin
          check(value >= expected && value <= highest, $sformatf(
                "counter %0d reads %0d, expected %0d to %0d", index, value, expected, highest));
        end
      end
      release_inputs();
    endtask

    // Clear one counter by a write and expect it to count from zero
    task clear_counter(int index);
      wait_quiet_point();
      write(RegCounter0 + 4 * index, 0);
      counter_base[index] = counted(index);
      release_inputs();
    endtask

    task check_cmd_result();
      int unsigned value;
      int last_result;
      int executed;
      wait_cycles(32);
      read(RegCmdResult, value);
      model.cmd_results(last_result, executed);
      check(value[1:0] == last_result, $sformatf(
            "CMD_RESULT result %0d, expected %0d", value[1:0], last_result));
      check(value[15:8] == executed % 256, $sformatf(
            "CMD_RESULT count %0d, expected %0d", value[15:8], executed % 256));
    endtask

    // A queued read waits behind a pending COMMIT, so we read only when none is queued
    task queued_read(int op, int unsigned arg0);
      int unsigned status;
      bit pslverr;
      while (commit_armed) run_frames(1);
      wait_quiet_point();
      command(op, arg0, args[1], args[2], args[3], pslverr);
      do read(RegStatus, status); while (!status[StatusReadDone]);
    endtask

    task check_tcont(int alloc_id);
      int unsigned status;
      int unsigned value;
      int unsigned expected[NumRdData];
      bit found;
      queued_read(OpReadTcont, alloc_id);
      read(RegStatus, status);
      model.read_tcont(alloc_id, expected, found);
      check(status[StatusReadFound] == found, $sformatf(
            "READ_TCONT %0d found %b, expected %b", alloc_id, status[StatusReadFound], found));
      for (int index = 0; index < NumRdData; index++) begin
        if (index >= 8 && !expected_predictable) continue;
        read(RegRdData0 + 4 * index, value);
        check(value == expected[index], $sformatf(
              "READ_TCONT %0d RD_DATA%0d 0x%08x, expected 0x%08x",
              alloc_id,
              index,
              value,
              expected[index]
              ));
      end
      release_inputs();
    endtask

    task check_onu(int onu);
      int unsigned value;
      int unsigned expected;
      queued_read(OpReadOnu, onu);
      model.read_onu(onu, expected);
      read(RegRdData0, value);
      check(value == expected, $sformatf(
            "READ_ONU %0d 0x%08x, expected 0x%08x", onu, value, expected));
      release_inputs();
    endtask

    task check_frame_reg();
      int unsigned value;
      wait_quiet_point();
      read(RegFrame, value);
      check(value[15:0] == block_frame, $sformatf(
            "FRAME %0d, expected %0d", value[15:0], block_frame));
      if (maps.size() > 0) begin
        check(value[17:16] == maps[$].status, $sformatf(
              "FRAME outcome %0d, expected %0d", value[17:16], maps[$].status));
      end
      release_inputs();
    endtask

    task check_quantum();
      int unsigned value;
      wait_quiet_point();
      read(RegQuantum, value);
      if (expected_predictable) begin
        check(value == model.quantum(), $sformatf(
              "QUANTUM %0d, expected %0d", value, model.quantum()));
      end
      read(RegLevel, value);
      if (expected_predictable) begin
        check(value == model.carried_level(), $sformatf(
              "LEVEL %0d, expected %0d", value, model.carried_level()));
      end
      release_inputs();
    endtask

    task read_map_cycles(output int last, output int highest);
      int unsigned value;
      read(RegMapCycles, value);
      last = value[15:0];
      highest = value[31:16];
    endtask

    // IRQ_STATUS bit i is set once counter i has counted since the bit was last cleared
    task check_irq(int unsigned enable);
      int unsigned value;
      int unsigned expected = 0;
      wait_quiet_point();
      read(RegIrqStatus, value);
      foreach (irq_base[index]) begin
        if (counted(index) != irq_base[index]) expected[index] = 1;
        else if (model.counter_slack(index) > 0) expected[index] = value[index];
      end
      check(value[NumCounters-1:0] == expected[NumCounters-1:0], $sformatf(
            "IRQ_STATUS 0x%03x, expected 0x%03x", value[NumCounters-1:0], expected[NumCounters-1:0]
            ));
      check(vif.irq === ((expected & enable) != 0), $sformatf(
            "irq %b with status 0x%03x and enable 0x%03x", vif.irq, expected, enable));
      release_inputs();
    endtask

    task check_map_cycles();
      int last;
      int highest;
      wait_quiet_point();
      read_map_cycles(last, highest);
      check(last == open_map.done_cycle, $sformatf(
            "MAP_CYCLES last %0d, map_done seen in cycle %0d", last, open_map.done_cycle));
      check(highest == map_cycles_highest, $sformatf(
            "MAP_CYCLES highest %0d, expected %0d", highest, map_cycles_highest));
      release_inputs();
    endtask

    // Live parameters against what the testbench committed
    task check_live_regs();
      int unsigned value;
      wait_quiet_point();
      read(RegLiveParam, value);
      check(value[15:0] == live_params.min_grant && value[23:16] == live_params.poll_interval,
            $sformatf(
            "LIVE_PARAM 0x%08x, expected minimum grant %0d and poll interval %0d",
            value,
            live_params.min_grant,
            live_params.poll_interval
            ));
      read(RegLiveDeadline, value);
      check(value[15:0] == live_params.deadline, $sformatf(
            "LIVE_DEADLINE %0d, expected %0d", value[15:0], live_params.deadline));
      for (int profile = 0; profile < cfg.num_profile; profile++) begin
        read(RegLiveOverhead0 + 4 * profile, value);
        check(value[15:0] == live_params.overhead[profile], $sformatf(
              "LIVE_OVERHEAD%0d %0d, expected %0d",
              profile,
              value[15:0],
              live_params.overhead[profile]
              ));
      end
      release_inputs();
    endtask

    // Strobe earlier than the period; the period restarts from it
    function void force_strobe(int delay);
      downstream.next_strobe = now + delay;
    endfunction

    // A port request and an APB request that reach the block in the same cycle
    task quiet_both(int port_offset, int port_words, int apb_offset, int apb_words,
                    output int apb_status);
      olv_apb_item item;
      int unsigned result;
      while (downstream.next_strobe - now < 12) @(negedge vif.clk);
      item = new();
      item.write = 1;
      item.addr = RegQuietReq;
      item.wdata = (apb_offset & 'hF) | ((apb_words & 'hFFFF) << 16);
      apb.pending.push_back(item);
      @(negedge vif.clk);
      quiet_port(port_offset, port_words);
      while (!item.done) @(negedge vif.clk);
      check(quiet_port_done == item.done_cycle, $sformatf(
            "port request taken in cycle %0d, APB request in cycle %0d",
            quiet_port_done,
            item.done_cycle
            ));
      wait_cycles(6);
      read(RegQuietResult, result);
      apb_status = result[1:0];
      check(apb_status == apb_quiet_expected, $sformatf(
            "QUIET_RESULT %0d, expected %0d", apb_status, apb_quiet_expected));
    endtask

    task run_frames_resync(int count);
      repeat (count) begin
        run_frames(1);
        resync_deficits();
      end
    endtask

    // After a fallback map or a pass the model cannot predict, the surplus state depends on cycle
    // timing, so we copy the deficits, the resume pointer, its open turn and the unfinished round
    // into the model
    task resync_deficits();
      int unsigned value;
      int unsigned level_value;
      int unsigned status;
      bit pslverr;

      // The pass is over at map_done, or some cycles after a deadline abort with no fallback map
      while (open_map == null) @(negedge vif.clk);
      forever begin
        if (open_map.done_cycle >= 0) break;
        if (open_map.abort_cycles.size() > 0 &&
            now - last_strobe_cycle > open_map.abort_cycles[0] + 200) begin
          break;
        end
        if (now - last_strobe_cycle >= cfg.frame_words - 64) break;
        @(negedge vif.clk);
      end
      if (open_map.predictable && open_map.status == 1) return;
      if (commit_armed) begin
        error("deficits cannot be read back while a COMMIT is queued");
        return;
      end
      if (downstream.next_strobe - now < 12 * population.tconts.size() + 100) begin
        error("no room left in the frame to read back the deficits");
        return;
      end
      read(RegResume, value);
      read(RegLevel, level_value);
      model.resync_surplus(value[SlotW-1:0], value[ResumeTurnOpenBit], value[ResumeUnfinishedBit],
                           level_value[QuantumW-1:0]);
      foreach (population.tconts[alloc_id]) begin
        command(OpReadTcont, alloc_id, args[1], args[2], args[3], pslverr);
        do read(RegStatus, status); while (!status[StatusReadDone]);
        if (status[StatusReadFound]) begin
          read(RegRdData0 + 4 * 9, value);
          model.set_deficit(alloc_id, int'(value));
        end
      end
    endtask

  endclass

endpackage
