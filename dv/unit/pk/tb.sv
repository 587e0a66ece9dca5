// Packer, quiet windows and emitter against a reference packing, with random lists and stalls

module tb;
  import olv_pkg::*;

  localparam olv_config_t Config = '{
      num_tcont: 32,
      num_onu: 8,
      frame_words: 512,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: 8,
      max_rounds: 4,
      build: BuildSr
  };
  localparam int unsigned Slots = Config.num_tcont;
  localparam int unsigned Onus = Config.num_onu;
  localparam int unsigned FrameWords = Config.frame_words;
  localparam int unsigned QuietDepth = Config.quiet_depth;
  localparam int unsigned Frames = 800;
  localparam int unsigned FirstFrame = 65200;
  localparam int unsigned MaxErrors = 20;

  // Cycles from the pack phase start to map_done beyond two a record, with no stall
  localparam int unsigned PackLatency = 9;

  typedef enum int unsigned {
    SeqIdle,
    SeqSweep,
    SeqPack,
    SeqWaitFallback,
    SeqFallback,
    SeqDone
  } seq_e;

  typedef struct {
    longint unsigned target;
    int unsigned     words;
  } window_t;

  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
    tc_entry_t        data;
  } tc_flight_t;

  typedef struct packed {
    logic       valid;
    onu_entry_t data;
  } onu_flight_t;

  logic                                       clk;
  logic                                       rst_n;

  // Sequencer side
  phase_e                                     phase;
  logic                                       phase_start;
  logic                                       abandon;
  logic                                       strobe;
  logic                                       intake_en;
  logic          [     FrameW-1:0]            frame;
  logic          [     CycleW-1:0]            cycle;
  logic          [     CycleW-1:0]            frame_cycle;
  logic          [     CycleW-1:0]            pass_deadline;
  sched_t                                     sched;
  logic          [       Onus-1:0]            open_vec;
  logic          [       Onus-1:0]            fixed_open_vec;
  logic          [MaxProfiles-1:0][WordW-1:0] overhead;

  // SRAM ports
  logic                                       tc_valid;
  tc_req_t                                    tc_req;
  logic                                       tc_gnt;
  logic                                       tc_rvalid;
  tc_entry_t                                  tc_rdata;
  logic                                       onu_valid;
  onu_req_t                                   onu_req;
  logic                                       onu_gnt;
  logic                                       onu_rvalid;
  onu_entry_t                                 onu_rdata;
  logic          [       OnuW-1:0]            ploam_onu;
  logic                                       ploam_charged;
  logic                                       ploam_charged_fixed;

  // Quiet windows
  logic                                       qw_valid;
  logic                                       qw_ready;
  quiet_req_t                                 qw_req;
  logic                                       qw_rsp_valid;
  quiet_status_e                              qw_rsp_status;
  logic                                       apb_qw_valid;
  quiet_req_t                                 apb_qw_req;
  logic                                       apb_qw_done;
  quiet_status_e                              apb_qw_status;
  logic          [      WordW-1:0]            prefix;

  // Records
  logic                                       pk_valid;
  logic                                       pk_ready;
  record_t                                    pk_rec;
  logic                                       pack_done;
  logic                                       rec_valid;
  logic                                       rec_ready;
  record_t                                    rec;
  logic                                       map_done;
  map_status_e                                map_status;
  logic          [     CountW-1:0]            map_count;
  logic                                       map_abort;
  logic                                       deadline_hit;
  logic                                       map_complete;
  logic          [     CycleW-1:0]            done_cycle;
  events_t                                    events_pk;
  events_t                                    events_emit;

  olv_pk #(
      .Config(Config)
  ) u_pk (
      .clk                (clk),
      .rst_n              (rst_n),
      .phase              (phase),
      .phase_start        (phase_start),
      .abandon            (abandon),
      .strobe             (strobe),
      .frame              (frame),
      .intake_en          (intake_en),
      .open_vec           (open_vec),
      .fixed_open_vec     (fixed_open_vec),
      .tc_valid           (tc_valid),
      .tc_req             (tc_req),
      .tc_gnt             (tc_gnt),
      .tc_rvalid          (tc_rvalid),
      .tc_rdata           (tc_rdata),
      .onu_valid          (onu_valid),
      .onu_req            (onu_req),
      .onu_gnt            (onu_gnt),
      .onu_rvalid         (onu_rvalid),
      .onu_rdata          (onu_rdata),
      .overhead           (overhead),
      .ploam_onu          (ploam_onu),
      .ploam_charged      (ploam_charged),
      .ploam_charged_fixed(ploam_charged_fixed),
      .qw_valid           (qw_valid),
      .qw_ready           (qw_ready),
      .qw_req             (qw_req),
      .qw_rsp_valid       (qw_rsp_valid),
      .qw_rsp_status      (qw_rsp_status),
      .apb_qw_valid       (apb_qw_valid),
      .apb_qw_req         (apb_qw_req),
      .apb_qw_done        (apb_qw_done),
      .apb_qw_status      (apb_qw_status),
      .prefix             (prefix),
      .rec_valid          (pk_valid),
      .rec_ready          (pk_ready),
      .rec                (pk_rec),
      .pack_done          (pack_done),
      .events             (events_pk)
  );

  olv_emit #(
      .Config(Config)
  ) u_emit (
      .clk         (clk),
      .rst_n       (rst_n),
      .phase       (phase),
      .phase_start (phase_start),
      .abandon     (abandon),
      .strobe      (strobe),
      .cycle       (frame_cycle),
      .sched       (sched),
      .in_valid    (pk_valid),
      .in_ready    (pk_ready),
      .in_rec      (pk_rec),
      .pack_done   (pack_done),
      .rec_valid   (rec_valid),
      .rec_ready   (rec_ready),
      .rec         (rec),
      .map_done    (map_done),
      .map_status  (map_status),
      .map_count   (map_count),
      .map_abort   (map_abort),
      .deadline_hit(deadline_hit),
      .map_complete(map_complete),
      .done_cycle  (done_cycle),
      .events      (events_emit)
  );

  // The sequencer raises strobe one cycle after the framer's strobe, so the frame cycle that the
  // block sees runs one ahead of ours and is 0 in the cycle before strobe
  assign frame_cycle = (cycle == CycleW'(FrameWords - 1)) ? '0 : cycle + 1'b1;

  int unsigned errors;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d frame %0d: %s", cycle, frame, message);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // List memory
  logic        [  AllocW-1:0] tc_alloc_id      [Slots];
  src_e                       tc_src           [Slots];
  logic        [   WordW-1:0] tc_grant         [Slots];
  logic        [   WordW-1:0] tc_grant_fixed   [Slots];
  logic        [   SlotW-1:0] tc_next          [Slots];
  logic        [   SlotW-1:0] onu_head         [ Onus];
  logic        [   SlotW-1:0] onu_fixed_head   [ Onus];
  logic        [ProfileW-1:0] onu_profile      [ Onus];
  logic                       onu_charged      [ Onus];
  logic                       onu_charged_fixed[ Onus];

  // Reference lists, in walk order
  int unsigned                list_slot        [ Onus] [Slots];
  int unsigned                list_len         [ Onus];
  int unsigned                fixed_len        [ Onus];
  logic                       in_walk          [Slots];
  logic                       in_fixed_walk    [Slots];

  function automatic tc_entry_t tc_entry(input int unsigned slot);
    tc_entry_t entry;
    entry = '0;
    entry.live.valid = 1'b1;
    entry.live.alloc_id = tc_alloc_id[slot];
    entry.live.src = tc_src[slot];
    entry.state.grant = tc_grant[slot];
    entry.state.grant_fixed = tc_grant_fixed[slot];
    entry.state.next = tc_next[slot];
    entry.state.alloc = 1'b1;
    return entry;
  endfunction

  function automatic tc_entry_t tc_noise();
    tc_entry_t entry;
    entry = '0;
    entry.live.alloc_id = AllocW'($urandom);
    entry.live.src = src_e'($urandom_range(2));
    entry.state.grant = WordW'($urandom);
    entry.state.grant_fixed = WordW'($urandom);
    entry.state.next = SlotW'($urandom);
    return entry;
  endfunction

  function automatic onu_entry_t onu_noise();
    onu_entry_t entry;
    entry.list.head = SlotW'($urandom);
    entry.list.fixed_head = SlotW'($urandom);
    entry.live = onu_conf_t'($urandom_range(7));
    entry.shadow = onu_conf_t'($urandom_range(7));
    return entry;
  endfunction

  function automatic onu_entry_t onu_entry(input int unsigned onu);
    onu_entry_t entry;
    entry = '0;
    entry.live.active = 1'b1;
    entry.live.profile = onu_profile[onu];
    entry.list.head = onu_head[onu];
    entry.list.fixed_head = onu_fixed_head[onu];
    return entry;
  endfunction

  // Behavioural SRAMs: grants drop at random, read data is noise outside its valid cycle
  int unsigned                   gnt_pct;
  int unsigned                   onu_gnt_pct;
  int unsigned                   ready_pct;
  logic                          tc_allow;
  logic                          onu_allow;
  tc_flight_t  [ReadLatency-1:0] tc_flight;
  onu_flight_t [ReadLatency-1:0] onu_flight;
  int unsigned                   tc_reads;
  int unsigned                   onu_reads;

  assign tc_gnt = tc_valid && tc_allow;
  assign onu_gnt = onu_valid && onu_allow;
  assign tc_rvalid = tc_flight[ReadLatency-1].valid;
  assign onu_rvalid = onu_flight[ReadLatency-1].valid;
  assign ploam_charged = onu_charged[ploam_onu[$clog2(Onus)-1:0]];
  assign ploam_charged_fixed = onu_charged_fixed[ploam_onu[$clog2(Onus)-1:0]];

  always_ff @(posedge clk) begin
    tc_allow <= ($urandom_range(99) < gnt_pct);
    onu_allow <= ($urandom_range(99) < onu_gnt_pct);
    rec_ready <= ($urandom_range(99) < ready_pct);
    tc_flight[0] <= '{
        valid: tc_gnt,
        slot: tc_req.slot,
        data: tc_gnt ? tc_entry(tc_req.slot) : '0
    };
    onu_flight[0] <= '{valid: onu_gnt, data: onu_gnt ? onu_entry(onu_req.onu) : '0};
    for (int stage = 1; stage < ReadLatency; stage++) begin
      tc_flight[stage]  <= tc_flight[stage-1];
      onu_flight[stage] <= onu_flight[stage-1];
    end
    tc_rdata  <= tc_flight[ReadLatency-2].valid ? tc_flight[ReadLatency-2].data : tc_noise();
    onu_rdata <= onu_flight[ReadLatency-2].valid ? onu_flight[ReadLatency-2].data : onu_noise();
  end

  // Quiet-window reference
  window_t         windows          [$];
  longint unsigned frame_count;
  int unsigned     expected_rejects;
  int unsigned     seen_rejects;
  int unsigned     quiet_accepted;
  int unsigned     quiet_status_seen[4];

  function automatic int unsigned window_part(input window_t window, input longint unsigned map);
    longint unsigned covered;
    if (map < window.target) begin
      return 0;
    end
    covered = (map - window.target) * FrameWords;
    if (covered >= window.words) begin
      return 0;
    end
    return (window.words - covered > FrameWords) ? FrameWords : int'(window.words - covered);
  endfunction

  function automatic longint unsigned window_last(input window_t window);
    return window.target + (window.words + FrameWords - 1) / FrameWords - 1;
  endfunction

  function automatic int unsigned ref_prefix(input longint unsigned map);
    int unsigned best;
    best = 0;
    foreach (windows[index]) begin
      if (window_part(windows[index], map) > best) begin
        best = window_part(windows[index], map);
      end
    end
    return best;
  endfunction

  function automatic quiet_status_e ref_request(input quiet_req_t req);
    quiet_status_e status;
    if (req.offset < 2) begin
      status = QuietTooLate;
    end else if (req.words == 0) begin
      status = QuietMalformed;
    end else if (windows.size() >= QuietDepth) begin
      status = QuietFull;
    end else begin
      status = QuietAccepted;
      windows.push_back('{target: frame_count + req.offset, words: req.words});
      quiet_accepted++;
    end
    if (status != QuietAccepted) begin
      expected_rejects++;
    end
    quiet_status_seen[status]++;
    return status;
  endfunction

  function automatic quiet_req_t random_quiet();
    quiet_req_t  req;
    int unsigned pick;
    req.offset = 4'($urandom_range(15));
    pick = $urandom_range(99);
    if (pick < 8) begin
      req.words = '0;
    end else if (pick < 40) begin
      req.words = WordW'($urandom_range(1, FrameWords / 4));
    end else if (pick < 60) begin
      req.words = WordW'($urandom_range(FrameWords - 40, FrameWords + 40));
    end else if (pick < 80) begin
      // Crosses the frame edge and leaves the next frame less than a burst's overhead
      req.words = WordW'(2 * FrameWords - $urandom_range(0, 30));
    end else if (pick < 95) begin
      req.words = WordW'($urandom_range(FrameWords + 1, 2 * FrameWords));
    end else begin
      req.words = WordW'($urandom_range(2 * FrameWords, 4 * FrameWords));
    end
    return req;
  endfunction

  // Random grant set of one map, fitting the room left by the quiet prefix
  function automatic void build_lists(input int unsigned room_total);
    int unsigned room;
    int unsigned owner[Slots];
    int unsigned onu_order[Onus];
    int unsigned slot_order[Slots];
    int unsigned open_pct;
    int unsigned grant_max;
    room = room_total;
    open_pct = $urandom_range(20, 100);
    grant_max = (4 << $urandom_range(0, 6));
    open_vec = '0;
    fixed_open_vec = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      owner[slot] = $urandom_range(Onus - 1);
      slot_order[slot] = slot;
      in_walk[slot] = 1'b0;
      in_fixed_walk[slot] = 1'b0;
      tc_alloc_id[slot] = AllocW'(($urandom_range(511) * Slots) + slot);
      tc_src[slot] = src_e'($urandom_range(2));
      tc_grant[slot] = WordW'($urandom);
      tc_grant_fixed[slot] = WordW'($urandom);
      tc_next[slot] = SlotW'($urandom);
    end
    for (int onu = 0; onu < Onus; onu++) begin
      onu_order[onu] = onu;
      list_len[onu] = 0;
      fixed_len[onu] = 0;
      onu_head[onu] = SlotW'($urandom);
      onu_fixed_head[onu] = SlotW'($urandom);
      onu_profile[onu] = ProfileW'($urandom_range(3));
      onu_charged[onu] = 1'b0;
      onu_charged_fixed[onu] = 1'b0;
    end
    for (int index = Onus - 1; index > 0; index--) begin
      int unsigned other;
      int unsigned swap;
      other = $urandom_range(index);
      swap = onu_order[index];
      onu_order[index] = onu_order[other];
      onu_order[other] = swap;
    end
    for (int index = Slots - 1; index > 0; index--) begin
      int unsigned other;
      int unsigned swap;
      other = $urandom_range(index);
      swap = slot_order[index];
      slot_order[index] = slot_order[other];
      slot_order[other] = swap;
    end
    foreach (onu_order[position]) begin
      int unsigned onu;
      int unsigned lead;
      int unsigned avail;
      onu = onu_order[position];
      if ($urandom_range(99) >= open_pct) begin
        continue;
      end
      onu_charged[onu] = ($urandom_range(99) < 30);
      lead = overhead[onu_profile[onu]] + (onu_charged[onu] ? PloamWords : 0);
      if (room < lead + 1) begin
        onu_charged[onu] = 1'b0;
        continue;
      end
      avail = room - lead;
      foreach (slot_order[index]) begin
        int unsigned slot;
        int unsigned dbru;
        int unsigned grant;
        int unsigned top;
        slot = slot_order[index];
        if (owner[slot] != onu || $urandom_range(99) < 30 || avail == 0) begin
          continue;
        end
        dbru = (tc_src[slot] == SrcReport);
        top  = (grant_max < avail - dbru) ? grant_max : avail - dbru;
        if (dbru == 1) begin
          grant = $urandom_range(top);
        end else if (top == 0) begin
          continue;
        end else begin
          grant = $urandom_range(1, top);
        end
        avail -= grant + dbru;
        tc_grant[slot] = WordW'(grant);
        list_slot[onu][list_len[onu]] = slot;
        list_len[onu]++;
      end
      if (list_len[onu] == 0) begin
        onu_charged[onu] = 1'b0;
        continue;
      end
      room = avail;
      open_vec[onu] = 1'b1;
      fixed_len[onu] = $urandom_range(list_len[onu]);
      for (int index = 0; index < list_len[onu]; index++) begin
        int unsigned slot;
        slot = list_slot[onu][index];
        in_walk[slot] = 1'b1;
        tc_next[slot] = SlotW'((index == list_len[onu] - 1) ? slot : list_slot[onu][index+1]);
        if (index >= list_len[onu] - fixed_len[onu]) begin
          in_fixed_walk[slot] = 1'b1;
          tc_grant_fixed[slot] = (tc_src[slot] == SrcReport) ?
              WordW'($urandom_range(tc_grant[slot])) : WordW'($urandom_range(1, tc_grant[slot]));
        end
      end
      onu_head[onu] = SlotW'(list_slot[onu][0]);
      if (fixed_len[onu] != 0) begin
        fixed_open_vec[onu] = 1'b1;
        onu_fixed_head[onu] = SlotW'(list_slot[onu][list_len[onu]-fixed_len[onu]]);
        // Charged in the fixed sweep is kept apart from charged at all, to tell the two inputs apart
        onu_charged_fixed[onu] = onu_charged[onu] && ($urandom_range(99) < 80);
      end
    end
  endfunction

  function automatic int unsigned list_records();
    int unsigned records;
    records = 0;
    for (int onu = 0; onu < Onus; onu++) begin
      records += open_vec[onu] ? list_len[onu] : 0;
    end
    return records;
  endfunction

  // Reference packing
  record_t     expected       [$];
  int unsigned expected_index;

  function automatic void build_expected(input logic fallback, input int unsigned start_prefix);
    int unsigned cursor;
    expected.delete();
    expected_index = 0;
    cursor = start_prefix;
    for (int onu = 0; onu < Onus; onu++) begin
      int unsigned first;
      logic        charged;
      if (!(fallback ? fixed_open_vec[onu] : open_vec[onu])) begin
        continue;
      end
      first   = fallback ? list_len[onu] - fixed_len[onu] : 0;
      charged = fallback ? onu_charged_fixed[onu] : onu_charged[onu];
      cursor += overhead[onu_profile[onu]] + (charged ? PloamWords : 0);
      for (int index = first; index < list_len[onu]; index++) begin
        int unsigned slot;
        record_t     record;
        slot = list_slot[onu][index];
        record.alloc_id = tc_alloc_id[slot];
        record.start = WordW'(cursor);
        record.dbru = (tc_src[slot] == SrcReport);
        record.grant = (fallback ? tc_grant_fixed[slot] : tc_grant[slot]) + WordW'(record.dbru);
        record.ploam = charged && (index == first);
        record.profile = onu_profile[onu];
        cursor += record.grant;
        expected.push_back(record);
      end
    end
    if (cursor > FrameWords) begin
      fail($sformatf("generated map ends at %0d", cursor));
    end
  endfunction

  // Frame plan
  seq_e        seq;
  int unsigned pack_at;
  int unsigned fallback_delay;
  int unsigned fallback_count;
  logic        late_abandon;
  logic        fallback_allowed;
  int unsigned map_prefix;
  logic        map_open;
  logic        collecting;
  logic        collect_fallback;
  logic        abort_due;
  logic        reset_abort_due;
  logic        lost_due;
  logic        deadline_due;
  logic        fallback_done_due;
  int unsigned pack_cycle;
  logic        no_stall;
  int unsigned maps_normal;
  int unsigned maps_fallback;
  int unsigned maps_aborted;
  int unsigned maps_lost;
  int unsigned deadline_count;
  int unsigned records_checked;
  int unsigned empty_maps;
  int unsigned tight_maps;
  int unsigned frames_run;
  int unsigned near_strobe;
  int unsigned late_done_count;
  int unsigned short_deadlines;
  int unsigned moved_deadlines;
  int unsigned worst_latency;
  logic        apb_busy;
  logic        apb_due;
  quiet_req_t  apb_held_req;
  logic        port_rsp_due;
  quiet_req_t  port_held_req;

  function automatic void plan_frame();
    int unsigned pick;
    int unsigned records;
    pick = $urandom_range(99);
    ready_pct = (pick < 40) ? 100 : $urandom_range(20, 100);
    pick = $urandom_range(99);
    gnt_pct = (pick < 50) ? 100 : $urandom_range(50, 100);
    onu_gnt_pct = (pick < 50) ? 100 : $urandom_range(60, 100);
    no_stall = (ready_pct == 100) && (gnt_pct == 100) && (onu_gnt_pct == 100);
    for (int profile = 0; profile < MaxProfiles; profile++) begin
      overhead[profile] = WordW'(($urandom_range(99) < 20) ? 0 : $urandom_range(1, 40));
    end
    fallback_allowed = ($urandom_range(99) < 85);
    fallback_delay = $urandom_range(2);
    records = Slots;
    pick = $urandom_range(99);
    if (pick < 60) begin
      // Ordinary pass
      pack_at = $urandom_range(4, 60);
      sched.deadline = CycleW'(FrameWords - 4);
    end else if (pick < 75) begin
      // Deadline in the middle of the walk
      pack_at = $urandom_range(4, 60);
      sched.deadline = CycleW'(pack_at + $urandom_range(1, 2 * records + 12));
    end else if (pick < 82) begin
      // Deadline before the pack phase, down to the sequencer's strobe cycle
      pack_at = $urandom_range(20, 60);
      sched.deadline =
          CycleW'(($urandom_range(1) == 0) ? $urandom_range(1, 3) : $urandom_range(4, pack_at - 1));
    end else if (pick < 88) begin
      // Map completing within a few cycles of the strobe; placed once the lists are known
      pack_at = 0;
      sched.deadline = CycleW'(FrameWords + 100);
      ready_pct = 100;
      gnt_pct = 100;
      onu_gnt_pct = 100;
      no_stall = 1'b1;
    end else if (pick < 93) begin
      // Strobe in the middle of the walk
      pack_at = FrameWords - $urandom_range(2, 2 * records + 12);
      sched.deadline = CycleW'(FrameWords + 100);
    end else begin
      // Fallback map cut by the strobe
      sched.deadline = CycleW'(FrameWords - $urandom_range(4, 2 * records + 12));
      pack_at = sched.deadline - 2;
    end
    sched.min_grant = '0;
    sched.poll_interval = '0;
  endfunction

  // Sequencer, drivers and checks; everything below samples the cycle that just ended
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_open <= 1'b0;
      collecting <= 1'b0;
      collect_fallback <= 1'b0;
      abort_due <= 1'b0;
      reset_abort_due <= 1'b1;
      lost_due <= 1'b0;
      deadline_due <= 1'b0;
      fallback_done_due <= 1'b0;
      port_rsp_due <= 1'b0;
      apb_due <= 1'b0;
      apb_busy <= 1'b0;
      fallback_count <= 0;
      late_abandon <= 1'b0;
      phase <= PhIdle;
      phase_start <= 1'b0;
      abandon <= 1'b0;
      strobe <= 1'b0;
      intake_en <= 1'b0;
      cycle <= CycleW'(FrameWords - 200);
      frame <= FrameW'(FirstFrame - 1);
      frame_count <= FirstFrame - 1;
      seq <= SeqIdle;
      qw_valid <= 1'b0;
      qw_req <= '0;
      apb_qw_valid <= 1'b0;
      apb_qw_req <= '0;
    end else begin
      logic          [CycleW-1:0] next_cycle;
      logic                       strobe_next;
      logic                       open_now;
      logic                       fallback_start;
      logic                       port_start;
      logic                       apb_start;
      logic                       at_edge;
      logic                       late_done;
      logic                       lost;
      quiet_status_e              port_status;
      quiet_status_e              apb_status;

      phase_start <= 1'b0;
      abandon <= late_abandon;
      late_abandon <= 1'b0;
      strobe <= 1'b0;
      apb_qw_valid <= 1'b0;
      open_now = map_open;

      // Quiet windows of the cycle that ended: the strobe ages first, then port, then register
      if (strobe) begin
        for (int index = int'(windows.size()) - 1; index >= 0; index--) begin
          if (window_last(windows[index]) <= frame_count) begin
            windows.delete(index);
          end
        end
      end
      // A request is checked in the cycle after its handshake, against that cycle's frame
      if (port_rsp_due) begin
        port_status = ref_request(port_held_req);
        if (!qw_rsp_valid || qw_rsp_status != port_status) begin
          fail($sformatf(
               "port quiet response %0d/%0d, expected %0d", qw_rsp_valid, qw_rsp_status, port_status
               ));
        end
      end else if (qw_rsp_valid) begin
        fail("port quiet response without a request");
      end
      if (apb_due) begin
        apb_status = ref_request(apb_held_req);
        if (!apb_qw_done || apb_qw_status != apb_status) begin
          fail($sformatf(
               "register quiet answer %0d/%0d, expected %0d", apb_qw_done, apb_qw_status, apb_status
               ));
        end
      end else if (apb_qw_done) begin
        fail("register quiet answer without a request");
      end
      port_rsp_due <= qw_valid && qw_ready;
      port_held_req <= qw_req;
      apb_due <= apb_qw_valid;
      apb_held_req <= apb_qw_req;
      apb_busy <= apb_qw_valid;
      seen_rejects += events_pk.quiet_reject;

      // Quiet drivers
      // Requests are made likelier just before the strobe, so that they are checked in the
      // strobe cycle, where windows are freed
      at_edge   = (cycle == CycleW'(FrameWords - 2));
      apb_start = !apb_busy && !apb_qw_valid && ($urandom_range(9999) < (at_edge ? 3000 : 6));
      if (!qw_valid || qw_ready) begin
        port_start = ($urandom_range(9999) < (at_edge ? 3000 : 10));
        qw_valid <= port_start;
        qw_req   <= random_quiet();
        // Now and then both sources in one cycle
        if (port_start && !apb_busy && !apb_qw_valid && $urandom_range(99) < 30) begin
          apb_start = 1'b1;
        end
      end
      if (apb_start) begin
        apb_qw_valid <= 1'b1;
        apb_qw_req   <= random_quiet();
      end
      intake_en <= (frame_count >= FirstFrame) && ($urandom_range(99) < 95);

      // Records
      if (rec_valid && rec_ready) begin
        if (!collecting) begin
          fail("record outside a map");
        end else if (expected_index >= expected.size()) begin
          fail("record beyond the reference map");
        end else if (rec != expected[expected_index]) begin
          fail($sformatf(
               "record %0d: id %0d start %0d grant %0d dbru %0d ploam %0d prof %0d, expected id %0d start %0d grant %0d dbru %0d ploam %0d prof %0d",
               expected_index,
               rec.alloc_id,
               rec.start,
               rec.grant,
               rec.dbru,
               rec.ploam,
               rec.profile,
               expected[expected_index].alloc_id,
               expected[expected_index].start,
               expected[expected_index].grant,
               expected[expected_index].dbru,
               expected[expected_index].ploam,
               expected[expected_index].profile
               ));
        end
        expected_index++;
        records_checked++;
      end

      // Reads stay on the lists of the walk
      if (tc_gnt && collecting) begin
        if (!(collect_fallback ? in_fixed_walk[tc_req.slot] : in_walk[tc_req.slot])) begin
          fail($sformatf("read of slot %0d outside the walk", tc_req.slot));
        end
        tc_reads++;
      end
      if (onu_gnt && collecting) begin
        if (!(collect_fallback ? fixed_open_vec[onu_req.onu] : open_vec[onu_req.onu])) begin
          fail($sformatf("read of idle ONU %0d", onu_req.onu));
        end
        onu_reads++;
      end

      // Map outcome; a map_done in the framer's strobe cycle comes too late and the map is lost
      late_done = map_done && (frame_cycle == '0);
      lost = (frame_cycle == '0) && map_open;
      if (map_complete != (map_done && !late_done) || (map_done && done_cycle != frame_cycle)) begin
        fail("map_complete or done_cycle out of step with map_done");
      end
      if (map_done && strobe) begin
        fail("map_done in the cycle of the sequencer's strobe");
      end
      if (late_done) begin
        late_done_count++;
      end
      if (map_done) begin
        if (!collecting) begin
          fail("map_done outside a map");
        end else begin
          if (expected_index != expected.size() || map_count != CountW'(expected.size())) begin
            fail($sformatf(
                 "map_done after %0d records, count %0d, expected %0d",
                 expected_index,
                 map_count,
                 expected.size()
                 ));
          end
          if (map_status != (collect_fallback ? MapFallback : MapNormal)) begin
            fail($sformatf("map status %0d", map_status));
          end
          if (tc_reads != expected.size()) begin
            fail($sformatf("%0d list reads for %0d records", tc_reads, expected.size()));
          end
          if (no_stall && !collect_fallback && cycle - pack_cycle - 2 * expected.size() > worst_latency) begin
            worst_latency = cycle - pack_cycle - 2 * expected.size();
          end
          if (no_stall && !collect_fallback && cycle - pack_cycle > 2 * expected.size() + PackLatency) begin
            fail($sformatf(
                 "walk of %0d records took %0d cycles", expected.size(), cycle - pack_cycle));
          end
          if (late_done) begin
          end else if (collect_fallback) begin
            maps_fallback++;
          end else begin
            maps_normal++;
          end
          if (expected.size() == 0) begin
            empty_maps++;
          end
        end
        collecting <= 1'b0;
        open_now = 1'b0;
      end
      if (fallback_done_due != events_emit.fallback) begin
        fail("fallback event out of step");
      end
      fallback_done_due <= map_done && !late_done && collect_fallback;

      // Deadline
      if (deadline_hit != ((frame_cycle == pass_deadline) && map_open && !map_done)) begin
        fail($sformatf("deadline_hit %0d unexpected", deadline_hit));
      end
      if (abort_due != map_abort) begin
        fail($sformatf("map_abort %0d, expected %0d", map_abort, abort_due));
      end
      if (deadline_due != events_emit.deadline_miss || lost_due != events_emit.map_lost) begin
        fail("deadline or lost event out of step");
      end
      // One abort follows every reset, a cycle after the first edge out of it
      abort_due <= deadline_hit || lost || reset_abort_due;
      reset_abort_due <= 1'b0;
      deadline_due <= deadline_hit;
      lost_due <= lost;
      if (lost) begin
        maps_lost++;
      end
      if (frame_cycle == '0) begin
        collecting <= 1'b0;
        open_now = 1'b0;
      end

      // Frame sequence
      next_cycle = (cycle == CycleW'(FrameWords - 1)) ? '0 : cycle + 1'b1;
      strobe_next = (next_cycle == '0);
      fallback_start = 1'b0;
      cycle <= next_cycle;

      if (deadline_hit) begin
        deadline_count++;
        if (frame_cycle < 4) begin
          short_deadlines++;
        end
        collecting <= 1'b0;
        open_now = 1'b0;
        // The walk may run on for a cycle after the abort, but never into its fallback map
        if (fallback_delay != 0 && $urandom_range(1) == 0) begin
          late_abandon <= 1'b1;
        end else begin
          abandon <= 1'b1;
        end
        if (fallback_allowed && cycle > 3) begin
          seq <= SeqWaitFallback;
          fallback_count <= fallback_delay;
          if (fallback_delay == 0) begin
            fallback_start = 1'b1;
          end
        end else begin
          seq   <= SeqDone;
          phase <= PhDone;
          maps_aborted++;
        end
      end else if (seq == SeqWaitFallback) begin
        if (fallback_count <= 1) begin
          fallback_start = 1'b1;
        end
        fallback_count <= fallback_count - 1;
      end else if (map_done) begin
        seq   <= SeqDone;
        phase <= PhDone;
      end

      if (strobe_next) begin
        frame <= frame + 1'b1;
        frame_count <= frame_count + 1;
        strobe <= 1'b1;
        // The walk is abandoned in the strobe cycle or in the one after
        if (seq != SeqIdle && seq != SeqDone) begin
          if ($urandom_range(1) == 0) begin
            abandon <= 1'b1;
          end else begin
            late_abandon <= 1'b1;
          end
        end
        phase <= PhIdle;
        if (frame_count + 1 >= FirstFrame) begin
          seq <= SeqSweep;
          frames_run++;
        end else begin
          seq <= SeqIdle;
        end
        // The map of the pass is open from the strobe, under the deadline live there
        plan_frame();
        pass_deadline = sched.deadline;
        open_now = 1'b1;
      end else if (fallback_start) begin
        phase <= PhFallback;
        phase_start <= 1'b1;
        seq <= SeqFallback;
        collecting <= 1'b1;
        collect_fallback <= 1'b1;
        open_now  = 1'b1;
        tc_reads  = 0;
        onu_reads = 0;
        build_expected(1'b1, map_prefix);
      end else if (seq == SeqSweep && !deadline_hit) begin
        if (next_cycle == CycleW'(1)) begin
          phase <= PhDrain;
          phase_start <= 1'b1;
          // The prefix of this map is in place from the cycle after the strobe
          map_prefix = ref_prefix(frame_count + 1);
          if (map_prefix + 41 > FrameWords) begin
            tight_maps++;
          end
        end else if (next_cycle == CycleW'(2)) begin
          phase <= PhFixed;
          phase_start <= 1'b1;
          // A commit phase may change the live deadline, which the pass must not follow
          if ($urandom_range(99) < 30) begin
            sched.deadline = CycleW'($urandom_range(1, FrameWords - 1));
            moved_deadlines++;
          end
          build_lists(FrameWords - map_prefix);
          if (pack_at == 0) begin
            // Done one cycle early, in the strobe cycle or one cycle late
            pack_at = FrameWords - ((list_records() == 0) ? 2 : 2 * list_records() + PackLatency);
            pack_at = pack_at + $urandom_range(2) - 1;
            near_strobe++;
          end
        end else if (next_cycle == CycleW'(3)) begin
          // The prefix is in place from the second cycle after the strobe
          if (32'(prefix) != map_prefix) begin
            fail($sformatf("prefix %0d, expected %0d", prefix, map_prefix));
          end
          phase <= PhSurplus;
          phase_start <= 1'b1;
        end else if (next_cycle == CycleW'(pack_at)) begin
          phase <= PhPack;
          phase_start <= 1'b1;
          seq <= SeqPack;
          collecting <= 1'b1;
          collect_fallback <= 1'b0;
          pack_cycle <= pack_at;
          tc_reads  = 0;
          onu_reads = 0;
          build_expected(1'b0, map_prefix);
        end
      end
      map_open <= open_now;
    end
  end

  initial begin
    errors = 0;
    near_strobe = 0;
    short_deadlines = 0;
    moved_deadlines = 0;
    late_done_count = 0;
    worst_latency = 0;
    gnt_pct = 100;
    onu_gnt_pct = 100;
    ready_pct = 100;

    expected_rejects = 0;
    seen_rejects = 0;
    sched = '0;
    overhead = '0;
    open_vec = '0;
    fixed_open_vec = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      tc_alloc_id[slot] = '0;
      tc_src[slot] = SrcFixed;
      tc_grant[slot] = '0;
      tc_grant_fixed[slot] = '0;
      tc_next[slot] = SlotW'(slot);
      in_walk[slot] = 1'b0;
      in_fixed_walk[slot] = 1'b0;
    end
    for (int onu = 0; onu < Onus; onu++) begin
      onu_head[onu] = '0;
      onu_fixed_head[onu] = '0;
      onu_profile[onu] = '0;
      onu_charged[onu] = 1'b0;
      onu_charged_fixed[onu] = 1'b0;
      list_len[onu] = 0;
      fixed_len[onu] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (frames_run == Frames);
    repeat (20) @(posedge clk);
    if (seen_rejects != expected_rejects) begin
      fail($sformatf("%0d quiet rejections counted, expected %0d", seen_rejects, expected_rejects));
    end
    $display(
        "pk_random: %0d frames, %0d normal and %0d fallback maps (%0d empty), %0d deadlines, %0d lost, %0d aborted without fallback, %0d records, %0d tight prefixes",
        frames_run, maps_normal, maps_fallback, empty_maps, deadline_count, maps_lost,
        maps_aborted, records_checked, tight_maps);
    $display(
        "pk_random: %0d maps placed to end at the strobe, %0d map_done in the framer's strobe cycle, worst walk latency %0d cycles beyond two a record",
        near_strobe, late_done_count, worst_latency);
    $display("pk_random: %0d deadlines before cycle 4, live deadline moved in %0d passes",
             short_deadlines, moved_deadlines);
    $display("pk_random: quiet requests accepted %0d, too late %0d, full %0d, malformed %0d",
             quiet_status_seen[QuietAccepted], quiet_status_seen[QuietTooLate],
             quiet_status_seen[QuietFull], quiet_status_seen[QuietMalformed]);
    if (maps_normal == 0 || maps_fallback == 0 || deadline_count == 0 || maps_lost == 0 ||
        quiet_status_seen[QuietFull] == 0 || tight_maps == 0 || late_done_count == 0 ||
        short_deadlines == 0 || moved_deadlines == 0) begin
      fail("a scenario was never reached");
    end
    $display("pk_random: %0d errors from the checks of the testbench", errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
