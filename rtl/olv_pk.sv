// Burst packer
//
// The packer turns the burst lists left by the sweeps into records with StartTimes. ONUs with a
// burst are picked in order from the open vector, the lowest open one above the last pick, and
// their entries fetched up to two ahead on the ONU port, while each list is walked on the T-CONT port. The next read is issued from
// the read data in the cycle it returns, so a record costs two cycles, and a two-entry queue in
// front of the output register keeps the read in flight when the emitter stalls.

module olv_pk
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig,
    parameter type tc_request_t = olv_pkg::tc_req_t,
    parameter type tc_response_t = olv_pkg::tc_entry_t,
    parameter type onu_request_t = olv_pkg::onu_req_t,
    parameter type onu_response_t = olv_pkg::onu_entry_t,
    parameter type rec_t = olv_pkg::record_t
) (
    input logic clk,
    input logic rst_n,

    // Frame sequence
    input phase_e              phase,
    input logic                phase_start,
    input logic                abandon,
    input logic                strobe,
    input logic   [FrameW-1:0] frame,
    input logic                intake_en,

    // Bursts opened by the sweeps
    input logic [Config.num_onu-1:0] open_vec,
    input logic [Config.num_onu-1:0] fixed_open_vec,

    // T-CONT SRAM
    output logic         tc_valid,
    output tc_request_t  tc_req,
    input  logic         tc_gnt,
    input  logic         tc_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  tc_response_t tc_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // ONU SRAM
    output logic          onu_valid,
    output onu_request_t  onu_req,
    input  logic          onu_gnt,
    input  logic          onu_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  onu_response_t onu_rdata,
    // verilator lint_on UNUSEDSIGNAL

    input logic [MaxProfiles-1:0][WordW-1:0] overhead,

    // PLOAMu lookup
    output logic [OnuW-1:0] ploam_onu,
    input  logic            ploam_charged,
    input  logic            ploam_charged_fixed,

    // Quiet windows
    input  logic                      qw_valid,
    output logic                      qw_ready,
    input  quiet_req_t                qw_req,
    output logic                      qw_rsp_valid,
    output quiet_status_e             qw_rsp_status,
    input  logic                      apb_qw_valid,
    input  quiet_req_t                apb_qw_req,
    output logic                      apb_qw_done,
    output quiet_status_e             apb_qw_status,
    output logic          [WordW-1:0] prefix,

    // Records to the emitter
    output logic rec_valid,
    input  logic rec_ready,
    output rec_t rec,
    output logic pack_done,

    output events_t events
);

  localparam int unsigned NumOnu = Config.num_onu;
  localparam int unsigned OnuIdxW = (NumOnu > 1) ? $clog2(NumOnu) : 1;
  localparam logic [SlotW-1:0] SlotMask = SlotW'(Config.num_tcont - 1);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = 2;

  typedef enum logic [1:0] {
    WalkIdle = 2'd0,
    WalkWait = 2'd1,
    WalkRun  = 2'd2
  } walk_e;

  // One ONU's burst, fetched ahead of its list
  typedef struct packed {
    logic [OnuIdxW-1:0]  onu;
    logic [ProfileW-1:0] profile;
    logic                ploam;
    logic [WordW-1:0]    lead;
  } burst_info_t;

  typedef struct packed {
    burst_info_t      info;
    logic [SlotW-1:0] head;
  } burst_t;

  typedef struct packed {
    logic               valid;
    logic [OnuIdxW-1:0] onu;
    logic               ploam;
  } onu_flight_t;

  // List entry waiting for its StartTime
  typedef struct packed {
    logic [OnuIdxW-1:0]  onu;
    logic                first;
    logic [WordW-1:0]    lead;
    logic [AllocW-1:0]   alloc_id;
    logic [WordW-1:0]    grant;
    logic                dbru;
    logic                ploam;
    logic [ProfileW-1:0] profile;
  } entry_t;

  // ONU search in two levels: groups of GroupW ONUs, then the ONUs of one group
  localparam int unsigned LowW = (OnuIdxW + 1) / 2;
  localparam int unsigned HighW = OnuIdxW - LowW;
  localparam int unsigned GroupW = 1 << LowW;
  localparam int unsigned Groups = 1 << HighW;
  localparam int unsigned GroupIdxW = (HighW > 0) ? HighW : 1;

  function automatic logic [LowW-1:0] first_in_group(input logic [GroupW-1:0] vec);
    logic [LowW-1:0] index;
    index = '0;
    for (int bit_index = GroupW - 1; bit_index >= 0; bit_index--) begin
      if (vec[bit_index]) index = LowW'(bit_index);
    end
    return index;
  endfunction

  function automatic logic [GroupIdxW-1:0] first_group(input logic [Groups-1:0] vec);
    logic [GroupIdxW-1:0] index;
    index = '0;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (vec[group]) index = GroupIdxW'(group);
    end
    return index;
  endfunction

  // Quiet windows
  logic [QuietRejectW-1:0] quiet_reject;

  olv_pk_quiet #(
      .Config(Config)
  ) u_quiet (
      .clk          (clk),
      .rst_n        (rst_n),
      .strobe       (strobe),
      .frame        (frame),
      .intake_en    (intake_en),
      .qw_valid     (qw_valid),
      .qw_ready     (qw_ready),
      .qw_req       (qw_req),
      .qw_rsp_valid (qw_rsp_valid),
      .qw_rsp_status(qw_rsp_status),
      .apb_qw_valid (apb_qw_valid),
      .apb_qw_req   (apb_qw_req),
      .apb_qw_done  (apb_qw_done),
      .apb_qw_status(apb_qw_status),
      .prefix       (prefix),
      .reject       (quiet_reject)
  );

  always_comb begin
    events = '0;
    events.quiet_reject = quiet_reject;
  end

  // Walk control
  walk_e                         walk_state;
  logic                          fallback;
  logic                          pack_phase;
  logic                          start_req;
  logic                          stop;
  logic                          flush;
  logic                          reads_clear;
  logic                          launch;
  logic                          run;

  // ONU side
  logic                          picking;
  logic        [    OnuIdxW-1:0] next_onu;
  logic                          found;
  logic        [    OnuIdxW-1:0] found_onu;
  logic                          sel_valid;
  logic        [    OnuIdxW-1:0] sel_onu;
  logic                          sel_load;
  logic                          onu_issue;
  onu_flight_t [ReadLatency-1:0] onu_pipe;
  onu_flight_t                   onu_back;
  logic        [QueueCountW-1:0] onu_occupancy;
  logic                          onu_busy;
  logic                          burst_push;
  burst_t                        burst_in;
  burst_t      [ QueueDepth-1:0] burst_queue;
  logic                          burst_wr;
  logic                          burst_rd;
  logic        [QueueCountW-1:0] burst_count;
  logic                          burst_take;
  burst_info_t                   cur_burst;

  // T-CONT side
  logic        [ReadLatency-1:0] tc_pipe;
  logic                          tc_back;
  logic        [      SlotW-1:0] next_slot;
  logic                          list_end;
  logic                          tc_idle;
  logic                          want_valid;
  logic        [      SlotW-1:0] want_slot;
  logic                          want_first;
  logic                          cand_valid;
  logic        [      SlotW-1:0] cand_slot;
  logic                          cand_first;
  logic                          space_ok;
  logic                          tc_issue;
  logic        [      SlotW-1:0] cur_slot;
  logic                          cur_first;

  // Entry queue and output
  entry_t                        entry_in;
  entry_t      [ QueueDepth-1:0] entry_queue;
  logic                          entry_wr;
  logic                          entry_rd;
  logic        [QueueCountW-1:0] entry_count;
  entry_t                        entry_head;
  logic                          rec_load;
  logic        [      WordW-1:0] cursor;
  logic        [      WordW-1:0] start;
  logic        [    OnuIdxW-1:0] rec_onu;
  logic                          rec_first;

  assign pack_phase = (phase == PhPack) || (phase == PhFallback);
  assign start_req = phase_start && pack_phase;
  assign stop = abandon || (walk_state != WalkIdle && !pack_phase);
  assign flush = start_req || stop;
  assign run = (walk_state == WalkRun);

  // Reads of an abandoned walk must come back before the next one begins
  assign reads_clear = (tc_pipe == '0) && !onu_busy;
  assign launch = reads_clear && (start_req || (walk_state == WalkWait && !stop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= WalkIdle;
      fallback   <= 1'b0;
    end else if (start_req) begin
      walk_state <= reads_clear ? WalkRun : WalkWait;
      fallback   <= (phase == PhFallback);
    end else if (stop || pack_done) begin
      walk_state <= WalkIdle;
    end else if (launch) begin
      walk_state <= WalkRun;
    end
  end

  // ONU pick. ONUs are taken in rising order and the open bits hold still while the walk runs, so
  // the ONUs left are those open at or above next_onu.
  logic [Groups*GroupW-1:0]             pick_vec;
  logic [       Groups-1:0][GroupW-1:0] pick_groups;
  logic [       Groups-1:0]             group_any;
  logic [       Groups-1:0]             group_open;
  logic [    GroupIdxW-1:0]             next_group;
  logic [         LowW-1:0]             next_low;
  logic [       GroupW-1:0]             here_bits;
  logic [    GroupIdxW-1:0]             found_group;
  logic [       GroupW-1:0]             found_bits;

  assign pick_vec = (Groups * GroupW)'(fallback ? fixed_open_vec : open_vec);
  assign pick_groups = pick_vec;
  assign next_low = next_onu[LowW-1:0];

  if (HighW > 0) begin : g_groups
    assign next_group = next_onu[OnuIdxW-1:LowW];
    assign found_onu  = {found_group, first_in_group(found_bits)};
  end else begin : g_one_group
    assign next_group = '0;
    assign found_onu  = first_in_group(found_bits);
  end

  // The position's own group keeps the ONUs at or above it, later groups all of theirs
  always_comb begin
    here_bits = pick_groups[next_group];
    for (int unsigned bit_index = 0; bit_index < GroupW; bit_index++) begin
      if (LowW'(bit_index) < next_low) here_bits[bit_index] = 1'b0;
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      group_any[group] = (pick_groups[group] != '0);
      if (GroupIdxW'(group) > next_group) begin
        group_open[group] = group_any[group];
      end else if (GroupIdxW'(group) == next_group) begin
        group_open[group] = (here_bits != '0);
      end else begin
        group_open[group] = 1'b0;
      end
    end
  end

  assign found = picking && (group_open != '0);
  assign found_group = first_group(group_open);
  assign found_bits = (found_group == next_group) ? here_bits : pick_groups[found_group];
  assign sel_load = run && found && (!sel_valid || onu_issue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picking   <= 1'b0;
      next_onu  <= '0;
      sel_valid <= 1'b0;
      sel_onu   <= '0;
    end else if (launch) begin
      picking   <= 1'b1;
      next_onu  <= '0;
      sel_valid <= 1'b0;
    end else if (flush || pack_done) begin
      picking   <= 1'b0;
      sel_valid <= 1'b0;
    end else if (sel_load) begin
      picking   <= (found_onu != '1);
      next_onu  <= found_onu + OnuIdxW'(1);
      sel_valid <= 1'b1;
      sel_onu   <= found_onu;
    end else if (onu_issue) begin
      sel_valid <= 1'b0;
    end
  end

  // ONU fetch, at most two bursts queued or in flight
  assign onu_occupancy = burst_count + QueueCountW'(onu_pipe[0].valid) +
      QueueCountW'(onu_pipe[ReadLatency-1].valid);
  assign onu_valid = run && !flush && sel_valid && (onu_occupancy < QueueCountW'(QueueDepth));
  assign onu_issue = onu_valid && onu_gnt;
  assign onu_req = '{lane_we: '0, onu: OnuW'(sel_onu), wdata: '0};

  // The lookup answers in the same cycle, so it is taken at the grant
  assign ploam_onu = OnuW'(sel_onu);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      onu_pipe <= '0;
    end else begin
      onu_pipe[0] <= '{
          valid: onu_issue,
          onu: sel_onu,
          ploam: fallback ? ploam_charged_fixed : ploam_charged
      };
      for (int unsigned stage = 1; stage < ReadLatency; stage++) begin
        onu_pipe[stage] <= onu_pipe[stage-1];
      end
    end
  end

  assign onu_back = onu_pipe[ReadLatency-1];

  always_comb begin
    onu_busy = 1'b0;
    for (int unsigned stage = 0; stage < ReadLatency; stage++) begin
      onu_busy |= onu_pipe[stage].valid;
    end
  end
  assign burst_push = onu_rvalid && run;
  assign burst_in = '{
          info: '{
              onu: onu_back.onu,
              profile: onu_rdata.live.profile,
              ploam: onu_back.ploam,
              lead: overhead[onu_rdata.live.profile] + (onu_back.ploam ? WordW'(PloamWords) : '0)
          },
          head: (fallback ? onu_rdata.list.fixed_head : onu_rdata.list.head) & SlotMask
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_queue <= '0;
      burst_wr    <= 1'b0;
      burst_rd    <= 1'b0;
      burst_count <= '0;
    end else if (flush) begin
      burst_wr    <= 1'b0;
      burst_rd    <= 1'b0;
      burst_count <= '0;
    end else begin
      if (burst_push) begin
        burst_queue[burst_wr] <= burst_in;
        burst_wr <= !burst_wr;
      end
      if (burst_take) begin
        burst_rd <= !burst_rd;
      end
      burst_count <= burst_count + QueueCountW'(burst_push) - QueueCountW'(burst_take);
    end
  end

  // List walk
  assign tc_back   = tc_rvalid && run;
  assign next_slot = tc_rdata.state.next & SlotMask;
  assign list_end  = tc_back && (next_slot == cur_slot);
  assign tc_idle   = !want_valid && ((tc_pipe == '0) || list_end);

  always_comb begin
    cand_valid = 1'b0;
    cand_slot  = want_slot;
    cand_first = want_first;
    burst_take = 1'b0;
    if (want_valid) begin
      cand_valid = 1'b1;
    end else if (tc_back && !list_end) begin
      cand_valid = 1'b1;
      cand_slot  = next_slot;
      cand_first = 1'b0;
    end else if (tc_idle && burst_count != '0) begin
      cand_valid = 1'b1;
      cand_slot  = burst_queue[burst_rd].head;
      cand_first = 1'b1;
      burst_take = run;
    end
  end

  // The entry of a read issued now lands two cycles on, so count the one landing this cycle
  assign space_ok = (entry_count + QueueCountW'(tc_back)) < QueueCountW'(QueueDepth);
  // Nothing is issued while the walk is dropped, so a new walk never sees a stale read
  assign tc_valid = run && !flush && cand_valid && space_ok;
  assign tc_issue = tc_valid && tc_gnt;
  assign tc_req   = '{lane_we: '0, slot: cand_slot, wdata: '0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_pipe <= '0;
    end else begin
      tc_pipe <= {tc_pipe[ReadLatency-2:0], tc_issue};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_valid <= 1'b0;
      want_slot  <= '0;
      want_first <= 1'b0;
      cur_slot   <= '0;
      cur_first  <= 1'b0;
      cur_burst  <= '0;
    end else if (flush) begin
      want_valid <= 1'b0;
    end else begin
      want_valid <= run && cand_valid && !tc_issue;
      want_slot  <= cand_slot;
      want_first <= cand_first;
      if (tc_issue) begin
        cur_slot  <= cand_slot;
        cur_first <= cand_first;
      end
      if (burst_take) begin
        cur_burst <= burst_queue[burst_rd].info;
      end
    end
  end

  // Entry capture
  assign entry_in = '{
          onu: cur_burst.onu,
          first: cur_first,
          lead: cur_burst.lead,
          alloc_id: tc_rdata.live.alloc_id,
          grant:
          (
          fallback ? tc_rdata.state.grant_fixed : tc_rdata.state.grant
          ) +
          WordW
          '(
          tc_rdata.live.src == SrcReport
          ),
          dbru: tc_rdata.live.src == SrcReport,
          ploam: cur_first && cur_burst.ploam,
          profile: cur_burst.profile
      };
  assign entry_head = entry_queue[entry_rd];
  assign rec_load = run && (entry_count != '0) && (!rec_valid || rec_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_queue <= '0;
      entry_wr    <= 1'b0;
      entry_rd    <= 1'b0;
      entry_count <= '0;
    end else if (flush) begin
      entry_wr    <= 1'b0;
      entry_rd    <= 1'b0;
      entry_count <= '0;
    end else begin
      if (tc_back) begin
        entry_queue[entry_wr] <= entry_in;
        entry_wr <= !entry_wr;
      end
      if (rec_load) begin
        entry_rd <= !entry_rd;
      end
      entry_count <= entry_count + QueueCountW'(tc_back) - QueueCountW'(rec_load);
    end
  end

  // StartTime and cursor
  assign start = cursor + (entry_head.first ? entry_head.lead : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
      rec       <= '0;
      rec_onu   <= '0;
      rec_first <= 1'b0;
      cursor    <= '0;
    end else if (launch) begin
      rec_valid <= 1'b0;
      cursor    <= prefix;
    end else if (flush) begin
      rec_valid <= 1'b0;
    end else if (rec_load) begin
      rec_valid <= 1'b1;
      rec <= '{
          alloc_id: entry_head.alloc_id,
          start: start,
          grant: entry_head.grant,
          dbru: entry_head.dbru,
          ploam: entry_head.ploam,
          profile: entry_head.profile
      };
      rec_onu <= entry_head.onu;
      rec_first <= entry_head.first;
      cursor <= start + entry_head.grant;
    end else if (rec_ready) begin
      rec_valid <= 1'b0;
    end
  end

  // Done once every ONU is through and the last record has been taken
  assign pack_done = run && !flush && !found && !sel_valid && !onu_busy &&
      (burst_count == '0) && !want_valid && (tc_pipe == '0) && (entry_count == '0) && !rec_valid;

  // Assertions
`ifndef SYNTHESIS
  logic               rec_take;
  logic [    WordW:0] rec_end;
  logic [    WordW:0] last_end;
  logic               any_burst;
  logic [OnuIdxW-1:0] last_onu;
  logic [    SlotW:0] walk_records;

  assign rec_take = rec_valid && rec_ready;
  assign rec_end  = (WordW + 1)'(rec.start) + (WordW + 1)'(rec.grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_end     <= '0;
      any_burst    <= 1'b0;
      last_onu     <= '0;
      walk_records <= '0;
    end else if (launch) begin
      last_end     <= (WordW + 1)'(prefix);
      any_burst    <= 1'b0;
      walk_records <= '0;
    end else begin
      if (rec_take) begin
        last_end  <= rec_end;
        any_burst <= 1'b1;
        last_onu  <= rec_onu;
      end
      if (tc_issue) begin
        walk_records <= walk_records + 1'b1;
      end
    end
  end

  olv_pk_rec_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready && !flush |=> flush || (rec_valid && $stable(
      rec
  )));

  olv_pk_grant_nonzero_a :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec.grant != '0);

  olv_pk_no_overlap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take |-> (WordW + 1)'(rec.start) >= last_end && rec_end > last_end);

  olv_pk_in_frame_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take |-> 32'(rec_end) <= Config.frame_words);

  olv_pk_burst_contiguous_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take && !rec_first |-> any_burst && rec_onu == last_onu &&
      (WordW + 1)'(rec.start) == last_end);

  olv_pk_onu_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take && rec_first && any_burst |-> rec_onu > last_onu);

  olv_pk_walk_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(walk_records) <= Config.num_tcont);

  olv_pk_tc_return_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_rvalid == tc_pipe[ReadLatency-1]);

  olv_pk_onu_return_a :
  assert property (@(posedge clk) disable iff (!rst_n) onu_rvalid == onu_back.valid);

  olv_pk_one_tc_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) tc_issue |-> tc_pipe[ReadLatency-2:0] == '0);

  olv_pk_entry_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_count <= QueueCountW'(QueueDepth) && !(tc_back && entry_count == QueueCountW'(QueueDepth)
      && !rec_load));

  olv_pk_burst_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_count <= QueueCountW'(QueueDepth) && !(burst_push && burst_count ==
      QueueCountW'(QueueDepth) && !burst_take));

  olv_pk_req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_valid && !tc_gnt && !flush |=> flush || (tc_valid && tc_req.slot == $past(
      tc_req.slot
  )));

  olv_pk_pick_vec_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) picking && $past(
      picking && !launch
  ) |-> $stable(
      pick_vec
  ));

  olv_pk_done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) pack_done |=> !pack_done);
`endif

endmodule
