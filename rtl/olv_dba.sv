// Olivet-DBA top level
//
// One XGS-PON upstream map per frame, computed from allocation-status records, the driver's
// tables and quiet-window requests. All state that scales with T-CONTs or ONUs sits in two
// single-port SRAMs behind olv_mem; the frame sequencer runs the sweeps over them in a fixed order.

module olv_dba
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    // Frame start from the downstream framer
    input logic              fs_strobe,
    input logic [FrameW-1:0] fs_frame,

    // Allocation status from the upstream framer
    input logic               st_valid,
    input logic [ AllocW-1:0] st_alloc_id,
    input logic [ FrameW-1:0] st_frame,
    input logic               st_dbru,
    input logic [BufOccW-1:0] st_bufocc,
    input logic               st_crc_fail,
    input logic [  WordW-1:0] st_words,

    // Allocation records to the downstream framer
    output logic                rec_valid,
    input  logic                rec_ready,
    output logic [  AllocW-1:0] rec_alloc_id,
    output logic [   WordW-1:0] rec_start,
    output logic [   WordW-1:0] rec_grant,
    output logic                rec_dbru,
    output logic                rec_ploam,
    output logic [ProfileW-1:0] rec_profile,
    output logic                map_done,
    output logic [         1:0] map_status,
    output logic [  CountW-1:0] map_count,
    output logic                map_abort,

    // Quiet windows from the activation manager
    input  logic             qw_valid,
    output logic             qw_ready,
    input  logic [      3:0] qw_offset,
    input  logic [WordW-1:0] qw_words,
    output logic             qw_rsp_valid,
    output logic [      1:0] qw_rsp_status,

    // Schedule hints (co build)
    input  logic              hint_valid,
    output logic              hint_ready,
    input  logic [AllocW-1:0] hint_alloc_id,
    input  logic [       2:0] hint_offset,
    input  logic [ WordW-1:0] hint_words,

    output logic irq
);

  // Reset
  logic                                          rst_sync_n;

  // Frame sequence
  phase_e                                        phase;
  logic                                          phase_start;
  logic                                          strobe;
  logic                                          abandon;
  logic                                          intake_en;
  logic          [        FrameW-1:0]            frame;
  map_status_e                                   last_map;
  pass_ctx_t                                     pass_ctx;
  logic          [        CycleW-1:0]            cycle;

  // Configuration outputs
  logic                                          init_done;
  logic                                          cfg_drained;
  logic                                          commit_pending;
  logic                                          commit_done;
  sched_t                                        sched;
  logic          [   MaxProfiles-1:0][WordW-1:0] overhead;

  // SRAM requests
  logic          [        TcReqs-1:0]            tc_valid;
  tc_req_t       [        TcReqs-1:0]            tc_req;
  logic          [        TcReqs-1:0]            tc_gnt;
  logic          [        TcReqs-1:0]            tc_rvalid;
  tc_entry_t                                     tc_rdata;
  logic          [       OnuReqs-1:0]            onu_valid;
  onu_req_t      [       OnuReqs-1:0]            onu_req;
  logic          [       OnuReqs-1:0]            onu_gnt;
  logic          [       OnuReqs-1:0]            onu_rvalid;
  onu_entry_t                                    onu_rdata;

  // Intake and hints
  logic                                          hint_drained;
  status_t                                       status_in;
  hint_t                                         hint_in;

  // Sweeps and surplus rounds
  logic                                          sweep_done;
  logic          [         WordW-1:0]            room;
  logic          [    WeightSumW-1:0]            weight_sum;
  logic          [           SlotW:0]            open_count;
  logic          [         WordW-1:0]            pending_extras;
  logic          [   DeficitSumW-1:0]            deficit_sum;
  logic          [   LevelWordsW-1:0]            level_words;
  logic          [    WeightSumW-1:0]            level_weight;
  logic          [         WordW-1:0]            level_extras;
  logic                                          shortfall;
  logic                                          resume_valid;
  logic          [         SlotW-1:0]            resume_slot;
  logic                                          resume_cut;
  logic                                          turn_open;
  logic                                          round_start;
  logic                                          round_finishing;
  logic                                          round_probing;
  logic                                          round_stopped;
  logic                                          round_unfinished;
  logic          [      QuantumW-1:0]            quantum;
  logic          [      QuantumW-1:0]            level;
  logic          [      QuantumW-1:0]            level_finish;
  logic          [         SlotW-1:0]            first_slot;
  logic                                          surplus_done;
  logic                                          quantum_valid;
  logic          [      QuantumW-1:0]            quantum_first;
  logic          [Config.num_onu-1:0]            open_vec;
  logic          [Config.num_onu-1:0]            fixed_open_vec;

  // PLOAMu requests
  logic          [          OnuW-1:0]            sw_ploam_onu;
  logic                                          sw_ploam_pending;
  logic                                          sw_ploam_charge;
  logic                                          sw_ploam_fixed;
  logic          [          OnuW-1:0]            pk_ploam_onu;
  logic                                          pk_ploam_charged;
  logic                                          pk_ploam_charged_fixed;

  // Quiet windows
  quiet_req_t                                    qw_req;
  logic                                          apb_qw_valid;
  quiet_req_t                                    apb_qw_req;
  logic                                          apb_qw_done;
  quiet_status_e                                 apb_qw_status;
  quiet_status_e                                 qw_status;
  logic          [         WordW-1:0]            prefix;

  // Packer to emitter
  logic                                          pk_rec_valid;
  logic                                          pk_rec_ready;
  record_t                                       pk_rec;
  logic                                          pack_done;
  record_t                                       rec;
  map_status_e                                   done_status;
  logic                                          deadline_hit;
  logic                                          map_complete;
  logic          [        CycleW-1:0]            done_cycle;

  // Events
  events_t                                       events_rpt;
  events_t                                       events_hint;
  events_t                                       events_sweep;
  events_t                                       events_pk;
  events_t                                       events_emit;

  // Port packing
  assign status_in = '{
          alloc_id: st_alloc_id,
          frame: st_frame,
          dbru: st_dbru,
          bufocc: st_bufocc,
          crc_fail: st_crc_fail,
          words: st_words
      };
  assign hint_in = '{alloc_id: hint_alloc_id, offset: hint_offset, words: hint_words};
  assign qw_req = '{offset: qw_offset, words: qw_words};
  assign qw_rsp_status = qw_status;
  assign rec_alloc_id = rec.alloc_id;
  assign rec_start = rec.start;
  assign rec_grant = rec.grant;
  assign rec_dbru = rec.dbru;
  assign rec_ploam = rec.ploam;
  assign rec_profile = rec.profile;
  assign map_status = done_status;

  olv_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  olv_seq #(
      .Config(Config)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .fs_strobe     (fs_strobe),
      .fs_frame      (fs_frame),
      .init_done     (init_done),
      .cfg_drained   (cfg_drained),
      .hint_drained  (hint_drained),
      .commit_pending(commit_pending),
      .commit_done   (commit_done),
      .sweep_done    (sweep_done),
      .surplus_done  (surplus_done),
      .map_complete  (map_complete),
      .deadline_hit  (deadline_hit),
      .phase         (phase),
      .phase_start   (phase_start),
      .strobe        (strobe),
      .abandon       (abandon),
      .intake_en     (intake_en),
      .frame         (frame),
      .last_map      (last_map),
      .pass_ctx      (pass_ctx),
      .cycle         (cycle)
  );

  olv_cfg #(
      .Config        (Config),
      .tc_request_t  (tc_req_t),
      .tc_response_t (tc_entry_t),
      .onu_request_t (onu_req_t),
      .onu_response_t(onu_entry_t)
  ) u_cfg (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .phase                 (phase),
      .phase_start           (phase_start),
      .strobe                (strobe),
      .frame                 (frame),
      .last_map              (last_map),
      .init_done             (init_done),
      .drained               (cfg_drained),
      .commit_pending        (commit_pending),
      .commit_done           (commit_done),
      .csw_tc_valid          (tc_valid[TcReqCfgSweep]),
      .csw_tc_req            (tc_req[TcReqCfgSweep]),
      .csw_tc_gnt            (tc_gnt[TcReqCfgSweep]),
      .csw_tc_rvalid         (tc_rvalid[TcReqCfgSweep]),
      .cmd_tc_valid          (tc_valid[TcReqCmd]),
      .cmd_tc_req            (tc_req[TcReqCmd]),
      .cmd_tc_gnt            (tc_gnt[TcReqCmd]),
      .cmd_tc_rvalid         (tc_rvalid[TcReqCmd]),
      .tc_rdata              (tc_rdata),
      .csw_onu_valid         (onu_valid[OnuReqCfgSweep]),
      .csw_onu_req           (onu_req[OnuReqCfgSweep]),
      .csw_onu_gnt           (onu_gnt[OnuReqCfgSweep]),
      .csw_onu_rvalid        (onu_rvalid[OnuReqCfgSweep]),
      .cmd_onu_valid         (onu_valid[OnuReqCmd]),
      .cmd_onu_req           (onu_req[OnuReqCmd]),
      .cmd_onu_gnt           (onu_gnt[OnuReqCmd]),
      .cmd_onu_rvalid        (onu_rvalid[OnuReqCmd]),
      .onu_rdata             (onu_rdata),
      .sched                 (sched),
      .overhead              (overhead),
      .sweep_tc_rvalid       (tc_rvalid[TcReqSweep]),
      .sweep_onu_addr        (onu_req[OnuReqSweep].onu),
      .sweep_onu_rvalid      (onu_rvalid[OnuReqSweep]),
      .sw_ploam_onu          (sw_ploam_onu),
      .sw_ploam_pending      (sw_ploam_pending),
      .sw_ploam_charge       (sw_ploam_charge),
      .sw_ploam_fixed        (sw_ploam_fixed),
      .pk_ploam_onu          (pk_ploam_onu),
      .pk_ploam_charged      (pk_ploam_charged),
      .pk_ploam_charged_fixed(pk_ploam_charged_fixed),
      .apb_qw_valid          (apb_qw_valid),
      .apb_qw_req            (apb_qw_req),
      .apb_qw_done           (apb_qw_done),
      .apb_qw_status         (apb_qw_status),
      .events_rpt            (events_rpt),
      .events_hint           (events_hint),
      .events_sweep          (events_sweep),
      .events_pk             (events_pk),
      .events_emit           (events_emit),
      .map_complete          (map_complete),
      .done_cycle            (done_cycle),
      .quantum_valid         (quantum_valid),
      .quantum_first         (quantum_first),
      .level                 (level),
      .resume                (first_slot),
      .turn_open             (turn_open),
      .round_unfinished      (round_unfinished),
      .irq                   (irq)
  );

  olv_mem #(
      .Config        (Config),
      .tc_request_t  (tc_req_t),
      .tc_response_t (tc_entry_t),
      .onu_request_t (onu_req_t),
      .onu_response_t(onu_entry_t)
  ) u_mem (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .tc_valid  (tc_valid),
      .tc_req    (tc_req),
      .tc_gnt    (tc_gnt),
      .tc_rvalid (tc_rvalid),
      .tc_rdata  (tc_rdata),
      .onu_valid (onu_valid),
      .onu_req   (onu_req),
      .onu_gnt   (onu_gnt),
      .onu_rvalid(onu_rvalid),
      .onu_rdata (onu_rdata)
  );

  olv_rpt #(
      .Config      (Config),
      .tc_request_t(tc_req_t)
  ) u_rpt (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .intake_en   (intake_en),
      .frame_parity(frame[0]),
      .st_valid    (st_valid),
      .status      (status_in),
      .tc_valid    (tc_valid[TcReqIntake]),
      .tc_req      (tc_req[TcReqIntake]),
      .tc_gnt      (tc_gnt[TcReqIntake]),
      .events      (events_rpt)
  );

  if (Config.build == BuildCo) begin : g_hint
    olv_hint #(
        .Config      (Config),
        .tc_request_t(tc_req_t)
    ) u_hint (
        .clk       (clk),
        .rst_n     (rst_sync_n),
        .enable    (intake_en),
        .frame     (frame),
        .hint_valid(hint_valid),
        .hint_ready(hint_ready),
        .hint      (hint_in),
        .tc_valid  (tc_valid[TcReqHint]),
        .tc_req    (tc_req[TcReqHint]),
        .tc_gnt    (tc_gnt[TcReqHint]),
        .drained   (hint_drained),
        .events    (events_hint)
    );
  end else begin : g_no_hint
    // The sr build keeps the port and never accepts a hint
    assign hint_ready = 1'b0;
    assign tc_valid[TcReqHint] = 1'b0;
    assign tc_req[TcReqHint] = '0;
    assign hint_drained = 1'b1;
    assign events_hint = '0;
  end

  olv_sweep #(
      .Config        (Config),
      .tc_request_t  (tc_req_t),
      .tc_response_t (tc_entry_t),
      .onu_request_t (onu_req_t),
      .onu_response_t(onu_entry_t)
  ) u_sweep (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .phase         (phase),
      .phase_start   (phase_start),
      .abandon       (abandon),
      .round_start   (round_start),
      .finishing     (round_finishing),
      .probing       (round_probing),
      .quantum       (quantum),
      .level         (level),
      .level_finish  (level_finish),
      .first_slot    (first_slot),
      .unfinished    (round_unfinished),
      .pass_ctx      (pass_ctx),
      .sched         (sched),
      .overhead      (overhead),
      .prefix        (prefix),
      .tc_valid      (tc_valid[TcReqSweep]),
      .tc_req        (tc_req[TcReqSweep]),
      .tc_gnt        (tc_gnt[TcReqSweep]),
      .tc_rvalid     (tc_rvalid[TcReqSweep]),
      .tc_rdata      (tc_rdata),
      .onu_valid     (onu_valid[OnuReqSweep]),
      .onu_req       (onu_req[OnuReqSweep]),
      .onu_gnt       (onu_gnt[OnuReqSweep]),
      .onu_rvalid    (onu_rvalid[OnuReqSweep]),
      .onu_rdata     (onu_rdata),
      .ploam_onu     (sw_ploam_onu),
      .ploam_pending (sw_ploam_pending),
      .ploam_charge  (sw_ploam_charge),
      .ploam_fixed   (sw_ploam_fixed),
      .open_vec      (open_vec),
      .fixed_open_vec(fixed_open_vec),
      .done          (sweep_done),
      .room          (room),
      .weight_sum    (weight_sum),
      .open_count    (open_count),
      .pending_extras(pending_extras),
      .deficit_sum   (deficit_sum),
      .level_words   (level_words),
      .level_weight  (level_weight),
      .level_extras  (level_extras),
      .shortfall     (shortfall),
      .resume_valid  (resume_valid),
      .resume_slot   (resume_slot),
      .resume_cut    (resume_cut),
      .round_stopped (round_stopped),
      .turn_open     (turn_open),
      .events        (events_sweep)
  );

  olv_sp #(
      .Config(Config)
  ) u_sp (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .phase         (phase),
      .phase_start   (phase_start),
      .abandon       (abandon),
      .sweep_done    (sweep_done),
      .room          (room),
      .weight_sum    (weight_sum),
      .open_count    (open_count),
      .pending_extras(pending_extras),
      .deficit_sum   (deficit_sum),
      .min_grant     (sched.min_grant),
      .level_words   (level_words),
      .level_weight  (level_weight),
      .level_extras  (level_extras),
      .round_stopped (round_stopped),
      .shortfall     (shortfall),
      .resume_valid  (resume_valid),
      .resume_slot   (resume_slot),
      .resume_cut    (resume_cut),
      .round_start   (round_start),
      .finishing     (round_finishing),
      .probing       (round_probing),
      .quantum       (quantum),
      .first_slot    (first_slot),
      .turn_open     (turn_open),
      .unfinished    (round_unfinished),
      .done          (surplus_done),
      .level         (level),
      .level_finish  (level_finish),
      .quantum_valid (quantum_valid),
      .quantum_first (quantum_first)
  );

  olv_pk #(
      .Config        (Config),
      .tc_request_t  (tc_req_t),
      .tc_response_t (tc_entry_t),
      .onu_request_t (onu_req_t),
      .onu_response_t(onu_entry_t),
      .rec_t         (record_t)
  ) u_pk (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .phase              (phase),
      .phase_start        (phase_start),
      .abandon            (abandon),
      .strobe             (strobe),
      .frame              (frame),
      .intake_en          (intake_en),
      .open_vec           (open_vec),
      .fixed_open_vec     (fixed_open_vec),
      .tc_valid           (tc_valid[TcReqPack]),
      .tc_req             (tc_req[TcReqPack]),
      .tc_gnt             (tc_gnt[TcReqPack]),
      .tc_rvalid          (tc_rvalid[TcReqPack]),
      .tc_rdata           (tc_rdata),
      .onu_valid          (onu_valid[OnuReqPack]),
      .onu_req            (onu_req[OnuReqPack]),
      .onu_gnt            (onu_gnt[OnuReqPack]),
      .onu_rvalid         (onu_rvalid[OnuReqPack]),
      .onu_rdata          (onu_rdata),
      .overhead           (overhead),
      .ploam_onu          (pk_ploam_onu),
      .ploam_charged      (pk_ploam_charged),
      .ploam_charged_fixed(pk_ploam_charged_fixed),
      .qw_valid           (qw_valid),
      .qw_ready           (qw_ready),
      .qw_req             (qw_req),
      .qw_rsp_valid       (qw_rsp_valid),
      .qw_rsp_status      (qw_status),
      .apb_qw_valid       (apb_qw_valid),
      .apb_qw_req         (apb_qw_req),
      .apb_qw_done        (apb_qw_done),
      .apb_qw_status      (apb_qw_status),
      .prefix             (prefix),
      .rec_valid          (pk_rec_valid),
      .rec_ready          (pk_rec_ready),
      .rec                (pk_rec),
      .pack_done          (pack_done),
      .events             (events_pk)
  );

  olv_emit #(
      .Config(Config),
      .rec_t (record_t)
  ) u_emit (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .phase       (phase),
      .phase_start (phase_start),
      .abandon     (abandon),
      .strobe      (strobe),
      .cycle       (cycle),
      .sched       (sched),
      .in_valid    (pk_rec_valid),
      .in_ready    (pk_rec_ready),
      .in_rec      (pk_rec),
      .pack_done   (pack_done),
      .rec_valid   (rec_valid),
      .rec_ready   (rec_ready),
      .rec         (rec),
      .map_done    (map_done),
      .map_status  (done_status),
      .map_count   (map_count),
      .map_abort   (map_abort),
      .deadline_hit(deadline_hit),
      .map_complete(map_complete),
      .done_cycle  (done_cycle),
      .events      (events_emit)
  );

  // Assertions
