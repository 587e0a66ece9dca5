// Formal harness of the packer: symbolic burst lists behind models of both SRAM ports

module pk_formal
  import olv_pkg::*;
(
    input logic clk,

    // Sequencer, free within the assumptions below
    input phase_e              phase,
    input logic                phase_start,
    input logic                abandon,
    input logic                strobe,
    input logic   [FrameW-1:0] frame,
    input logic                intake_en,

    // Quiet requests, free
    input logic       qw_valid,
    input quiet_req_t qw_req,
    input logic       apb_qw_valid,
    input quiet_req_t apb_qw_req,

    // Stalls: lost arbitration and backpressure
    input logic rec_ready,
    input logic tc_allow,
    input logic onu_allow,

    // Read data outside its valid cycle
    input logic       [AllocW-1:0] noise_alloc_id,
    input src_e                    noise_src,
    input logic       [ WordW-1:0] noise_grant,
    input logic       [ WordW-1:0] noise_grant_fixed,
    input logic       [ SlotW-1:0] noise_next,
    input onu_entry_t              noise_onu
);

  localparam olv_config_t Config = '{
      num_tcont: 4,
      num_onu: 2,
      frame_words: 64,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 2,
      ploam_depth: 8,
      max_rounds: 4,
      build: BuildSr
  };
  localparam int unsigned Slots = Config.num_tcont;
  localparam int unsigned Onus = Config.num_onu;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned OnuBits = $clog2(Onus);
  localparam int unsigned TagW = AllocW - SlotBits;
  localparam int unsigned PosW = SlotBits + 1;
  localparam int unsigned FrameWords = Config.frame_words;

  // Room is kept by a budget per value rather than by a sum over the lists, which the solver
  // handles far faster: every slot may cost up to 8 words, every burst up to 15 more, and the
  // prefix takes what is left. A slot that costs the whole budget ends the map at the frame's end.
  localparam int unsigned SymW = $clog2(FrameWords) + 1;
  localparam int unsigned GrantMax = 7;
  localparam int unsigned OverheadMax = 3;
  localparam int unsigned PrefixMax = FrameWords - Slots * (GrantMax + 1) -
      Onus * (OverheadMax + PloamWords);

  // Cycles from the pack phase start to pack_done with no stall
  localparam int unsigned Bound = 2 * Slots + 7;

  // Reset in the first cycle
  logic [1:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = (age != 2'd0);

  // Symbolic lists: registers that only hold their unknown initial value
  logic [      Slots-1:0][    TagW-1:0] sym_tag;
  src_e [      Slots-1:0]               sym_src;
  logic [      Slots-1:0][    SymW-1:0] sym_grant;
  logic [      Slots-1:0][    SymW-1:0] sym_grant_fixed;
  logic [      Slots-1:0][SlotBits-1:0] sym_next;
  logic [      Slots-1:0]               sym_owned;
  logic [      Slots-1:0][ OnuBits-1:0] sym_owner;
  logic [      Slots-1:0][    PosW-1:0] sym_pos;
  logic [       Onus-1:0]               sym_open;
  logic [       Onus-1:0]               sym_fixed_open;
  logic [       Onus-1:0]               sym_charged;
  logic [       Onus-1:0]               sym_charged_fixed;
  logic [       Onus-1:0][SlotBits-1:0] sym_head;
  logic [       Onus-1:0][SlotBits-1:0] sym_fixed_head;
  logic [       Onus-1:0][ProfileW-1:0] sym_profile;
  logic [MaxProfiles-1:0][    SymW-1:0] sym_overhead;
  logic [MaxProfiles-1:0][   WordW-1:0] overhead;

  for (genvar profile = 0; profile < MaxProfiles; profile++) begin : g_overhead
    assign overhead[profile] = WordW'(sym_overhead[profile]);
  end

  always_ff @(posedge clk) begin
    sym_tag           <= sym_tag;
    sym_src           <= sym_src;
    sym_grant         <= sym_grant;
    sym_grant_fixed   <= sym_grant_fixed;
    sym_next          <= sym_next;
    sym_owned         <= sym_owned;
    sym_owner         <= sym_owner;
    sym_pos           <= sym_pos;
    sym_open          <= sym_open;
    sym_fixed_open    <= sym_fixed_open;
    sym_charged       <= sym_charged;
    sym_charged_fixed <= sym_charged_fixed;
    sym_head          <= sym_head;
    sym_fixed_head    <= sym_fixed_head;
    sym_profile       <= sym_profile;
    sym_overhead      <= sym_overhead;
  end

  // Packer
  logic                      tc_valid;
  tc_req_t                   tc_req;
  logic                      tc_gnt;
  logic                      tc_rvalid;
  tc_entry_t                 tc_rdata;
  logic                      onu_valid;
  onu_req_t                  onu_req;
  logic                      onu_gnt;
  logic                      onu_rvalid;
  onu_entry_t                onu_rdata;
  logic          [ OnuW-1:0] ploam_onu;
  logic                      ploam_charged;
  logic                      ploam_charged_fixed;
  logic                      qw_ready;
  logic                      qw_rsp_valid;
  quiet_status_e             qw_rsp_status;
  logic                      apb_qw_done;
  quiet_status_e             apb_qw_status;
  logic          [WordW-1:0] prefix;
  logic                      rec_valid;
  record_t                   rec;
  logic                      pack_done;
  events_t                   events;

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
      .open_vec           (sym_open),
      .fixed_open_vec     (sym_fixed_open),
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
      .rec_valid          (rec_valid),
      .rec_ready          (rec_ready),
      .rec                (rec),
      .pack_done          (pack_done),
      .events             (events)
  );

  // SRAM ports: a grant when allowed, read data two cycles on, noise otherwise
  logic [ReadLatency-1:0]               tc_flight;
  logic [ReadLatency-1:0][SlotBits-1:0] tc_flight_slot;
  logic [ReadLatency-1:0]               onu_flight;
  logic [ReadLatency-1:0][ OnuBits-1:0] onu_flight_onu;
  logic [   SlotBits-1:0]               tc_back_slot;
  logic [    OnuBits-1:0]               onu_back;

  assign tc_gnt  = tc_valid && tc_allow;
  assign onu_gnt = onu_valid && onu_allow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tc_flight  <= '0;
      onu_flight <= '0;
    end else begin
      tc_flight  <= {tc_flight[ReadLatency-2:0], tc_gnt};
      onu_flight <= {onu_flight[ReadLatency-2:0], onu_gnt};
    end
    tc_flight_slot <= {tc_flight_slot[ReadLatency-2:0], tc_req.slot[SlotBits-1:0]};
    onu_flight_onu <= {onu_flight_onu[ReadLatency-2:0], onu_req.onu[OnuBits-1:0]};
  end

  assign tc_rvalid = tc_flight[ReadLatency-1];
  assign onu_rvalid = onu_flight[ReadLatency-1];
  assign tc_back_slot = tc_flight_slot[ReadLatency-1];
  assign onu_back = onu_flight_onu[ReadLatency-1];

  always_comb begin
    tc_rdata = '0;
    if (tc_rvalid) begin
      tc_rdata.live.valid = 1'b1;
      tc_rdata.live.alloc_id = {sym_tag[tc_back_slot], tc_back_slot};
      tc_rdata.live.src = sym_src[tc_back_slot];
      tc_rdata.state.grant = WordW'(sym_grant[tc_back_slot]);
      tc_rdata.state.grant_fixed = WordW'(sym_grant_fixed[tc_back_slot]);
      tc_rdata.state.next = SlotW'(sym_next[tc_back_slot]);
    end else begin
      tc_rdata.live.alloc_id = noise_alloc_id;
      tc_rdata.live.src = noise_src;
      tc_rdata.state.grant = noise_grant;
      tc_rdata.state.grant_fixed = noise_grant_fixed;
      tc_rdata.state.next = noise_next;
    end
  end

  always_comb begin
    onu_rdata = noise_onu;
    if (onu_rvalid) begin
      onu_rdata = '0;
      onu_rdata.live.active = 1'b1;
      onu_rdata.live.profile = sym_profile[onu_back];
      onu_rdata.list.head = SlotW'(sym_head[onu_back]);
      onu_rdata.list.fixed_head = SlotW'(sym_fixed_head[onu_back]);
    end
  end

  assign ploam_charged = sym_charged[ploam_onu[OnuBits-1:0]];
  assign ploam_charged_fixed = sym_charged_fixed[ploam_onu[OnuBits-1:0]];

  // Legal environment
  phase_e phase_q;
  logic   strobe_q;

  always_ff @(posedge clk) begin
    phase_q  <= phase;
    strobe_q <= strobe;
  end

  always @(posedge clk) begin
    // Lists: a step along a list stays with its ONU and climbs in position, so lists end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      assume (32'(sym_pos[slot]) < Slots);
      if (sym_owned[slot] && 32'(sym_next[slot]) != slot) begin
        assume (sym_owned[sym_next[slot]]);
        assume (sym_owner[sym_next[slot]] == sym_owner[slot]);
        assume (sym_pos[sym_next[slot]] == sym_pos[slot] + 1'b1);
      end
      if (sym_owned[slot]) begin
        assume (32'(sym_grant[slot]) + 32'(sym_src[slot] == SrcReport) != 0);
        assume (32'(sym_grant_fixed[slot]) + 32'(sym_src[slot] == SrcReport) != 0);
      end
    end
    for (int unsigned onu = 0; onu < Onus; onu++) begin
      if (sym_open[onu]) begin
        assume (sym_owned[sym_head[onu]] && 32'(sym_owner[sym_head[onu]]) == onu);
      end
      if (sym_fixed_open[onu]) begin
        assume (sym_open[onu]);
        assume (sym_owned[sym_fixed_head[onu]] && 32'(sym_owner[sym_fixed_head[onu]]) == onu);
      end
    end
    // Room budget
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      assume (32'(sym_grant[slot]) <= GrantMax);
      assume (32'(sym_grant_fixed[slot]) <= GrantMax);
    end
    for (int unsigned profile = 0; profile < MaxProfiles; profile++) begin
      assume (32'(sym_overhead[profile]) <= OverheadMax);
    end
    assume (32'(prefix) <= PrefixMax || sym_open == '0);

    // Quiet windows of up to two frames
    assume (32'(qw_req.words) < 2 * FrameWords);
    assume (32'(apb_qw_req.words) < 2 * FrameWords);

    // Sequencer: the strobe abandons the walk, and a phase changes only at its start
    assume (!strobe || abandon);
    // The prefix settles in the cycle after the strobe, and no walk starts before it has
    assume (!(strobe && phase_start));
    assume (!(strobe_q && phase_start));
    if (age > 2'd1) begin
      assume (phase == phase_q || phase_start);
    end
  end

  // Expected walk
  logic                active;
  logic                fallback;
  logic [   WordW-1:0] start_prefix;
  logic                any;
  logic [   WordW-1:0] last_end;
  logic [SlotBits-1:0] last_slot;
  logic [ OnuBits-1:0] last_onu;
  logic [SlotBits+1:0] count;
  logic [         7:0] elapsed;
  logic                pack_phase;
  logic                start;
  logic                flush;
  logic                take;
  logic [    Onus-1:0] vec;
  logic [    Onus-1:0] later;
  logic                later_any;
  logic [ OnuBits-1:0] later_onu;
  logic                exp_first;
  logic [ OnuBits-1:0] exp_onu;
  logic [SlotBits-1:0] exp_slot;
  logic                exp_dbru;
  logic                exp_charged;
  logic [   WordW-1:0] exp_lead;
  logic [   WordW-1:0] exp_grant;
  logic [   WordW-1:0] exp_start;
  logic [        31:0] exp_end;

  assign pack_phase = (phase == PhPack) || (phase == PhFallback);
  assign start = phase_start && pack_phase;
  assign flush = start || abandon || (active && !pack_phase);
  assign take = active && !flush && rec_valid && rec_ready;
  assign vec = fallback ? sym_fixed_open : sym_open;

  // Lowest ONU of the walk above the last one placed
  always_comb begin
    later_any = 1'b0;
    later_onu = '0;
    for (int index = Onus - 1; index >= 0; index--) begin
      later[index] = vec[index] && (!any || index > int'(last_onu));
      if (later[index]) begin
        later_any = 1'b1;
        later_onu = OnuBits'(index);
      end
    end
  end

  assign exp_first = !any || (sym_next[last_slot] == last_slot);
  assign exp_onu = exp_first ? later_onu : last_onu;
  assign exp_slot = !exp_first ? sym_next[last_slot] :
      fallback ? sym_fixed_head[exp_onu] : sym_head[exp_onu];
  assign exp_dbru = (sym_src[exp_slot] == SrcReport);
  assign exp_charged = fallback ? sym_charged_fixed[exp_onu] : sym_charged[exp_onu];
  assign exp_lead = overhead[sym_profile[exp_onu]] + (exp_charged ? WordW'(PloamWords) : '0);
  assign exp_grant = WordW'(fallback ? sym_grant_fixed[exp_slot] : sym_grant[exp_slot]) +
      WordW'(exp_dbru);
  assign exp_start = (any ? last_end : start_prefix) + (exp_first ? exp_lead : '0);
  assign exp_end = 32'(rec.start) + 32'(rec.grant);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active  <= 1'b0;
      any     <= 1'b0;
      count   <= '0;
      elapsed <= '0;
    end else if (start) begin
      active       <= 1'b1;
      fallback     <= (phase == PhFallback);
      start_prefix <= prefix;
      any          <= 1'b0;
      count        <= '0;
      elapsed      <= '0;
    end else if (flush || pack_done) begin
      active <= 1'b0;
    end else begin
      if (active && elapsed != 8'hff) begin
        elapsed <= elapsed + 8'd1;
      end
      if (take) begin
        any       <= 1'b1;
        last_end  <= rec.start + rec.grant;
        last_slot <= exp_slot;
        last_onu  <= exp_onu;
        count     <= count + 1'b1;
      end
    end
  end

  // Payload held while stalled
  logic    hold;
  record_t rec_held;

  always_ff @(posedge clk) begin
    hold     <= rst_n && rec_valid && !rec_ready && !flush;
    rec_held <= rec;
  end

  // Properties; the bounded liveness run leaves them out to go deeper
`ifndef PK_FORMAL_LIVE
  always @(posedge clk) begin
    if (rst_n) begin
      // Each record is the next one of the packing, with its StartTime
      if (take) begin
        assert (!exp_first || later_any);
        assert (rec.alloc_id == {sym_tag[exp_slot], exp_slot});
        assert (rec.grant == exp_grant);
        assert (rec.dbru == exp_dbru);
        assert (rec.ploam == (exp_first && exp_charged));
        assert (rec.profile == sym_profile[exp_onu]);
        assert (rec.start == exp_start);
      end

      // Never overlapping, in the frame, each ONU in one contiguous burst
      if (take) begin
        assert (rec.grant != '0);
        assert (exp_end <= FrameWords);
        assert (!any || rec.start >= last_end);
        assert (any || rec.start >= start_prefix);
        assert (exp_first || rec.start == last_end);
        assert (!any || !exp_first || exp_onu > last_onu);
      end
      assert (32'(count) <= Slots);

      // Done exactly after the last record of the last burst
      if (pack_done) begin
        assert (active && !flush);
        assert (!later_any);
        assert (!any || sym_next[last_slot] == last_slot);
      end

      // Reads only of open ONUs and of slots on their lists
      if (onu_valid) begin
        assert (active && vec[onu_req.onu[OnuBits-1:0]] && 32'(onu_req.onu) < Onus);
      end
      if (tc_valid) begin
        assert (active && 32'(tc_req.slot) < Slots && sym_owned[tc_req.slot[SlotBits-1:0]]);
        assert (vec[sym_owner[tc_req.slot[SlotBits-1:0]]]);
      end
      if (!active) begin
        assert (!rec_valid);
      end
      if (hold) begin
        assert (rec_valid && rec == rec_held);
      end

      // Reachable: full walks of both kinds, a walk behind a quiet prefix, a stalled record
      cover (pack_done && 32'(count) == Slots && !fallback);
      cover (pack_done && 32'(count) == Slots && fallback);
      cover (take && start_prefix != '0);
      cover (hold && rec_ready);
    end
  end

`endif

  // With no stall and no abandon, the walk ends within the bound
`ifdef PK_FORMAL_LIVE
  always @(posedge clk) begin
    assume (tc_allow && onu_allow && rec_ready);
    if (active) begin
      assume (!abandon && !strobe && !phase_start);
    end
    if (rst_n && active) begin
      assert (32'(elapsed) <= Bound);
    end
  end
`endif

endmodule
