// Transaction-level reference model of the bandwidth allocator
package olv_model_pkg;
  import olv_regs_pkg::*;

  typedef struct {
    int alloc_id;
    int start;
    int grant;
    bit dbru;
    bit ploam;
    int profile;
  } model_rec_t;

  // Per-T-CONT facts of the latest map, for the invariant checks
  typedef struct {
    int alloc_id;
    int onu;
    bit report;
    int demand;
    int max_words;
    int guaranteed;
  } model_fact_t;

  // Facts of the latest pass of the model, for the scoreboard's invariant
  // checks, and whether they are exact
  model_fact_t latest_facts[int];
  bit latest_facts_exact;

  // Map outcomes
  localparam int OutcomeNone = 0;
  localparam int OutcomeNormal = 1;
  localparam int OutcomeFallback = 2;

  // Limits and fixed sizes
  localparam int WordLimit = 65535;
  localparam int DeficitLimit = (1 << 24) - 1;
  localparam int QuantumLimit = (1 << 24) - 1;
  localparam int FractionScale = 256;
  localparam int CounterLimit = 65535;
  localparam int FrameMask = 'hFFFF;
  localparam int ReportAgeLimit = 7;
  localparam int PollAgeLimit = 255;
  localparam int PloamOverheadWords = 12;
  localparam int HintStores = 4;
  localparam int NoCounter = -1;

  typedef struct {
    bit valid;
    int alloc_id;
    int onu;
    int source;
    bit hint_enable;
    int fixed_rate;
    int assured_rate;
    int max_words;
    int weight;
  } model_tcont_conf_t;

  typedef struct {
    bit active;
    int profile;
  } model_onu_conf_t;

  typedef struct {
    int min_grant;
    int poll_interval;
    int deadline;
  } model_param_t;

  // Dynamic state of a slot, plus what the latest pass gave it
  typedef struct {
    int demand;
    int report_age;
    int poll_age;
    int fixed_fraction;
    int assured_fraction;
    int deficit;
    int history[3];
    int sent;
    int fixed_words;
    int grant;
    int grant_fixed;
    int guaranteed;
    int surplus;
    int probe;
    bit allocated;
    bit allocated_fixed;
  } model_slot_t;

  typedef struct {
    bit valid;
    int alloc_id;
    int frame;
    bit dbru;
    int bufocc;
    int words;
  } model_status_t;

  typedef struct {
    bit valid;
    int alloc_id;
    int target;
    int words;
  } model_hint_t;

  typedef struct {
    int first;
    int frames;
    int words;
  } model_quiet_t;

  // A doomed request is removed by its pass, at the latest by the pass's map_done. An unsure one
  // may have been removed by a pass that ended without map_done.
  typedef struct {
    int onu;
    bit charged;
    bit charged_fixed;
    bit doomed;
    bit unsure;
  } model_ploam_t;

  // Answer to a PLOAM_REQ write
  typedef enum int {
    PloamTaken,
    PloamRefused,
    PloamEither
  } model_ploam_answer_e;

  typedef struct {
    int op;
    int unsigned arg[4];
  } model_command_t;

  // A counter event, or a hint store, of one slot
  typedef struct {
    int index;
    int slot;
  } model_event_t;

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int floor0(int value);
    return (value < 0) ? 0 : value;
  endfunction

  function automatic int saturate_word(int value);
    return (value > WordLimit) ? WordLimit : int'(value);
  endfunction

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Quanta and the level saturate at 24 bits
  function automatic int saturate_fraction(longint value);
    if (value < 0) return 0;
    return (value > longint'(QuantumLimit)) ? QuantumLimit : int'(value);
  endfunction

  // Deficits and allowances are signed and saturate above only. A debt is at most half a record,
  // so it never comes near the lower end of 25 bits.
  function automatic int saturate_deficit(longint value);
    return (value > longint'(DeficitLimit)) ? DeficitLimit : int'(value);
  endfunction

  class olv_model;

    // Sizes of the configuration
    int num_tcont;
    int num_onu;
    int frame_words;
    int num_profile;
    int cmd_depth;
    int quiet_depth;
    int ploam_depth;
    int max_rounds;  // fresh rounds of a pass, a finishing round not counted
    int latest_rounds;
    bit co;

    // Shadow and live tables
    model_tcont_conf_t shadow_tcont[];
    model_tcont_conf_t live_tcont[];
    model_onu_conf_t shadow_onu[];
    model_onu_conf_t live_onu[];
    int shadow_overhead[];
    int live_overhead[];
    model_param_t shadow_param;
    model_param_t live_param;

    // Dynamic state and input stores
    model_slot_t slot_state[];
    model_status_t status_store[][2];
    model_hint_t hint_store[][HintStores];
    model_quiet_t quiet_windows[$];
    model_ploam_t ploam_table[$];
    model_command_t command_queue[$];
    model_ploam_t ploam_before_strobe[$];
    int ploam_unsure_gone = 0;

    // Records and hints that an abandoned pass may have left stored
    model_status_t ghost_record[];
    int ghost_record_store[];
    model_hint_t ghost_hint[];

    // Registers. A counter event that the model cannot place for certain
    // goes in the slack, the most the block may have counted beyond it.
    int counters[NumCounters];
    int slack[NumCounters];
    int last_result;
    int executed;
    int unsigned read_data[NumRdData];
    bit read_found;
    bit read_done;
    int resume;
    bit turn_open;
    bit unfinished;
    int unfinished_quantum;
    int level;
    int level_before;
    int latest_quantum;
    int latest_quanta[$];
    int latest_start;
    bit latest_finishing;
    int latest_outcome;
    int current_frame;

    // Frame sequence
    bit started;
    bit pass_ran;
    int pass_deadline;
    bit abandoned;

    // Working state of the pass for map m
    int map_frame;
    int room;
    int quiet_prefix_words;
    int weight_sum;
    int slot_count;
    int deficit_start[];
    int pending_extras;
    longint deficit_sum;
    longint level_words;
    int level_weight;
    int level_extras;
    int first_quantum;
    int weight_sum_assured;
    int extras_assured;
    int room_assured;
    bit pass_shortfall;
    bit onu_open[];
    bit onu_open_fixed[];
    bit onu_ploam[];
    int first_allocations[$];

    // Reserve held for an absorber, and what the latest pass did with it
    int reserve_words;
    bit reserve_hold;
    bit latest_hold;
    bit latest_hold_ended;
    int latest_reserve_passed;
    int latest_reserve_cut;

    // What the latest pass consumed and counted, and its state after the
    // fixed sweep, for a pass that turns out to have been cut short
    model_event_t pass_events[$];
    model_event_t assured_events[$];
    model_status_t pass_record[];
    bit pass_hint_ghost[];
    model_hint_t pass_hint[];
    model_slot_t fixed_state[];
    int fixed_resume;
    bit fixed_turn_open;
    bit fixed_unfinished;
    int fixed_unfinished_quantum;
    model_event_t rolled_back[$];
    model_event_t restored_hints[$];

    // Results of the latest pass
    model_rec_t normal_map[$];
    model_rec_t fallback_map[$];
    bit predictable;

    function new(int num_tcont, int num_onu, int frame_words, int num_profile, int cmd_depth,
                 int quiet_depth, int ploam_depth, bit co);
      this.num_tcont = num_tcont;
      this.num_onu = num_onu;
      this.frame_words = frame_words;
      this.num_profile = num_profile;
      this.cmd_depth = cmd_depth;
      this.quiet_depth = quiet_depth;
      this.ploam_depth = ploam_depth;
      this.max_rounds = 4;
      this.co = co;
      shadow_tcont = new[num_tcont];
      live_tcont = new[num_tcont];
      slot_state = new[num_tcont];
      status_store = new[num_tcont];
      hint_store = new[num_tcont];
      ghost_record = new[num_tcont];
      ghost_record_store = new[num_tcont];
      ghost_hint = new[num_tcont];
      pass_record = new[num_tcont];
      pass_hint_ghost = new[num_tcont];
      pass_hint = new[num_tcont];
      fixed_state = new[num_tcont];
      shadow_onu = new[num_onu];
      live_onu = new[num_onu];
      onu_open = new[num_onu];
      onu_open_fixed = new[num_onu];
      onu_ploam = new[num_onu];
      shadow_overhead = new[num_profile];
      live_overhead = new[num_profile];
      reset();
    endfunction

    // Reset and state reset

    // A commit keeps the stored records and hints of a renewed slot
    function void reset_slot_state(int slot);
      slot_state[slot] = '{default: 0};
      slot_state[slot].poll_age = slot % 8;
    endfunction

    function void reset_slot(int slot);
      reset_slot_state(slot);
      status_store[slot][0] = '{default: 0};
      status_store[slot][1] = '{default: 0};
      for (int store = 0; store < HintStores; store++) hint_store[slot][store] = '{default: 0};
      ghost_record[slot] = '{default: 0};
      ghost_hint[slot] = '{default: 0};
      pass_record[slot] = '{default: 0};
      pass_hint_ghost[slot] = 0;
      pass_hint[slot] = '{default: 0};
    endfunction

    function void reset();
      for (int slot = 0; slot < num_tcont; slot++) begin
        shadow_tcont[slot] = '{default: 0};
        live_tcont[slot]   = '{default: 0};
        reset_slot(slot);
      end
      pass_events.delete();
      assured_events.delete();
      rolled_back.delete();
      restored_hints.delete();
      for (int onu = 0; onu < num_onu; onu++) begin
        shadow_onu[onu] = '{default: 0};
        live_onu[onu]   = '{default: 0};
      end
      for (int profile = 0; profile < num_profile; profile++) begin
        shadow_overhead[profile] = 0;
        live_overhead[profile]   = 0;
      end
      shadow_param = '{
          min_grant: MinGrantReset,
          poll_interval: PollIntervalReset,
          deadline: DeadlineReset
      };
      live_param = shadow_param;
      quiet_windows.delete();
      ploam_table.delete();
      ploam_before_strobe.delete();
      command_queue.delete();
      foreach (counters[index]) counters[index] = 0;
      foreach (slack[index]) slack[index] = 0;
      last_result = 0;
      executed = 0;
      foreach (read_data[index]) read_data[index] = 0;
      read_found = 0;
      read_done = 0;
      resume = 0;
      turn_open = 0;
      unfinished = 0;
      unfinished_quantum = 0;
      level = 0;
      level_before = 0;
      latest_quantum = 0;
      latest_quanta.delete();
      latest_finishing = 0;
      latest_outcome = OutcomeNone;
      current_frame = 0;
      started = 0;
      pass_ran = 0;
      pass_deadline = DeadlineReset;
      abandoned = 0;
      pass_shortfall = 0;
      quiet_prefix_words = 0;
      normal_map.delete();
      fallback_map.delete();
      predictable = 1;
    endfunction

    // Small helpers

    function int slot_of(int alloc_id);
      return alloc_id % num_tcont;
    endfunction

    function void count(int index);
      if (counters[index] < CounterLimit) counters[index]++;
    endfunction

    // Events of the sweeps, which a strobe abandoning the pass may leave undone
    function void count_fixed(int index, int slot);
      count(index);
      pass_events.push_back('{index: index, slot: slot});
    endfunction

    function void count_assured(int index, int slot);
      count(index);
      assured_events.push_back('{index: index, slot: slot});
    endfunction

    function void add_slack(int index);
      if (index != NoCounter && slack[index] < CounterLimit) slack[index]++;
    endfunction

    // Counted events that may not have happened after all become slack
    function void events_to_slack(ref model_event_t events[$]);
      foreach (events[index]) begin
        if (counters[events[index].index] > 0) counters[events[index].index]--;
        add_slack(events[index].index);
      end
      events.delete();
    endfunction

    function bit eligible(int slot);
      model_tcont_conf_t conf = live_tcont[slot];
      return conf.valid && live_onu[conf.onu].active;
    endfunction

    function bit live_holds(int alloc_id);
      model_tcont_conf_t conf = live_tcont[slot_of(alloc_id)];
      return conf.valid && conf.alloc_id == alloc_id;
    endfunction

    function bit ploam_pending(int onu);
      foreach (ploam_table[index]) if (ploam_table[index].onu == onu) return 1;
      return 0;
    endfunction

    function int unsigned pack_conf_word(model_tcont_conf_t conf);
      return (conf.alloc_id & 'h3FFF) | ((conf.onu & 'hFF) << 16) | ((conf.source & 3) << 24) |
          (int'(conf.hint_enable) << 26) | (int'(conf.valid) << 27);
    endfunction

    // Commands

    function bit op_valid(int op);
      return op >= OpTcontSet && op <= OpReadOnu;
    endfunction

    function bit commit_queued();
      foreach (command_queue[index]) if (command_queue[index].op == OpCommit) return 1;
      return 0;
    endfunction

    function int queue_entries();
      return command_queue.size();
    endfunction

    // A write to CMD_OP that completed without error. Commands with no
    // COMMIT ahead of them execute at once; the rest wait for a strobe.
    function void cmd_push(int frame, int op, int unsigned arg[4]);
      model_command_t command;
      command.op  = op;
      command.arg = arg;
      if (op == OpReadTcont || op == OpReadOnu) read_done = 0;
      if (op == OpCommit || commit_queued()) command_queue.push_back(command);
      else execute(command);
    endfunction

    function void finish_command(int result);
      last_result = result;
      executed = (executed + 1) % 256;
      if (result != ResultOk) count(CntCmdRefused);
    endfunction

    function void execute(model_command_t command);
      int result = ResultOk;
      int unsigned arg0 = command.arg[0];
      int unsigned arg1 = command.arg[1];
      int unsigned arg2 = command.arg[2];
      int unsigned arg3 = command.arg[3];
      case (command.op)
        OpTcontSet: begin
          model_tcont_conf_t conf;
          int slot;
          conf.valid = 1;
          conf.alloc_id = arg0 & 'h3FFF;
          conf.onu = (arg0 >> 16) & 'hFF;
          conf.source = (arg0 >> 24) & 3;
          conf.hint_enable = arg0[26];
          conf.fixed_rate = arg1 & 'hFF_FFFF;
          conf.assured_rate = arg2 & 'hFF_FFFF;
          conf.max_words = arg3 & 'hFFFF;
          conf.weight = (arg3 >> 16) & 'hFF;
          slot = slot_of(conf.alloc_id);
          if (conf.onu >= num_onu || conf.source == 3 || conf.max_words < ceil_div(
                  conf.fixed_rate, 256
              ))
            result = ResultBadArg;
          else if (shadow_tcont[slot].valid && shadow_tcont[slot].alloc_id != conf.alloc_id)
            result = ResultSlotBusy;
          else shadow_tcont[slot] = conf;
        end
        OpTcontDel: begin
          int alloc_id = arg0 & 'h3FFF;
          int slot = slot_of(alloc_id);
          if (!(shadow_tcont[slot].valid && shadow_tcont[slot].alloc_id == alloc_id))
            result = ResultNotFound;
          else shadow_tcont[slot].valid = 0;
        end
        OpOnuSet: begin
          int onu = arg0 & 'hFF;
          int profile = (arg0 >> 8) & 3;
          if (onu >= num_onu || profile >= num_profile) result = ResultBadArg;
          else begin
            shadow_onu[onu].profile = profile;
            shadow_onu[onu].active  = arg0[16];
          end
        end
        OpProfileSet: begin
          int profile = arg0 & 3;
          if (profile >= num_profile) result = ResultBadArg;
          else shadow_overhead[profile] = arg1 & 'hFFFF;
        end
        OpParamSet: begin
          int parameter_index = arg0 & 3;
          case (parameter_index)
            0:
            if (arg1 < 1 || arg1 > 65535) result = ResultBadArg;
            else shadow_param.min_grant = arg1;
            1:
            if (arg1 < 1 || arg1 > 255) result = ResultBadArg;
            else shadow_param.poll_interval = arg1;
            2:
            if (arg1 < 1 || arg1 > 35000) result = ResultBadArg;
            else shadow_param.deadline = arg1;
            default: result = ResultBadArg;
          endcase
        end
        OpCommit: result = ResultOk;
        OpReadTcont: begin
          int alloc_id = arg0 & 'h3FFF;
          read_tcont(alloc_id, read_data, read_found);
          if (!read_found) result = ResultNotFound;
          read_done = 1;
        end
        OpReadOnu: begin
          int onu = arg0 & 'hFF;
          if (onu >= num_onu) result = ResultBadArg;
          else begin
            foreach (read_data[index]) read_data[index] = 0;
            read_onu(onu, read_data[0]);
            read_found = 1;
          end
          read_done = 1;
        end
        default:  result = ResultBadArg;
      endcase
      finish_command(result);
    endfunction

    function void cmd_results(output int last_result, output int executed);
      last_result = this.last_result;
      executed = this.executed;
    endfunction

    // RD_DATA0 to RD_DATA9 of a READ_TCONT executed now
    function void read_tcont(int alloc_id, output int unsigned rd[10], output bit found);
      int slot = slot_of(alloc_id);
      model_tcont_conf_t shadow = shadow_tcont[slot];
      model_tcont_conf_t live = live_tcont[slot];
      rd[0] = pack_conf_word(shadow);
      rd[1] = shadow.fixed_rate;
      rd[2] = shadow.assured_rate;
      rd[3] = (shadow.max_words & 'hFFFF) | ((shadow.weight & 'hFF) << 16);
      rd[4] = pack_conf_word(live);
      rd[5] = live.fixed_rate;
      rd[6] = live.assured_rate;
      rd[7] = (live.max_words & 'hFFFF) | ((live.weight & 'hFF) << 16);
      rd[8] = (slot_state[slot].demand & 'hFFFF) | ((slot_state[slot].grant & 'hFFFF) << 16);
      rd[9] = slot_state[slot].deficit;
      found = (shadow.valid && shadow.alloc_id == alloc_id) || (live.valid && live.alloc_id == alloc_id);
    endfunction

    function void read_onu(int onu, output int unsigned rd0);
      rd0 = int'(shadow_onu[onu].active) | ((shadow_onu[onu].profile & 3) << 1) |
          (int'(live_onu[onu].active) << 8) | ((live_onu[onu].profile & 3) << 9);
    endfunction

    // RD_DATA of the latest queued read
    function void read_result(output int unsigned rd[10], output bit found, output bit done);
      rd = read_data;
      found = read_found;
      done = read_done;
    endfunction

    // Drain and commit

    // Shadow copies become live. A slot whose identity changes starts over.
    function void commit();
      for (int slot = 0; slot < num_tcont; slot++) begin
        model_tcont_conf_t previous = live_tcont[slot];
        model_tcont_conf_t staged = shadow_tcont[slot];
        live_tcont[slot] = staged;
        if (previous.valid != staged.valid || previous.alloc_id != staged.alloc_id ||
            previous.onu != staged.onu || previous.source != staged.source)
          reset_slot_state(slot);
      end
      live_onu = shadow_onu;
      live_overhead = shadow_overhead;
      live_param = shadow_param;
    endfunction

    // Commands up to the last COMMIT, then the commit itself. Returns the
    // commands behind that COMMIT, which run once the commit phase ends.
    function void drain(output model_command_t behind[$]);
      int last_commit = -1;
      behind.delete();
      foreach (command_queue[index]) if (command_queue[index].op == OpCommit) last_commit = index;
      if (last_commit < 0) return;
      for (int index = 0; index <= last_commit; index++) begin
        if (command_queue[index].op != OpCommit) execute(command_queue[index]);
      end
      commit();
      for (int index = 0; index <= last_commit; index++) begin
        if (command_queue[index].op == OpCommit) finish_command(ResultOk);
      end
      for (int index = last_commit + 1; index < command_queue.size(); index++)
      behind.push_back(command_queue[index]);
      command_queue.delete();
    endfunction

    // Allocation-status intake

    function void status(int frame, int alloc_id, int st_frame, bit dbru, int bufocc, bit crc_fail,
                         int words);
      model_status_t record;
      if (!started) return;
      if (crc_fail) begin
        count(CntDropCrc);
        dbru = 0;
      end
      record.valid = 1;
      record.alloc_id = alloc_id;
      record.frame = st_frame & FrameMask;
      record.dbru = dbru;
      record.bufocc = saturate_word(bufocc);
      record.words = words;
      status_store[slot_of(alloc_id)][frame&1] = record;
      if (ghost_record_store[slot_of(alloc_id)] == (frame & 1))
        ghost_record[slot_of(alloc_id)].valid = 0;
    endfunction

    // Quiet windows

    function int quiet(int frame, int offset, int words, bit apb);
      model_quiet_t window;
      int answer;
      if (offset < 2) answer = QuietTooLate;
      else if (words == 0) answer = QuietMalformed;
      else if (quiet_windows.size() >= quiet_depth) answer = QuietTableFull;
      else answer = QuietAccepted;
      if (answer != QuietAccepted) begin
        count(CntQuietReject);
        return answer;
      end
      window.first  = (frame + offset) & FrameMask;
      window.frames = ceil_div(words, frame_words);
      window.words  = words;
      quiet_windows.push_back(window);
      return answer;
    endfunction

    function int quiet_part(model_quiet_t window, int frame);
      int index = (frame - window.first) & FrameMask;
      if (index >= window.frames) return 0;
      return min2(window.words - index * frame_words, frame_words);
    endfunction

    // A window is held until the strobe of the last frame it covers
    function void retire_quiet(int frame);
      for (int index = quiet_windows.size() - 1; index >= 0; index--) begin
        int last = (quiet_windows[index].first + quiet_windows[index].frames - 1) & FrameMask;
        if (((frame - last) & FrameMask) < 'h8000) quiet_windows.delete(index);
      end
    endfunction

    function int quiet_prefix_of(int frame);
      int prefix = 0;
      foreach (quiet_windows[index]) prefix = max2(prefix, quiet_part(quiet_windows[index], frame));
      return prefix;
    endfunction

    // PLOAMu requests

    // A write in a strobe's cycle is judged against the table as it was
    // before that strobe. A doomed or unsure entry may already be gone, so
    // a write that finds the table full only with them may go either way.
    // Writes taken meanwhile may have used the entries that such removals
    // freed, so the table can list more than ploam_depth entries. A write
    // for the ONU of an uncertain entry is then taken either way only when
    // the removal of that entry leaves room.
    function model_ploam_answer_e ploam_judge(int onu, bit strobe_cycle = 0);
      model_ploam_t table_seen[$];
      int certain = 0;
      if (onu >= num_onu) return PloamRefused;
      table_seen = strobe_cycle ? ploam_before_strobe : ploam_table;
      foreach (table_seen[index]) begin
        if (table_seen[index].onu == onu) begin
          if (!table_seen[index].doomed && !table_seen[index].unsure) return PloamTaken;
          return (table_seen.size() <= ploam_depth) ? PloamTaken : PloamEither;
        end
        if (!table_seen[index].doomed && !table_seen[index].unsure) certain++;
      end
      if (table_seen.size() < ploam_depth) return PloamTaken;
      if (certain >= ploam_depth) return PloamRefused;
      return PloamEither;
    endfunction

    // A taken write joins the table the strobe left. It was written after
    // the strobe of the pass in progress, so that pass does not remove it.
    function void ploam_take(int onu);
      foreach (ploam_table[index]) begin
        if (ploam_table[index].onu == onu) begin
          ploam_table[index].doomed = 0;
          ploam_table[index].unsure = 0;
          return;
        end
      end
      ploam_table.push_back('{onu: onu, default: 0});
    endfunction

    // PSLVERR of a write; one that may go either way is taken as refused
    function bit ploam_req(int frame, int onu, bit strobe_cycle = 0);
      model_ploam_answer_e answer;
      answer = ploam_judge(onu, strobe_cycle);
      if (answer == PloamTaken) ploam_take(onu);
      return answer != PloamTaken;
    endfunction

    // Whether an eligible slot can ever be allocated: by a poll, a fixed
    // grant, a probe, or in co by a hint that gives it demand
    function bit can_open_burst(int slot);
      model_tcont_conf_t conf = live_tcont[slot];
      if (!eligible(slot)) return 0;
      if (conf.source == SourceReport || conf.fixed_rate > 0) return 1;
      if (conf.max_words == 0) return 0;
      if (conf.source == SourceMonitor) return 1;
      return co && conf.hint_enable && (conf.assured_rate > 0 || conf.weight > 0);
    endfunction

    // After the fixed sweep every pending request whose ONU has no T-CONT
    // that can open a burst is removed. Every entry in the table now is
    // pending for the pass, because the pass runs at its strobe.
    function void ploam_withdraw();
      bit can_open[];
      can_open = new[num_onu];
      for (int slot = 0; slot < num_tcont; slot++) begin
        if (can_open_burst(slot)) can_open[live_tcont[slot].onu] = 1;
      end
      foreach (ploam_table[index]) begin
        if (!can_open[ploam_table[index].onu]) begin
          ploam_table[index].doomed = 1;
          ploam_table[index].unsure = 0;
        end
      end
    endfunction

    // An unsure request whose ONU opens a burst may or may not be charged
    function void ploam_check_unsure();
      foreach (ploam_table[index]) begin
        if (ploam_table[index].unsure && onu_open[ploam_table[index].onu]) predictable = 0;
      end
    endfunction

    // At map_done the doomed requests are gone, and the map shows whether
    // an unsure request on a burst it carries still existed
    function void ploam_map_done(model_rec_t records[$]);
      if (!predictable) ploam_charged_from(records);
      for (int index = ploam_table.size() - 1; index >= 0; index--) begin
        model_ploam_t entry = ploam_table[index];
        bit seen = 0;
        bit carried = 0;
        if (entry.doomed) begin
          ploam_table.delete(index);
          continue;
        end
        if (!entry.unsure) continue;
        foreach (records[position]) begin
          model_tcont_conf_t conf = live_tcont[slot_of(records[position].alloc_id)];
          if (conf.valid && conf.alloc_id == records[position].alloc_id && conf.onu == entry.onu)
          begin
            seen = 1;
            if (records[position].ploam) carried = 1;
          end
        end
        if (!seen) continue;
        if (carried) begin
          ploam_table[index].unsure = 0;
        end else begin
          // The model charged it, so the maps that follow may differ in their surplus
          ploam_table.delete(index);
          ploam_unsure_gone++;
          abandoned = 1;
        end
      end
    endfunction

    // A map the model could not predict may open other bursts than the
    // model's pass did, so the PLOAMu flags it carries tell which requests
    // were charged. A fallback map carries those charged in the fixed sweep.
    function void ploam_charged_from(model_rec_t records[$]);
      foreach (ploam_table[index]) begin
        bit carried = 0;
        if (ploam_table[index].doomed) continue;
        foreach (records[position]) begin
          model_tcont_conf_t conf = live_tcont[slot_of(records[position].alloc_id)];
          if (conf.valid && conf.alloc_id == records[position].alloc_id &&
              conf.onu == ploam_table[index].onu && records[position].ploam)
            carried = 1;
        end
        ploam_table[index].charged = carried;
        ploam_table[index].charged_fixed = carried;
      end
    endfunction

    // A request charged in the map that just ended leaves the table when
    // that map reached the upstream side with its PLOAMu grant.
    function void retire_ploam(int outcome);
      for (int index = ploam_table.size() - 1; index >= 0; index--) begin
        model_ploam_t entry = ploam_table[index];
        if (entry.doomed && outcome == OutcomeNone) begin
          ploam_table[index].doomed = 0;
          ploam_table[index].unsure = 1;
        end else if (entry.doomed) begin
          ploam_table.delete(index);
        end else if (entry.charged && (outcome == OutcomeNormal ||
                              (outcome == OutcomeFallback && entry.charged_fixed)))
          ploam_table.delete(index);
        else begin
          ploam_table[index].charged = 0;
          ploam_table[index].charged_fixed = 0;
        end
      end
    endfunction

    // Schedule hints

    function void hint(int frame, int alloc_id, int offset, int words);
      int target;
      if (!co) return;
      if (offset < 2 || offset > 4) begin
        count(CntHintReject);
        return;
      end
      target = (frame + offset) & FrameMask;
      hint_store[slot_of(alloc_id)][target%HintStores] = '{valid: 1, alloc_id: alloc_id,
                                                           target: target, words: words};
      if (ghost_hint[slot_of(alloc_id)].target % HintStores == target % HintStores)
        ghost_hint[slot_of(alloc_id)].valid = 0;
    endfunction

    // Frame start

    // Strobe of frame `frame`; `outcome` is how the map of this frame ended.
    // The frame that ends had `frame_cycles` cycles (a whole frame when
    // negative). `fallback_building` tells that a fallback map had begun
    // when the strobe came, which depends on the block's timing.
    function void strobe(int frame, int outcome, int frame_cycles = -1, bit fallback_building = 0);
      model_command_t behind[$];
      current_frame = frame & FrameMask;
      if (!pass_ran) outcome = OutcomeNone;
      if (frame_cycles < 0) frame_cycles = frame_words;
      latest_outcome = outcome;
      rolled_back.delete();
      restored_hints.delete();

      // Outcome of the map that just ended
      if (pass_ran) begin
        if (outcome == OutcomeFallback) begin
          count(CntDeadlineMiss);
          count(CntFallback);
        end else if (outcome == OutcomeNone && frame_cycles > pass_deadline) begin
          count(CntDeadlineMiss);
          if (fallback_building) begin
            count(CntMapLost);
            abandoned = 1;
          end else end_after_fixed_sweep();
        end else if (outcome == OutcomeNone) begin
          count(CntMapLost);
          abandon_pass();
        end
      end
      for (int slot = 0; slot < num_tcont; slot++) begin
        case (outcome)
          OutcomeNormal: slot_state[slot].sent = slot_state[slot].grant;
          OutcomeFallback: slot_state[slot].sent = slot_state[slot].grant_fixed;
          default: slot_state[slot].sent = 0;
        endcase
      end
      ploam_before_strobe = ploam_table;
      retire_ploam(outcome);
      retire_quiet(current_frame);

      // Pass for map frame+1. The deadline is taken before the drain, because one that this
      // pass commits governs the next pass only.
      pass_deadline = live_param.deadline;
      drain(behind);
      predictable = !abandoned;
      started = 1;
      run_pass(current_frame);
      pass_ran = 1;

      // Commands behind the COMMIT are taken to run after the sweeps, so a
      // read among them sees the state the pass left
      foreach (behind[index]) execute(behind[index]);
    endfunction

    // The deadline fell in the fixed sweep: the sweep finished and the pass
    // ended there, so we take back what the assured sweep and the surplus
    // rounds did
    function void end_after_fixed_sweep();
      rolled_back = assured_events;
      restored_hints.delete();
      foreach (assured_events[index]) begin
        if (counters[assured_events[index].index] > 0) counters[assured_events[index].index]--;
      end
      assured_events.delete();
      slot_state = fixed_state;
      resume = fixed_resume;
      turn_open = fixed_turn_open;
      unfinished = fixed_unfinished;
      unfinished_quantum = fixed_unfinished_quantum;
      level = level_before;
      latest_quantum = 0;
      latest_quanta.delete();
      latest_finishing = 0;
      for (int slot = 0; slot < num_tcont; slot++) begin
        model_hint_t stored = pass_hint[slot];
        int store = stored.target % HintStores;
        if (stored.valid && pass_hint_ghost[slot]) ghost_hint[slot] = stored;
        else if (stored.valid && !hint_store[slot][store].valid) begin
          hint_store[slot][store] = stored;
          restored_hints.push_back('{index: store, slot: slot});
        end
        pass_hint[slot].valid = 0;
      end
    endfunction

    // A fallback map came from a pass that the deadline may have cut after the fixed sweep, so
    // each slot got as far as the assured sweep and the surplus rounds went. The test reads back
    // the deficits and the resume pointer. What the assured sweep counted becomes slack and each
    // hint it consumed may still be stored. When a slot's assured fraction, poll age or demand
    // depends on how far the pass went, later maps are held to the invariants only, until a reset.
    function void cut_in_sweeps();
      events_to_slack(assured_events);
      for (int slot = 0; slot < num_tcont; slot++) begin
        model_slot_t early = fixed_state[slot];
        model_slot_t full = slot_state[slot];
        if (pass_hint[slot].valid) ghost_hint[slot] = pass_hint[slot];
        if (early.assured_fraction != full.assured_fraction || early.poll_age != full.poll_age ||
            early.demand != full.demand) begin
          abandoned = 1;
        end
      end
    endfunction

    // A strobe abandoned the pass somewhere in its sweeps. Each slot may or
    // may not have been reached, so what the sweeps counted becomes slack,
    // and each record or hint they consumed may still be stored.
    function void abandon_pass();
      abandoned = 1;
      events_to_slack(pass_events);
      events_to_slack(assured_events);
      for (int slot = 0; slot < num_tcont; slot++) begin
        if (pass_record[slot].valid) begin
          ghost_record[slot] = pass_record[slot];
          ghost_record_store[slot] = (map_frame - 2) & 1;
        end
        if (pass_hint[slot].valid) ghost_hint[slot] = pass_hint[slot];
      end
    endfunction

    // A map_abort after the strobe shows that a fallback map was being built
    // after all. Its pass had run its sweeps, then the strobe abandoned its
    // map.
    function void fallback_lost();
      count(CntMapLost);
      abandoned = 1;
      predictable = 0;
      latest_facts_exact = 0;
      foreach (rolled_back[index]) count(rolled_back[index].index);
      foreach (restored_hints[index])
      hint_store[restored_hints[index].slot][restored_hints[index].index].valid = 0;
      rolled_back.delete();
      restored_hints.delete();
    endfunction

    // Pass

    function void run_pass(int frame);
      map_frame = (frame + 1) & FrameMask;
      quiet_prefix_words = quiet_prefix_of(map_frame);
      room = frame_words - quiet_prefix_words;
      weight_sum = 0;
      slot_count = 0;
      pending_extras = 0;
      deficit_sum = 0;
      level_words = 0;
      level_weight = 0;
      level_extras = 0;
      first_quantum = 0;
      level_before = level;
      pass_shortfall = 0;
      reserve_words = reserve_of();
      reserve_hold = 0;
      latest_hold = 0;
      latest_hold_ended = 0;
      latest_reserve_passed = 0;
      latest_reserve_cut = 0;
      first_allocations.delete();
      pass_events.delete();
      assured_events.delete();
      for (int onu = 0; onu < num_onu; onu++) begin
        onu_open[onu] = 0;
        onu_open_fixed[onu] = 0;
        onu_ploam[onu] = 0;
      end
      for (int slot = 0; slot < num_tcont; slot++) begin
        slot_state[slot].fixed_words = 0;
        slot_state[slot].grant = 0;
        slot_state[slot].grant_fixed = 0;
        slot_state[slot].guaranteed = 0;
        slot_state[slot].surplus = 0;
        slot_state[slot].probe = 0;
        slot_state[slot].allocated = 0;
        slot_state[slot].allocated_fixed = 0;
        pass_record[slot].valid = 0;
        pass_hint_ghost[slot] = 0;
        pass_hint[slot].valid = 0;
      end

      fixed_sweep(frame);
      ploam_withdraw();
      fixed_state = slot_state;
      fixed_resume = resume;
      fixed_turn_open = turn_open;
      fixed_unfinished = unfinished;
      fixed_unfinished_quantum = unfinished_quantum;
      assured_sweep();
      weight_sum_assured = weight_sum;
      extras_assured = pending_extras;
      room_assured = room;
      for (int slot = 0; slot < num_tcont; slot++)
      slot_state[slot].guaranteed = slot_state[slot].grant;
      surplus_rounds();
      pack();
      ploam_check_unsure();
      map_facts(latest_facts);
      latest_facts_exact = predictable;
    endfunction

    // Charging

    // Cost of an allocation beyond its data words
    function int extras_of(int slot);
      model_tcont_conf_t conf = live_tcont[slot];
      int extras = 0;
      if (slot_state[slot].allocated) return 0;
      if (conf.source == SourceReport) extras += 1;
      if (!onu_open[conf.onu]) begin
        extras += live_overhead[live_onu[conf.onu].profile];
        if (ploam_pending(conf.onu)) extras += PloamOverheadWords;
      end
      return extras;
    endfunction

    function void allocate(int slot, int words, int extras, bit fixed_phase);
      int onu = live_tcont[slot].onu;
      room -= words + extras;
      if (!slot_state[slot].allocated) begin
        slot_state[slot].allocated = 1;
        first_allocations.push_back(slot);
        if (!onu_open[onu]) begin
          onu_open[onu] = 1;
          onu_open_fixed[onu] = fixed_phase;
          if (ploam_pending(onu)) begin
            onu_ploam[onu] = 1;
            foreach (ploam_table[index]) begin
              if (ploam_table[index].onu == onu) begin
                ploam_table[index].charged = 1;
                ploam_table[index].charged_fixed = fixed_phase;
              end
            end
          end
        end
      end
      slot_state[slot].grant += words;
      slot_state[slot].poll_age = 0;
    endfunction

    // Demand update

    // Counter that a stored record counts in when consumed, if any
    function int record_counter(int slot, model_status_t record, int frame);
      model_tcont_conf_t conf = live_tcont[slot];
      int age = (frame - record.frame) & 'hFF;
      if (!conf.valid || conf.alloc_id != record.alloc_id) return CntDropUnprov;
      if (age != 1 && age != 2) return CntDropLate;
      if (record.dbru && conf.source != SourceReport) return CntDropNotReport;
      return NoCounter;
    endfunction

    function void update_demand(int slot, int frame);
      model_tcont_conf_t conf = live_tcont[slot];
      int store = (frame - 1) & 1;
      bit applied = 0;

      // History
      slot_state[slot].history[2] = slot_state[slot].history[1];
      slot_state[slot].history[1] = slot_state[slot].history[0];
      slot_state[slot].history[0] = slot_state[slot].sent;

      // A record an abandoned pass may have left: the block may count it here
      if (ghost_record[slot].valid && ghost_record_store[slot] == store &&
          !status_store[slot][store].valid) begin
        add_slack(record_counter(slot, ghost_record[slot], frame));
        pass_record[slot] = ghost_record[slot];
        ghost_record[slot].valid = 0;
      end

      // Stored record
      if (status_store[slot][store].valid) begin
        model_status_t record = status_store[slot][store];
        int counter = record_counter(slot, record, frame);
        int age = (frame - record.frame) & 'hFF;
        status_store[slot][store].valid = 0;
        pass_record[slot] = record;
        if (counter != NoCounter) count_fixed(counter, slot);
        if (counter != CntDropUnprov && counter != CntDropLate) begin
          case (conf.source)
            SourceReport: begin
              if (record.dbru) begin
                int drained = slot_state[slot].history[0];
                if (age == 2) drained += slot_state[slot].history[1];
                slot_state[slot].demand = floor0(record.bufocc - drained);
                slot_state[slot].report_age = 0;
                applied = 1;
              end
            end
            SourceMonitor: begin
              int sent_then = (age == 1) ? slot_state[slot].history[1] :
                  slot_state[slot].history[2];
              if (sent_then > 0) begin
                if (record.words >= sent_then)
                  slot_state[slot].demand = saturate_word(
                      sent_then + max2(sent_then / 2, live_param.min_grant)
                  );
                else slot_state[slot].demand = record.words;
                slot_state[slot].report_age = 0;
                applied = 1;
              end
            end
            default: ;
          endcase
        end
      end

      // No record applied
      if (!applied) begin
        if (conf.source == SourceReport)
          slot_state[slot].demand = floor0(slot_state[slot].demand - slot_state[slot].history[0]);
        slot_state[slot].report_age = min2(slot_state[slot].report_age + 1, ReportAgeLimit);
        if (slot_state[slot].report_age > 4) slot_state[slot].demand = 0;
      end

      if (conf.source == SourceFixed || !conf.valid) slot_state[slot].demand = 0;
      slot_state[slot].poll_age = min2(slot_state[slot].poll_age + 1, PollAgeLimit);
    endfunction

    // Fixed sweep

    function void fixed_sweep(int frame);
      for (int slot = 0; slot < num_tcont; slot++) begin
        model_tcont_conf_t conf = live_tcont[slot];
        update_demand(slot, frame);
        if (!eligible(slot)) begin
          slot_state[slot].fixed_fraction = 0;
          slot_state[slot].assured_fraction = 0;
          slot_state[slot].deficit = 0;
        end else begin
          int credit = slot_state[slot].fixed_fraction + conf.fixed_rate;
          int words = saturate_word(credit >> 8);
          int extras = extras_of(slot);
          slot_state[slot].fixed_fraction = credit & 'hFF;
          slot_state[slot].fixed_words = words;
          if (words > 0) begin
            if (words + extras <= room) begin
              allocate(slot, words, extras, 1);
              slot_state[slot].allocated_fixed = 1;
              slot_state[slot].grant_fixed = words;
            end else begin
              pass_shortfall = 1;
              count_fixed(CntShortfall, slot);
            end
          end else if (conf.source == SourceReport &&
                       (slot_state[slot].poll_age >= live_param.poll_interval ||
                        (slot_state[slot].demand > 0 && slot_state[slot].report_age >= 2))) begin
            if (extras <= room) begin
              allocate(slot, 0, extras, 1);
              slot_state[slot].allocated_fixed = 1;
            end
          end
        end
      end
    endfunction

    // Assured sweep

    function void assured_sweep();
      bit absorber_closed = 0;
      bit absorber_open = 0;
      bit counted[] = new[num_onu];
      bit counted_level[] = new[num_onu];
      for (int slot = 0; slot < num_tcont; slot++) begin
        model_tcont_conf_t conf = live_tcont[slot];

        // A hint an abandoned pass may have left: the block may drop it here
        if (co && ghost_hint[slot].valid && ghost_hint[slot].target % HintStores ==
            map_frame % HintStores && !hint_store[slot][map_frame%HintStores].valid) begin
          add_slack(CntHintDrop);
          pass_hint[slot] = ghost_hint[slot];
          pass_hint_ghost[slot] = 1;
          ghost_hint[slot].valid = 0;
        end

        // Hint for this map
        if (co && hint_store[slot][map_frame%HintStores].valid) begin
          model_hint_t stored = hint_store[slot][map_frame%HintStores];
          hint_store[slot][map_frame%HintStores].valid = 0;
          pass_hint[slot] = stored;
          if (stored.target == map_frame && eligible(
                  slot
              ) && conf.hint_enable && conf.alloc_id == stored.alloc_id)
            slot_state[slot].demand = max2(slot_state[slot].demand, stored.words);
          else count_assured(CntHintDrop, slot);
        end

        if (eligible(slot)) begin
          int credit = slot_state[slot].assured_fraction + conf.assured_rate;
          int granted = slot_state[slot].grant;
          int want = min2(
              saturate_word(
                  credit >> 8
              ),
              min2(
                  slot_state[slot].demand - granted, conf.max_words - granted)
          );
          slot_state[slot].assured_fraction = credit & 'hFF;
          if (want > 0) begin
            int extras = extras_of(slot);
            int words = (room < extras) ? 0 : min2(want, room - extras);
            if (words > 0) allocate(slot, words, extras, 0);
            if (words < want) begin
              pass_shortfall = 1;
              count_assured(CntShortfall, slot);
            end
          end
        end
        join_weight(slot, weight_sum, pending_extras, counted);
        gather_level(slot, counted_level);
        note_absorber(slot, absorber_closed, absorber_open);
      end
      reserve_hold = absorber_closed && !absorber_open;
    endfunction

    // Reserve: G plus the extras of the largest new burst
    function int reserve_of();
      int overhead = 0;
      for (int profile = 0; profile < num_profile; profile++)
      overhead = max2(overhead, live_overhead[profile]);
      return live_param.min_grant + overhead + PloamOverheadWords + 1;
    endfunction

    // Whether a slot can take a room of the given words whole: its remaining demand and maximum,
    // each with what its next allocation costs beyond its data words, both reach it
    function bit takes_room(int slot, int words);
      int granted = slot_state[slot].grant;
      int extras = extras_of(slot);
      return slot_state[slot].demand - granted + extras >= words &&
          live_tcont[slot].max_words - granted + extras >= words;
    endfunction

    // An open slot that can take a room of the reserve whole
    function bit absorber(int slot);
      return open_for_surplus(slot) && takes_room(slot, reserve_words);
    endfunction

    // The pass holds the reserve when the assured sweep leaves an absorber with its burst closed
    // and none with its burst open, each judged with its burst as it stands at its own visit
    function void note_absorber(int slot, ref bit closed, ref bit open);
      if (!absorber(slot)) return;
      if (onu_open[live_tcont[slot].onu]) open = 1;
      else closed = 1;
    endfunction

    // While the pass holds the reserve and R can cover it, a grant or probe must leave the reserve
    // unless it goes to a slot that can take the whole room
    function bit spends_reserve(int slot, int words, int extras);
      if (!reserve_hold || room < reserve_words) return 0;
      if (room - words - extras >= reserve_words) return 0;
      return !takes_room(slot, room);
    endfunction

    // Surplus rounds

    // Surplus rounds the latest pass ran
    function int rounds_run();
      return latest_rounds;
    endfunction

    function bit open_for_surplus(int slot);
      model_tcont_conf_t conf = live_tcont[slot];
      int granted = slot_state[slot].grant;
      return eligible(
          slot
      ) && conf.weight > 0 && slot_state[slot].demand > granted && conf.max_words > granted;
    endfunction

    // Allowance of a deficit and weight at a quantum, all in 1/256 of a word
    function int allowance_of(int deficit, int weight, int quantum);
      return saturate_deficit(longint'(deficit) +
                              saturate_fraction(longint'(weight) * longint'(quantum)));
    endfunction

    // Whole words that an allowance lets the slot take, none on a debt
    function int candidate_of(int slot, int allowance);
      int granted = slot_state[slot].grant;
      if (allowance < 0) return 0;
      return min2(
          allowance / FractionScale,
          min2(
              slot_state[slot].demand - granted, live_tcont[slot].max_words - granted)
      );
    endfunction

    // Smallest record that passes the minimum-grant test, for an open slot
    function int smallest_record(int slot);
      int granted = slot_state[slot].grant;
      if (granted >= live_param.min_grant) return 1;
      return min2(
          live_param.min_grant - granted,
          min2(
              slot_state[slot].demand - granted, live_tcont[slot].max_words - granted)
      );
    endfunction

    // Candidate after the raise: one that fails the test becomes the smallest record once the
    // allowance reaches half of it, and the rest of that record is left as a debt
    function int raised_candidate(int slot, int allowance);
      int candidate = candidate_of(slot, allowance);
      int record_words;
      if (passes_min_grant(slot, candidate)) return candidate;
      record_words = smallest_record(slot);
      if (2 * longint'(allowance) >= longint'(FractionScale) * record_words) return record_words;
      return candidate;
    endfunction

    // The minimum grant is tested on the T-CONT's record in the map
    function bit passes_min_grant(int slot, int candidate);
      int granted = slot_state[slot].grant;
      if (candidate <= 0) return 0;
      return granted + candidate >= live_param.min_grant ||
          candidate == slot_state[slot].demand - granted ||
          candidate == live_tcont[slot].max_words - granted;
    endfunction

    // What a slot at its maximum with demand left keeps of a rest. A debt carried into the pass
    // counts as nothing carried.
    function int kept_at_maximum(int slot, int rest);
      int start = max2(deficit_start[slot], 0);
      int excess = rest - start;
      longint max_fraction = longint'(FractionScale) * live_tcont[slot].max_words;
      if (rest <= start) return rest;
      if (excess > start && 2 * longint'(excess) <= max_fraction) return excess;
      return start;
    endfunction

    // Extras that the first allocation of a slot will cost, each closed burst once per sum
    function int pending_extras_of(int slot, ref bit counted[]);
      model_tcont_conf_t conf = live_tcont[slot];
      int onu = conf.onu;
      int extras = 0;
      if (conf.source == SourceReport && !slot_state[slot].allocated) extras += 1;
      if (!counted[onu] && !onu_open[onu]) begin
        extras += live_overhead[live_onu[onu].profile];
        if (ploam_pending(onu)) extras += PloamOverheadWords;
        counted[onu] = 1;
      end
      return extras;
    endfunction

    // A slot joins W while its demand and maximum both exceed its data words. The extras that
    // its first allocation will cost count in E.
    function void join_weight(int slot, inout int weights, inout int extras, ref bit counted[]);
      if (!open_for_surplus(slot)) return;
      weights += live_tcont[slot].weight;
      extras = min2(extras + pending_extras_of(slot, counted), WordLimit);
    endfunction

    // Sums at the carried level for the first fresh round: S, F, E_L and W_L, with F in 1/256 of
    // a word. A slot at or past the resume pointer of an unfinished round also gets that round's
    // quantum, unless its turn is open.
    function void gather_level(int slot, ref bit counted[]);
      model_tcont_conf_t conf = live_tcont[slot];
      int granted = slot_state[slot].grant;
      int deficit = slot_state[slot].deficit;
      int reach = level;
      int allowance;
      int candidate;
      longint rest_words;
      if (!open_for_surplus(slot)) return;
      deficit_sum += deficit;
      if (unfinished && slot >= resume && !(turn_open && slot == resume))
        reach = saturate_fraction(longint'(level) + longint'(unfinished_quantum));
      allowance  = allowance_of(deficit, conf.weight, reach);
      candidate  = raised_candidate(slot, allowance);
      rest_words = min2(slot_state[slot].demand - granted, conf.max_words - granted);

      // A raised slot adds its whole record
      if (passes_min_grant(slot, candidate)) begin
        longint offered = max2(allowance, FractionScale * candidate);
        level_words += (offered < FractionScale * rest_words) ? offered : FractionScale * rest_words;
        level_extras = min2(level_extras + pending_extras_of(slot, counted), WordLimit);
      end
      if (candidate < slot_state[slot].demand - granted && candidate < conf.max_words - granted)
        level_weight += conf.weight;
    endfunction

    // Quantum of the first fresh round: a step from the carried level, or from zero
    function int level_quantum();
      longint need = longint'(FractionScale) * level_extras + level_words;
      longint space = longint'(FractionScale) * room;
      if (level > 0 && level_weight > 0 && need <= space)
        return saturate_fraction(longint'(level) + (space - need) / level_weight);
      if (level > 0 && level_weight > 0)
        return saturate_fraction(
            longint'(level) - (need - space + level_weight - 1) / level_weight
        );
      if (level > 0 && need <= space) return level;
      if (weight_sum == 0) return 0;
      return saturate_fraction(
          (longint'(FractionScale) * (room - pending_extras) - deficit_sum) / weight_sum
      );
    endfunction

    // Quantum of a later fresh round. The count of slots in W lets every slot round up.
    function int later_quantum();
      if (weight_sum == 0) return 0;
      return saturate_fraction(
          (longint'(FractionScale) * floor0(room - pending_extras + slot_count)) / weight_sum
      );
    endfunction

    // W, n and E for the next round, over the slots open after their visit but for one passed by
    // for want of room. Only a slot whose candidate on its deficit alone passes the minimum grant
    // counts its extras.
    function void gather_next(int slot, inout int weights, inout int count, inout int extras,
                              ref bit counted[]);
      int candidate;
      if (!open_for_surplus(slot)) return;
      weights += live_tcont[slot].weight;
      count++;
      candidate = raised_candidate(slot, slot_state[slot].deficit);
      if (passes_min_grant(slot, candidate))
        extras = min2(extras + pending_extras_of(slot, counted), WordLimit);
    endfunction

    function void surplus_rounds();
      bit open_start;
      bit fresh = 0;
      int fresh_rounds = 0;
      latest_quantum = 0;
      latest_quanta.delete();
      latest_finishing = 0;
      latest_rounds = 0;
      latest_start = resume;
      if (pass_shortfall || room == 0) return;
      latest_hold   = reserve_hold;
      first_quantum = level_quantum();
      deficit_start = new[num_tcont];
      foreach (deficit_start[slot]) deficit_start[slot] = slot_state[slot].deficit;

      // The turn left open by a cut lasts until the finishing round reaches its slot
      open_start = turn_open;
      turn_open  = 0;

      for (int round = 1;; round++) begin
        int start = 0;
        int next_weight_sum = 0;
        int next_count = 0;
        int next_extras = 0;
        bit counted[] = new[num_onu];
        bit finishing = 0;
        int quantum;
        if (round > 1 && (weight_sum == 0 || room == 0)) break;

        // An unfinished round is finished first, at its own quantum, and is not one of the fresh
        // rounds
        if (round == 1 && unfinished) begin
          start = resume;
          quantum = unfinished_quantum;
          latest_finishing = 1;
          finishing = 1;
        end else begin
          if (fresh_rounds == max_rounds) break;
          fresh_rounds++;
          if (!fresh) begin
            quantum = first_quantum;
            latest_quantum = quantum;
          end else begin
            quantum = later_quantum();
          end

          // The last fresh round lets every open slot take at least its smallest record
          if (fresh_rounds == max_rounds && fresh && room >= live_param.min_grant)
            quantum = max2(quantum, FractionScale * live_param.min_grant);
        end
        level = (round == 1) ? quantum : saturate_fraction(longint'(level) + quantum);
        latest_quanta.push_back(quantum);
        latest_rounds++;
        unfinished = 1;
        unfinished_quantum = quantum;

        for (int slot = 0; slot < num_tcont; slot++) begin
          bit cut;
          bit passed;

          // Slots before the resume pointer are passed over but still count in W
          if (slot < start) begin
            gather_next(slot, next_weight_sum, next_count, next_extras, counted);
            continue;
          end

          surplus_visit(slot, !finishing && !fresh, quantum,
                        open_start && finishing && slot == start, cut, passed);
          if (cut) return;
          if (!passed) gather_next(slot, next_weight_sum, next_count, next_extras, counted);
          if (room == 0) begin
            unfinished = (slot != num_tcont - 1);
            return;
          end
        end
        if (!finishing) fresh = 1;
        unfinished = 0;
        weight_sum = next_weight_sum;
        slot_count = next_count;
        pending_extras = next_extras;
      end
    endfunction

    function void surplus_visit(int slot, bit probes, int quantum, bit open_turn, output bit cut,
                                output bit passed);
      model_tcont_conf_t conf = live_tcont[slot];
      int min_grant = live_param.min_grant;
      int granted = slot_state[slot].grant;
      int demand = slot_state[slot].demand;
      int max_words = conf.max_words;
      int allowance;
      cut = 0;
      passed = 0;

      if (!eligible(slot)) begin
        slot_state[slot].deficit = 0;
        return;
      end

      // Probe. Under the hold it is not made when it would leave less than the reserve.
      if (probes && conf.source == SourceMonitor && demand == 0 && max_words > 0 &&
          !slot_state[slot].allocated && slot_state[slot].poll_age >= live_param.poll_interval)
      begin
        int words = min2(min_grant, max_words);
        int extras = extras_of(slot);
        if (words + extras > room) return;
        if (spends_reserve(slot, words, extras)) begin
          latest_reserve_passed++;
          return;
        end
        allocate(slot, words, extras, 0);
        slot_state[slot].probe = words;
        return;
      end

      // The slot cut last time already had this round's quantum added
      allowance = open_turn ? slot_state[slot].deficit :
          allowance_of(slot_state[slot].deficit, conf.weight, quantum);

      // Weighted grant
      if (open_for_surplus(slot)) begin
        int candidate = raised_candidate(slot, allowance);
        int extras = extras_of(slot);
        bit fits = (candidate + extras <= room);
        int words = fits ? candidate : room - extras;
        bit whole_room = takes_room(slot, room);

        // Held below the minimum grant, across frames too
        if (!passes_min_grant(slot, candidate)) begin
          slot_state[slot].deficit = allowance;
          return;
        end

        // No record of the slot fits in what is left: passed by, and the round goes on
        if (!fits && (room < extras || granted + words < min_grant)) begin
          slot_state[slot].deficit = allowance;
          passed = 1;
          return;
        end

        // Cut down to keep the reserve, or passed by when what is left fails the test
        if (spends_reserve(slot, words, extras)) begin
          words = room - extras - reserve_words;
          fits  = 1;
          if (!passes_min_grant(slot, words)) begin
            slot_state[slot].deficit = allowance;
            passed = 1;
            latest_reserve_passed++;
            return;
          end
          latest_reserve_cut++;
        end

        if (fits) begin
          resume = (slot + 1) % num_tcont;
        end else begin
          resume = slot;
          turn_open = 1;
          cut = 1;
        end
        allocate(slot, words, extras, 0);
        slot_state[slot].surplus += words;
        if (reserve_hold && whole_room) begin
          reserve_hold = 0;
          latest_hold_ended = 1;
        end

        // Whole remaining maximum with demand left keeps one pass's excess or what it was owed
        // when the rounds began. Whole demand at G or more keeps only a debt, and below G up to
        // one more such grant.
        if (words == max_words - granted && demand - granted > words)
          slot_state[slot].deficit = kept_at_maximum(slot, allowance - FractionScale * words);
        else if (words == demand - granted && granted + words >= min_grant)
          slot_state[slot].deficit = min2(allowance - FractionScale * words, 0);
        else if (words == demand - granted)
          slot_state[slot].deficit = min2(allowance - FractionScale * words, FractionScale * words);
        else slot_state[slot].deficit = allowance - FractionScale * words;
      end else if (conf.weight == 0) begin
        slot_state[slot].deficit = 0;
      end else if (max_words <= granted && demand > granted) begin
        // Stopped at its maximum with demand left
        slot_state[slot].deficit = kept_at_maximum(slot, allowance);
      end
    endfunction

    // Packing

    function void pack();
      int cursor = quiet_prefix_words;
      int fallback_cursor = quiet_prefix_words;
      int onu_slots[][$];
      normal_map.delete();
      fallback_map.delete();

      // Burst lists, T-CONT allocated last first
      onu_slots = new[num_onu];
      for (int index = first_allocations.size() - 1; index >= 0; index--) begin
        int slot = first_allocations[index];
        onu_slots[live_tcont[slot].onu].push_back(slot);
      end

      for (int onu = 0; onu < num_onu; onu++) begin
        int profile = live_onu[onu].profile;
        int preamble = live_overhead[profile] + (onu_ploam[onu] ? PloamOverheadWords : 0);
        bit first;

        // Normal map
        if (onu_slots[onu].size() > 0) begin
          int start = cursor + preamble;
          first = 1;
          for (int index = 0; index < onu_slots[onu].size(); index++) begin
            int slot = onu_slots[onu][index];
            bit report = (live_tcont[slot].source == SourceReport);
            model_rec_t record;
            record.alloc_id = live_tcont[slot].alloc_id;
            record.start = start;
            record.grant = slot_state[slot].grant + int'(report);
            record.dbru = report;
            record.ploam = first && onu_ploam[onu];
            record.profile = profile;
            normal_map.push_back(record);
            start += record.grant;
            first = 0;
          end
          cursor = start;
        end

        // Fallback map, fixed-sweep parts only
        if (onu_open_fixed[onu]) begin
          int start = fallback_cursor + preamble;
          first = 1;
          for (int index = 0; index < onu_slots[onu].size(); index++) begin
            int slot = onu_slots[onu][index];
            bit report = (live_tcont[slot].source == SourceReport);
            model_rec_t record;
            if (!slot_state[slot].allocated_fixed) continue;
            record.alloc_id = live_tcont[slot].alloc_id;
            record.start = start;
            record.grant = slot_state[slot].grant_fixed + int'(report);
            record.dbru = report;
            record.ploam = first && onu_ploam[onu];
            record.profile = profile;
            fallback_map.push_back(record);
            start += record.grant;
            first = 0;
          end
          fallback_cursor = start;
        end
      end
    endfunction

    // Registers and resynchronization

    function int counter(int idx);
      return counters[idx];
    endfunction

    // How far beyond counter(idx) the block's count may lie. After a pass
    // abandoned in its sweeps the room of later passes is not known, so
    // neither is SHORTFALL.
    function int counter_slack(int idx);
      if (abandoned && idx == CntShortfall) return CounterLimit;
      return slack[idx];
    endfunction

    function void clear_counter(int idx);
      counters[idx] = 0;
    endfunction

    function int quantum();
      return latest_quantum;
    endfunction

    // Carried level L, as LEVEL shows it
    function int carried_level();
      return level;
    endfunction

    // The sums that the latest assured sweep gathered for the first fresh round
    function void level_sums(output int room_left, output int weights, output int extras,
                             output longint deficits, output longint words, output int short_weight,
                             output int level_extra_words);
      room_left = room_assured;
      weights = weight_sum_assured;
      extras = extras_assured;
      deficits = deficit_sum;
      words = level_words;
      short_weight = level_weight;
      level_extra_words = level_extras;
    endfunction

    // Whether the latest pass began by finishing a round left unfinished before it
    function bit finishing_round();
      return latest_finishing;
    endfunction

    // Quantum of fresh round `round` (from 1) of the latest pass, 0 for one that did not run
    function int fresh_quantum(int round);
      int index = round - 1 + int'(latest_finishing);
      if (round < 1 || index >= latest_quanta.size()) return 0;
      return latest_quanta[index];
    endfunction

    function bit round_unfinished();
      return unfinished;
    endfunction

    function int unfinished_round_quantum();
      return unfinished_quantum;
    endfunction

    function void set_unfinished(bit value);
      unfinished = value;
    endfunction

    // Surplus state read back after a pass that the deadline may have cut. An unfinished round
    // keeps the quantum it started with, which no register shows. LEVEL holds the sum of the
    // quanta of the rounds that started, so the last of them is the one whose running sum meets
    // it. When that leaves more than one quantum, the next rounds cannot be predicted, and later
    // maps are held to the invariants only.
    function void resync_surplus(int pointer, bit open, bit unfinished_now, int level_now);
      int candidates[$];
      longint started = 0;
      if (level_now == level_before && fixed_unfinished)
        candidates.push_back(fixed_unfinished_quantum);
      foreach (latest_quanta[index]) begin
        started = (index == 0) ? latest_quanta[0] :
            saturate_fraction(started + latest_quanta[index]);
        if (started == level_now) candidates.push_back(latest_quanta[index]);
      end
      candidates = candidates.unique();
      resume = pointer % num_tcont;
      turn_open = open;
      unfinished = unfinished_now;
      level = level_now;
      if (!unfinished_now) return;
      if (candidates.size() == 1) unfinished_quantum = candidates[0];
      else abandoned = 1;
    endfunction

    // Quantum of round `round` (from 1) of the latest pass, a finishing round included, 0 for a
    // round that did not run
    function int round_quantum(int round);
      if (round < 1 || round > latest_quanta.size()) return 0;
      return latest_quanta[round-1];
    endfunction

    // Largest quantum of any round of the latest pass, 0 if no round ran
    function int largest_quantum();
      int largest = 0;
      foreach (latest_quanta[index]) largest = max2(largest, latest_quanta[index]);
      return largest;
    endfunction

    function int resume_pointer();
      return resume;
    endfunction

    // Resume pointer at the start of the latest pass's surplus rounds, where a finishing round
    // began
    function int start_pointer();
      return latest_start;
    endfunction

    // Whether the latest pass's surplus rounds began holding the reserve, whether a grant that
    // left an absorber with its burst open ended the hold, how many visits it passed by to keep the
    // reserve and how many grants it cut down
    function bit reserve_held();
      return latest_hold;
    endfunction

    function bit reserve_hold_ended();
      return latest_hold_ended;
    endfunction

    function int reserve_passed_count();
      return latest_reserve_passed;
    endfunction

    function int reserve_cut_count();
      return latest_reserve_cut;
    endfunction

    function int reserve();
      return reserve_words;
    endfunction

    // T-CONTs that the latest pass left open for surplus with a record below the minimum grant
    function int held_count();
      int held = 0;
      for (int slot = 0; slot < num_tcont; slot++) begin
        if (open_for_surplus(slot) && slot_state[slot].grant < live_param.min_grant) held++;
      end
      return held;
    endfunction

    function int deficit_of(int alloc_id);
      if (!live_holds(alloc_id)) return 0;
      return slot_state[slot_of(alloc_id)].deficit;
    endfunction

    function int report_age_of(int alloc_id);
      if (!live_holds(alloc_id)) return 0;
      return slot_state[slot_of(alloc_id)].report_age;
    endfunction

    function void set_deficit(int alloc_id, int deficit);
      slot_state[slot_of(alloc_id)].deficit = deficit;
    endfunction

    function void set_resume(int slot);
      resume = slot % num_tcont;
    endfunction

    function void set_turn_open(bit open);
      turn_open = open;
    endfunction

    function bit resume_turn_open();
      return turn_open;
    endfunction

    function int live_min_grant();
      return live_param.min_grant;
    endfunction

    function int live_poll_interval();
      return live_param.poll_interval;
    endfunction

    function int live_deadline();
      return live_param.deadline;
    endfunction

    function int deadline_of_pass();
      return pass_deadline;
    endfunction

    function int live_profile_overhead(int profile);
      return live_overhead[profile];
    endfunction

    // Facts of the latest map

    function int quiet_prefix();
      return quiet_prefix_words;
    endfunction

    function int demand_for_invariant(int alloc_id);
      int slot = slot_of(alloc_id);
      if (!live_holds(alloc_id)) return 0;
      return max2(
          max2(slot_state[slot].fixed_words, slot_state[slot].demand), slot_state[slot].probe
      );
    endfunction

    function int max_words(int alloc_id);
      if (!live_holds(alloc_id)) return 0;
      return live_tcont[slot_of(alloc_id)].max_words;
    endfunction

    function bit shortfall();
      return pass_shortfall;
    endfunction

    function int surplus_words(int alloc_id);
      if (!live_holds(alloc_id)) return 0;
      return slot_state[slot_of(alloc_id)].surplus;
    endfunction

    function int probe_words(int alloc_id);
      if (!live_holds(alloc_id)) return 0;
      return slot_state[slot_of(alloc_id)].probe;
    endfunction

    function int granted_words(int alloc_id);
      if (!live_holds(alloc_id)) return 0;
      return slot_state[slot_of(alloc_id)].grant;
    endfunction

    function int guaranteed_words(int alloc_id);
      if (!live_holds(alloc_id)) return 0;
      return slot_state[slot_of(alloc_id)].guaranteed;
    endfunction

    // Every T-CONT eligible in the latest pass
    function void map_facts(output model_fact_t facts[int]);
      facts.delete();
      for (int slot = 0; slot < num_tcont; slot++) begin
        model_tcont_conf_t conf = live_tcont[slot];
        model_fact_t fact;
        if (!eligible(slot)) continue;
        fact.alloc_id = conf.alloc_id;
        fact.onu = conf.onu;
        fact.report = (conf.source == SourceReport);
        fact.demand = demand_for_invariant(conf.alloc_id);
        fact.max_words = conf.max_words;
        fact.guaranteed = slot_state[slot].guaranteed;
        facts[conf.alloc_id] = fact;
      end
    endfunction

    function void overheads(output int words[]);
      words = new[num_profile];
      foreach (words[profile]) words[profile] = live_overhead[profile];
    endfunction

  endclass

endpackage