`ifndef SYNTHESIS
  // Records since the last map_done or map_abort, as the framer counts them
  logic [31:0] records_in_map;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_in_map <= '0;
    end else if (map_done || map_abort) begin
      records_in_map <= '0;
    end else if (rec_valid && rec_ready) begin
      records_in_map <= records_in_map + 32'd1;
    end
  end

  // A deadline abort comes in cycle 2 or later, an abort in cycle 1 is the strobe's
  logic strobe_last;
  logic deadline_aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_last      <= 1'b0;
      deadline_aborted <= 1'b0;
    end else begin
      strobe_last <= fs_strobe;
      if (fs_strobe) begin
        deadline_aborted <= 1'b0;
      end else if (map_abort && !strobe_last) begin
        deadline_aborted <= 1'b1;
      end
    end
  end

  // Request ports open from the cycle after the first strobe that follows initialization
  logic ports_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_open <= 1'b0;
    end else if (fs_strobe && init_done) begin
      ports_open <= 1'b1;
    end
  end

  // Record port
  olv_dba_rec_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> map_abort || (rec_valid && $stable(
      {rec_alloc_id, rec_start, rec_grant, rec_dbru, rec_ploam, rec_profile}
  )));

  olv_dba_done_after_records_a :
  assert property (@(posedge clk) disable iff (!rst_n) map_done |-> !(rec_valid && rec_ready));

  olv_dba_done_abort_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(map_done && map_abort));

  olv_dba_done_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) map_done |=> !map_done);

  // A strobe abort in cycle 1 may meet a deadline abort of one cycle in cycle 2
  olv_dba_abort_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) map_abort |=> !map_abort || $past(
      fs_strobe, 2
  ));

  olv_dba_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_done |-> map_status == 2'(MapNormal) || map_status == 2'(MapFallback));

  olv_dba_fallback_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_done |-> (map_status == 2'(MapFallback)) == deadline_aborted);

  olv_dba_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_done |-> 32'(map_count) == records_in_map);

  // Quiet-window port
  olv_dba_qw_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      qw_valid && !qw_ready |=> qw_valid && $stable(
      {qw_offset, qw_words}
  ));

  olv_dba_qw_rsp_a :
  assert property (@(posedge clk) disable iff (!rst_n) qw_rsp_valid == $past(qw_valid && qw_ready));

  // Hint port
  olv_dba_hint_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      hint_valid && !hint_ready |=> hint_valid && $stable(
      {hint_alloc_id, hint_offset, hint_words}
  ));

  if (Config.build != BuildCo) begin : g_hint_closed
    olv_dba_hint_closed_a :
    assert property (@(posedge clk) !hint_ready);
  end

  // Reset and the first strobe. The check starts at the second edge in reset, because a
  // register whose reset input starts low in simulation sees no falling edge before the first
  // clock edge, and random initial contents are then still visible there.
  olv_dba_reset_closed_a :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !qw_ready && !hint_ready && !pready);

  olv_dba_sync_reset_closed_a :
  assert property (@(posedge clk)
      !rst_sync_n ##1 !rst_sync_n |-> !qw_ready && !hint_ready && !pready);

  olv_dba_ports_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) !ports_open |-> !qw_ready && !hint_ready);

  // Interrupt. The output is registered, so it follows the enabled causes one cycle late.
  logic irq_cause;

  assign irq_cause = (u_cfg.irq_status & u_cfg.irq_enable) != '0;

  olv_dba_irq_cause_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq |-> $past(irq_cause));

  olv_dba_irq_raised_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq_cause |=> irq);
`endif

endmodule
