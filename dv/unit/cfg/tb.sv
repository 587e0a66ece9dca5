// Unit test of olv_cfg on the real SRAMs, checked against a model of the command and PLOAMu rules

module tb;
  import olv_pkg::*;

  localparam int unsigned NumTcont = 16;
  localparam int unsigned NumOnu = 8;
  localparam int unsigned NumProfile = 3;
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned PloamDepth = 4;
  localparam int unsigned FrameCycles = 400;
  localparam int unsigned FixedCycles = 60;
  localparam int unsigned WindowEnd = FrameCycles - 150;
  localparam int unsigned SyncTimeout = 20 * FrameCycles;
  localparam int unsigned NumCounters = 12;
  localparam int unsigned NumRd = 10;
  localparam int unsigned WatchdogCycles = 5_000_000;

  localparam olv_config_t Cfg = '{
      num_tcont: NumTcont,
      num_onu: NumOnu,
      frame_words: 38880,
      num_profile: NumProfile,
      cmd_depth: CmdDepth,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: PloamDepth,
      max_rounds: 4,
      build: BuildCo
  };

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegIrqStatus = 12'h008;
  localparam logic [11:0] RegIrqEnable = 12'h00C;
  localparam logic [11:0] RegArg0 = 12'h010;
  localparam logic [11:0] RegCmdOp = 12'h020;
  localparam logic [11:0] RegCmdResult = 12'h024;
  localparam logic [11:0] RegQuietReq = 12'h028;
  localparam logic [11:0] RegQuietResult = 12'h02C;
  localparam logic [11:0] RegPloamReq = 12'h030;
  localparam logic [11:0] RegFrame = 12'h034;
  localparam logic [11:0] RegRdData0 = 12'h040;
  localparam logic [11:0] RegResume = 12'h068;
  localparam logic [11:0] RegLevel = 12'h06C;
  localparam logic [11:0] RegMapCycles = 12'h070;
  localparam logic [11:0] RegQuantum = 12'h074;
  localparam logic [11:0] RegLiveParam = 12'h078;
  localparam logic [11:0] RegLiveDeadline = 12'h07C;
  localparam logic [11:0] RegLiveOverhead0 = 12'h080;
  localparam logic [11:0] RegCounter0 = 12'h100;

  // Commands and results
  localparam int unsigned OpTcontSet = 1;
  localparam int unsigned OpTcontDel = 2;
  localparam int unsigned OpOnuSet = 3;
  localparam int unsigned OpProfileSet = 4;
  localparam int unsigned OpParamSet = 5;
  localparam int unsigned OpCommit = 6;
  localparam int unsigned OpReadTcont = 7;
  localparam int unsigned OpReadOnu = 8;
  localparam int unsigned ResOk = 0;
  localparam int unsigned ResSlotBusy = 1;
  localparam int unsigned ResNotFound = 2;
  localparam int unsigned ResBadArg = 3;
  localparam int unsigned EvQuiet = 6;
  localparam int unsigned CntCmdRefused = 11;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // APB
  logic                                       psel = 1'b0;
  logic                                       penable = 1'b0;
  logic                                       pwrite = 1'b0;
  logic          [           11:0]            paddr = '0;
  logic          [           31:0]            pwdata = '0;
  logic          [           31:0]            prdata;
  logic                                       pready;
  logic                                       pslverr;

  // Frame sequence, played by the testbench
  phase_e                                     phase;
  logic                                       phase_start;
  logic                                       strobe;
  logic          [     FrameW-1:0]            frame;
  map_status_e                                last_map;
  logic                                       init_done;
  logic                                       drained;
  logic                                       commit_pending;
  logic                                       commit_done;

  // SRAM requests
  logic          [     TcReqs-1:0]            tc_valid;
  tc_req_t       [     TcReqs-1:0]            tc_req;
  logic          [     TcReqs-1:0]            tc_gnt;
  logic          [     TcReqs-1:0]            tc_rvalid;
  tc_entry_t                                  tc_rdata;
  logic          [    OnuReqs-1:0]            onu_valid;
  onu_req_t      [    OnuReqs-1:0]            onu_req;
  logic          [    OnuReqs-1:0]            onu_gnt;
  logic          [    OnuReqs-1:0]            onu_rvalid;
  onu_entry_t                                 onu_rdata;
  logic                                       csw_tc_valid;
  tc_req_t                                    csw_tc_req;
  logic                                       cmd_tc_valid;
  tc_req_t                                    cmd_tc_req;
  logic                                       csw_onu_valid;
  onu_req_t                                   csw_onu_req;
  logic                                       cmd_onu_valid;
  onu_req_t                                   cmd_onu_req;

  // Other ports
  sched_t                                     sched;
  logic          [MaxProfiles-1:0][WordW-1:0] overhead;
  logic          [       OnuW-1:0]            sw_ploam_onu = '0;
  logic                                       sw_ploam_pending;
  logic                                       sw_ploam_charge = 1'b0;
  logic                                       sw_ploam_fixed = 1'b0;
  logic          [       OnuW-1:0]            pk_ploam_onu = '0;
  logic                                       pk_ploam_charged;
  logic                                       pk_ploam_charged_fixed;
  logic                                       apb_qw_valid;
  quiet_req_t                                 apb_qw_req;
  logic                                       apb_qw_done = 1'b0;
  quiet_status_e                              apb_qw_status = QuietAccepted;
  events_t       [            4:0]            events = '0;
  logic                                       map_complete = 1'b0;
  logic          [     CycleW-1:0]            done_cycle = '0;
  logic                                       quantum_valid = 1'b0;
  logic          [   QuantumW-1:0]            quantum_first = '0;
  logic          [   QuantumW-1:0]            level = '0;
  logic          [      SlotW-1:0]            resume = '0;
  logic                                       irq;

  olv_cfg #(
      .Config(Cfg)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .drained               (drained),
      .commit_pending        (commit_pending),
      .commit_done           (commit_done),
      .csw_tc_valid          (csw_tc_valid),
      .csw_tc_req            (csw_tc_req),
      .csw_tc_gnt            (tc_gnt[TcReqCfgSweep]),
      .csw_tc_rvalid         (tc_rvalid[TcReqCfgSweep]),
      .cmd_tc_valid          (cmd_tc_valid),
      .cmd_tc_req            (cmd_tc_req),
      .cmd_tc_gnt            (tc_gnt[TcReqCmd]),
      .cmd_tc_rvalid         (tc_rvalid[TcReqCmd]),
      .tc_rdata              (tc_rdata),
      .csw_onu_valid         (csw_onu_valid),
      .csw_onu_req           (csw_onu_req),
      .csw_onu_gnt           (onu_gnt[OnuReqCfgSweep]),
      .csw_onu_rvalid        (onu_rvalid[OnuReqCfgSweep]),
      .cmd_onu_valid         (cmd_onu_valid),
      .cmd_onu_req           (cmd_onu_req),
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
      .events_rpt            (events[0]),
      .events_hint           (events[1]),
      .events_sweep          (events[2]),
      .events_pk             (events[3]),
      .events_emit           (events[4]),
      .map_complete          (map_complete),
      .done_cycle            (done_cycle),
      .quantum_valid         (quantum_valid),
      .quantum_first         (quantum_first),
      .level                 (level),
      .resume                (resume),
      .turn_open             (1'b0),
      .round_unfinished      (1'b0),
      .irq                   (irq)
  );

  olv_mem #(
      .Config(Cfg)
  ) u_mem (
      .clk       (clk),
      .rst_n     (rst_n),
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

  int unsigned errors = 0;

  task automatic fail(input string text);
    errors++;
    $error("%0t: %s", $time, text);
  endtask

  // Fixed sweep, played by the testbench: every slot's T-CONT entry, then the entry of its ONU, as
  // the PLOAMu table expects to see them

  int unsigned            sweep_slot = 0;
  int unsigned            sweep_landed = 0;
  int unsigned            sweep_onu_sent = 0;
  int unsigned            sweep_onu_back = 0;
  logic        [OnuW-1:0] sweep_onu           [NumTcont];
  bit                     sweep_done;
  bit                     sweep_scan_q = 1'b0;

  assign sweep_done = (sweep_onu_back == NumTcont);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || phase != PhFixed) begin
      sweep_slot     <= 0;
      sweep_landed   <= 0;
      sweep_onu_sent <= 0;
      sweep_onu_back <= 0;
    end else begin
      if (tc_valid[TcReqSweep] && tc_gnt[TcReqSweep]) sweep_slot <= sweep_slot + 1;
      if (tc_rvalid[TcReqSweep]) begin
        sweep_onu[sweep_landed] <= tc_rdata.live.onu;
        sweep_landed <= sweep_landed + 1;
      end
      if (onu_valid[OnuReqSweep] && onu_gnt[OnuReqSweep]) sweep_onu_sent <= sweep_onu_sent + 1;
      // A stolen read from before the sweep may still land in its first cycles
      if (onu_rvalid[OnuReqSweep] && sweep_onu_back < sweep_onu_sent) begin
        sweep_onu_back <= sweep_onu_back + 1;
      end
    end
  end

  // The table withdraws in the cycle after the phase leaves the fixed sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_scan_q <= 1'b0;
    end else begin
      if (sweep_scan_q && phase inside {PhAssured, PhDone}) m_fixed_end();
      sweep_scan_q <= (phase == PhFixed);
    end
  end

  // Frame timing and the sequence the frame sequencer would play

  int unsigned cyc_in_frame = 0;
  int unsigned frame_idx = 0;
  int unsigned drain_hold = 0;
  int unsigned hold_count;
  int unsigned fixed_count;
  int unsigned commit_cycles;
  int unsigned last_commit_cycles = 0;
  int unsigned strobes_in_commit = 0;
  bit          restart;
  bit          random_outcome = 1'b0;
  map_status_e next_outcome = MapNone;

  always @(posedge clk) begin
    cyc_in_frame <= (cyc_in_frame == FrameCycles - 1) ? 0 : cyc_in_frame + 1;
    if (cyc_in_frame == FrameCycles - 1) frame_idx <= frame_idx + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase         <= PhInit;
      phase_start   <= 1'b1;
      strobe        <= 1'b0;
      frame         <= '0;
      last_map      <= MapNone;
      restart       <= 1'b0;
      hold_count    <= 0;
      fixed_count   <= 0;
      commit_cycles <= 0;
    end else begin
      phase_start <= 1'b0;
      strobe      <= 1'b0;
      if (phase == PhCommit) commit_cycles <= commit_cycles + 1;

      if (cyc_in_frame == 0 && init_done) begin
        map_status_e outcome;
        outcome = random_outcome ? map_status_e'($urandom_range(2, 0)) : next_outcome;
        strobe   <= 1'b1;
        frame    <= FrameW'(frame_idx);
        last_map <= outcome;
        m_strobe(outcome);
        if (phase == PhCommit && !commit_done) begin
          restart <= 1'b1;
          strobes_in_commit++;
        end else begin
          phase       <= PhDrain;
          phase_start <= 1'b1;
          hold_count  <= drain_hold;
        end
      end else begin
        unique case (phase)
          PhInit: begin
            if (init_done) begin
              phase       <= PhIdle;
              phase_start <= 1'b1;
            end
          end
          PhDrain: begin
            if (!phase_start) begin
              if (hold_count != 0) begin
                hold_count <= hold_count - 1;
              end else if (drained) begin
                phase         <= commit_pending ? PhCommit : PhFixed;
                phase_start   <= 1'b1;
                fixed_count   <= 0;
                commit_cycles <= 0;
              end
            end
          end
          PhCommit: begin
            if (commit_done) begin
              last_commit_cycles = commit_cycles;
              phase       <= restart ? PhDrain : PhFixed;
              phase_start <= 1'b1;
              restart     <= 1'b0;
              hold_count  <= 0;
              fixed_count <= 0;
            end
          end
          PhFixed: begin
            if (fixed_count >= FixedCycles && sweep_done) begin
              phase       <= PhDone;
              phase_start <= 1'b1;
            end else begin
              fixed_count <= fixed_count + 1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Other SRAM requesters: random reads that steal cycles, the state preload and the readback

  bit                      steal = 1'b1;
  int unsigned             steal_percent = 40;
  logic                    steal_tc0;
  logic                    steal_tc1;
  logic                    steal_onu;
  logic        [SlotW-1:0] steal_slot;
  logic        [ OnuW-1:0] steal_onu_index;
  logic                    preload_valid = 1'b0;
  tc_req_t                 preload_req = '0;
  logic                    peek_tc_valid = 1'b0;
  tc_req_t                 peek_tc_req = '0;
  logic                    peek_onu_valid = 1'b0;
  onu_req_t                peek_onu_req = '0;
  bit                      peek_active = 1'b0;
  bit                      blind_hold = 1'b0;
  tc_entry_t               peek_tc_data          [$];
  onu_entry_t              peek_onu_data         [$];

  always @(posedge clk) begin
    steal_tc0       <= steal && ($urandom_range(99, 0) < steal_percent);
    steal_tc1       <= steal && ($urandom_range(99, 0) < steal_percent);
    steal_onu       <= steal && ($urandom_range(99, 0) < steal_percent);
    steal_slot      <= SlotW'($urandom_range(NumTcont - 1, 0));
    steal_onu_index <= OnuW'($urandom_range(NumOnu - 1, 0));
  end

  always_comb begin
    tc_valid = '0;
    tc_req = '0;
    // Steals rewrite the status and hint lanes with what they hold. They stop while the packer port
    // peeks, since a read beside a blind write does not see those lanes, and until the
    // initialization sweep, which writes those lanes too, has ended.
    tc_valid[TcReqIntake] = preload_valid || (steal_tc0 && !peek_active && init_done && !blind_hold);
    tc_req[TcReqIntake] = '{
        lane_we: TcLanes'(1) << (LaneStat0 + 32'(steal_slot[0])),
        slot: steal_slot,
        wdata: '0
    };
    tc_req[TcReqIntake].wdata.stat = m_stat[steal_slot];
    if (preload_valid) begin
      tc_req[TcReqIntake] = preload_req;
      tc_req[TcReqIntake].lane_we &= ~(TcLanes'(1) << LaneState);
    end
    tc_valid[TcReqHint] = steal_tc1 && !peek_active && init_done && !blind_hold;
    tc_req[TcReqHint] = '{
        lane_we: TcLanes'(1) << (LaneHint0 + 32'(steal_slot[1:0])),
        slot: steal_slot ^ SlotW'(1),
        wdata: '0
    };
    tc_req[TcReqHint].wdata.hint = m_hint[steal_slot^SlotW'(1)];
    tc_valid[TcReqCfgSweep] = csw_tc_valid;
    tc_req[TcReqCfgSweep] = csw_tc_req;
    tc_valid[TcReqSweep] = (phase == PhFixed) && (sweep_slot < NumTcont) && !peek_active &&
        !preload_valid;
    tc_req[TcReqSweep] = '{lane_we: '0, slot: SlotW'(sweep_slot), wdata: '0};
    tc_valid[TcReqPack] = peek_tc_valid || preload_valid;
    tc_req[TcReqPack] = peek_tc_req;
    if (preload_valid) begin
      tc_req[TcReqPack] = preload_req;
      tc_req[TcReqPack].lane_we = TcLanes'(1) << LaneState;
    end
    tc_valid[TcReqCmd] = cmd_tc_valid;
    tc_req[TcReqCmd] = cmd_tc_req;

    // The ONU sweep port may only be busy while the configuration sweep is not
    onu_valid = '0;
    onu_req = '0;
    onu_valid[OnuReqCfgSweep] = csw_onu_valid;
    onu_req[OnuReqCfgSweep] = csw_onu_req;
    if (phase == PhFixed) begin
      onu_valid[OnuReqSweep] = (sweep_onu_sent < sweep_landed) && !csw_onu_valid && !peek_active;
      onu_req[OnuReqSweep]   = '{lane_we: '0, onu: sweep_onu[sweep_onu_sent], wdata: '0};
    end else begin
      onu_valid[OnuReqSweep] = steal_onu && !csw_onu_valid && !peek_active;
      onu_req[OnuReqSweep]   = '{lane_we: '0, onu: steal_onu_index, wdata: '0};
    end
    onu_valid[OnuReqPack] = peek_onu_valid;
    onu_req[OnuReqPack] = peek_onu_req;
    onu_valid[OnuReqCmd] = cmd_onu_valid;
    onu_req[OnuReqCmd] = cmd_onu_req;
  end

  always @(negedge clk) begin
    if (tc_rvalid[TcReqPack]) peek_tc_data.push_back(tc_rdata);
    if (onu_rvalid[OnuReqPack]) peek_onu_data.push_back(onu_rdata);
  end

  task automatic tick(input int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Reads every T-CONT and ONU slot through the packer ports
  task automatic peek_all(output tc_entry_t tc_entries[NumTcont],
                          output onu_entry_t onu_entries[NumOnu]);
    peek_tc_data.delete();
    peek_onu_data.delete();
    peek_active = 1'b1;
    tick();
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      peek_tc_valid = 1'b1;
      peek_tc_req   = '{lane_we: '0, slot: SlotW'(slot), wdata: '0};
      @(negedge clk);
      while (!tc_gnt[TcReqPack]) @(negedge clk);
      tick();
    end
    peek_tc_valid = 1'b0;
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      peek_onu_valid = 1'b1;
      peek_onu_req   = '{lane_we: '0, onu: OnuW'(onu), wdata: '0};
      @(negedge clk);
      while (!onu_gnt[OnuReqPack]) @(negedge clk);
      tick();
    end
    peek_onu_valid = 1'b0;
    tick(ReadLatency + 1);
    peek_active = 1'b0;
    if (peek_tc_data.size() != NumTcont || peek_onu_data.size() != NumOnu) begin
      fail($sformatf(
           "readback returned %0d and %0d entries", peek_tc_data.size(), peek_onu_data.size()));
    end
    for (int unsigned slot = 0; slot < NumTcont; slot++) tc_entries[slot] = peek_tc_data[slot];
    for (int unsigned onu = 0; onu < NumOnu; onu++) onu_entries[onu] = peek_onu_data[onu];
  endtask

  // Model of the tables, the command queue and the PLOAMu table

  typedef struct {
    int unsigned op;
    logic [31:0] arg[4];
  } command_t;

  typedef struct {
    bit present;
    bit armed;
    bit charged;
    bit fixed;
    bit renewed;
  } ploam_entry_t;

  tc_conf_t                     m_shadow        [NumTcont];
  tc_conf_t                     m_live          [NumTcont];
  tc_state_t                    m_state         [NumTcont];
  stat_rec_t    [          1:0] m_stat          [NumTcont];
  hint_rec_t    [HintSlots-1:0] m_hint          [NumTcont];
  onu_conf_t                    m_onu_shadow    [  NumOnu];
  onu_conf_t                    m_onu_live      [  NumOnu];
  sched_t                       m_sched_shadow;
  sched_t                       m_sched_live;
  logic         [    WordW-1:0] m_ovh_shadow    [       4];
  logic         [    WordW-1:0] m_ovh_live      [       4];
  logic         [         31:0] m_rd            [   NumRd];
  bit                           m_read_done;
  bit                           m_read_found;
  int unsigned                  m_result;
  int unsigned                  m_executed;
  int unsigned                  m_refused;
  int unsigned                  m_result_count  [       4];
  command_t                     mq              [       $];
  int unsigned                  lag;
  ploam_entry_t                 m_ploam         [  NumOnu];
  int unsigned                  m_commits;
  int unsigned                  m_withdrawn = 0;

  function automatic tc_state_t m_reset_state(input int unsigned slot);
    tc_state_t state;
    state = '0;
    state.poll_age = PollW'(slot % 8);
    return state;
  endfunction

  function automatic void m_reset();
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      m_shadow[slot] = '0;
      m_live[slot]   = '0;
      m_state[slot]  = m_reset_state(slot);
      m_stat[slot]   = '0;
      m_hint[slot]   = '0;
    end
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      m_onu_shadow[onu] = '0;
      m_onu_live[onu]   = '0;
      m_ploam[onu]      = '{0, 0, 0, 0, 0};
    end
    m_sched_shadow = '{min_grant: 16, poll_interval: 8, deadline: 34000};
    m_sched_live   = m_sched_shadow;
    for (int unsigned profile = 0; profile < 4; profile++) begin
      m_ovh_shadow[profile] = '0;
      m_ovh_live[profile]   = '0;
    end
    for (int unsigned word = 0; word < NumRd; word++) m_rd[word] = '0;
    m_read_done  = 0;
    m_read_found = 0;
    m_result     = 0;
    m_executed   = 0;
    m_refused    = 0;
    mq.delete();
    lag = 0;
  endfunction

  function automatic logic [31:0] m_conf_word(input tc_conf_t conf);
    return {4'b0, conf.valid, conf.hint_en, conf.src, conf.onu, 2'b0, conf.alloc_id};
  endfunction

  function automatic void m_finish(input int unsigned result);
    m_result   = result;
    m_executed = (m_executed + 1) % 256;
    if (result != ResOk) m_refused++;
    m_result_count[result]++;
    lag++;
  endfunction

  function automatic void m_execute(input command_t command);
    int unsigned result;
    int unsigned alloc;
    int unsigned slot;
    int unsigned onu;
    int unsigned value;
    result = ResOk;
    alloc  = command.arg[0][13:0];
    slot   = alloc % NumTcont;
    unique case (command.op)
      OpTcontSet: begin
        onu = command.arg[0][23:16];
        if (onu >= NumOnu || command.arg[0][25:24] == 3 ||
            command.arg[3][15:0] < (command.arg[1][23:0] + 255) / 256) begin
          result = ResBadArg;
        end else if (m_shadow[slot].valid && m_shadow[slot].alloc_id != alloc) begin
          result = ResSlotBusy;
        end else begin
          m_shadow[slot] = '{
              valid: 1'b1,
              alloc_id: AllocW'(alloc),
              onu: OnuW'(onu),
              src: src_e'(command.arg[0][25:24]),
              hint_en: command.arg[0][26],
              fixed_rate: command.arg[1][23:0],
              assured_rate: command.arg[2][23:0],
              max_words: command.arg[3][15:0],
              weight: command.arg[3][23:16]
          };
        end
      end
      OpTcontDel: begin
        if (!(m_shadow[slot].valid && m_shadow[slot].alloc_id == alloc)) begin
          result = ResNotFound;
        end else begin
          m_shadow[slot].valid = 1'b0;
        end
      end
      OpOnuSet: begin
        onu = command.arg[0][7:0];
        if (onu >= NumOnu || command.arg[0][9:8] >= NumProfile) begin
          result = ResBadArg;
        end else begin
          m_onu_shadow[onu] = '{active: command.arg[0][16], profile: command.arg[0][9:8]};
        end
      end
      OpProfileSet: begin
        if (command.arg[0][1:0] >= NumProfile) result = ResBadArg;
        else m_ovh_shadow[command.arg[0][1:0]] = command.arg[1][15:0];
      end
      OpParamSet: begin
        value = command.arg[1];
        unique case (command.arg[0][1:0])
          0: begin
            if (value < 1 || value > 65535) result = ResBadArg;
            else m_sched_shadow.min_grant = WordW'(value);
          end
          1: begin
            if (value < 1 || value > 255) result = ResBadArg;
            else m_sched_shadow.poll_interval = PollW'(value);
          end
          2: begin
            if (value < 1 || value > 35000) result = ResBadArg;
            else m_sched_shadow.deadline = CycleW'(value);
          end
          default: result = ResBadArg;
        endcase
      end
      OpReadTcont: begin
        m_rd[0] = m_conf_word(m_shadow[slot]);
        m_rd[1] = 32'(m_shadow[slot].fixed_rate);
        m_rd[2] = 32'(m_shadow[slot].assured_rate);
        m_rd[3] = {8'b0, m_shadow[slot].weight, m_shadow[slot].max_words};
        m_rd[4] = m_conf_word(m_live[slot]);
        m_rd[5] = 32'(m_live[slot].fixed_rate);
        m_rd[6] = 32'(m_live[slot].assured_rate);
        m_rd[7] = {8'b0, m_live[slot].weight, m_live[slot].max_words};
        m_rd[8] = {m_state[slot].grant, m_state[slot].demand};
        m_rd[9] = 32'(signed'(m_state[slot].deficit));
        if (!((m_shadow[slot].valid && m_shadow[slot].alloc_id == alloc) ||
              (m_live[slot].valid && m_live[slot].alloc_id == alloc))) begin
          result = ResNotFound;
        end
        m_read_done  = 1;
        m_read_found = (result == ResOk);
      end
      OpReadOnu: begin
        onu = command.arg[0][7:0];
        if (onu >= NumOnu) begin
          result = ResBadArg;
        end else begin
          m_rd[0] = {
            21'b0,
            m_onu_live[onu].profile,
            m_onu_live[onu].active,
            5'b0,
            m_onu_shadow[onu].profile,
            m_onu_shadow[onu].active
          };
        end
        m_read_done  = 1;
        m_read_found = (result == ResOk);
      end
      default: ;
    endcase
    m_finish(result);
  endfunction

  function automatic void m_commit();
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      if (m_shadow[slot].valid != m_live[slot].valid ||
          m_shadow[slot].alloc_id != m_live[slot].alloc_id ||
          m_shadow[slot].onu != m_live[slot].onu || m_shadow[slot].src != m_live[slot].src) begin
        m_state[slot] = m_reset_state(slot);
      end
      m_live[slot] = m_shadow[slot];
    end
    for (int unsigned onu = 0; onu < NumOnu; onu++) m_onu_live[onu] = m_onu_shadow[onu];
    m_sched_live = m_sched_shadow;
    for (int unsigned profile = 0; profile < 4; profile++) begin
      m_ovh_live[profile] = m_ovh_shadow[profile];
    end
    m_commits++;
  endfunction

  // Commands with no COMMIT ahead of them run at once
  function automatic void m_run();
    while (mq.size() != 0 && mq[0].op != OpCommit) m_execute(mq.pop_front());
  endfunction

  function automatic void m_push(input command_t command);
    if (command.op == OpReadTcont || command.op == OpReadOnu) begin
      m_read_done  = 0;
      m_read_found = 0;
    end
    mq.push_back(command);
    m_run();
  endfunction

  function automatic void m_strobe(input map_status_e outcome);
    int last;
    last = -1;
    for (int index = 0; index < mq.size(); index++) begin
      if (mq[index].op == OpCommit) last = index;
    end
    for (int index = 0; index <= last; index++) begin
      command_t command;
      command = mq.pop_front();
      if (command.op == OpCommit) begin
        if (index == last) m_commit();
        m_finish(ResOk);
      end else begin
        m_execute(command);
      end
    end
    m_run();

    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      if (m_ploam[onu].charged) begin
        if (outcome == MapNormal || (outcome == MapFallback && m_ploam[onu].fixed)) begin
          m_ploam[onu] = '{0, 0, 0, 0, 0};
        end else begin
          m_ploam[onu].charged = 0;
          m_ploam[onu].fixed   = 0;
        end
      end
      m_ploam[onu].armed   = m_ploam[onu].present;
      m_ploam[onu].renewed = 0;
    end
  endfunction

  // T-CONT that can open a burst, by the kinds the PLOAMu rules list
  function automatic bit m_opener(input tc_conf_t conf);
    bit hinted;
    hinted = (Cfg.build == BuildCo) && conf.hint_en && (conf.assured_rate != 0 || conf.weight != 0);
    return conf.valid && (conf.src == SrcReport || conf.fixed_rate != 0 ||
                          (conf.max_words != 0 && (conf.src == SrcMonitor || hinted)));
  endfunction

  function automatic bit m_eligible(input int unsigned onu);
    bit found;
    found = 0;
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      found |= m_opener(m_live[slot]) && (m_live[slot].onu == OnuW'(onu));
    end
    return found && m_onu_live[onu].active;
  endfunction

  // End of a fixed sweep: pending requests of ONUs with no T-CONT that can open a burst are
  // withdrawn
  function automatic void m_fixed_end();
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      if (m_ploam[onu].present && m_ploam[onu].armed && !m_ploam[onu].charged &&
          !m_ploam[onu].renewed && !m_eligible(
              onu
          )) begin
        m_ploam[onu] = '{0, 0, 0, 0, 0};
        m_withdrawn++;
      end
    end
  endfunction

  function automatic bit m_ploam_request(input int unsigned onu);
    int unsigned used;
    used = 0;
    for (int unsigned index = 0; index < NumOnu; index++) used += m_ploam[index].present;
    if (onu >= NumOnu) return 0;
    if (m_ploam[onu].present) begin
      if (m_ploam[onu].armed) m_ploam[onu].renewed = 1;
      return 1;
    end
    if (used == PloamDepth) return 0;
    m_ploam[onu] = '{1, 0, 0, 0, 0};
    return 1;
  endfunction

  function automatic bit m_ploam_pending(input int unsigned onu);
    return m_ploam[onu].present && m_ploam[onu].armed && !m_ploam[onu].charged;
  endfunction

  // APB

  int unsigned access_cycle;

  // Starts at one time unit after a rising edge and returns at the same point
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit error);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    tick();
    penable = 1'b1;
    @(negedge clk);
    access_cycle = cyc_in_frame;
    rdata = prdata;
    error = pslverr;
    if (pready !== 1'b1) fail($sformatf("pready low in the access phase to 0x%03x", addr));
    tick();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_error = 1'b0);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, rdata, error);
    if (error !== expect_error) begin
      fail($sformatf(
           "write 0x%03x = 0x%08x: pslverr %0d, expected %0d", addr, data, error, expect_error));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, '0, data, error);
    if (error) fail($sformatf("read 0x%03x: pslverr", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read_reg(addr, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf("0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)", addr, data, value, mask
           ));
    end
  endtask

  // Waits so that the access phase of the next APB transfer lands in the given frame cycle
  task automatic align(input int unsigned cycle);
    while (cyc_in_frame != (cycle + FrameCycles - 1) % FrameCycles) tick();
  endtask

  task automatic set_args(input logic [31:0] arg0, input logic [31:0] arg1, input logic [31:0] arg2,
                          input logic [31:0] arg3);
    write_reg(RegArg0, arg0);
    write_reg(RegArg0 + 4, arg1);
    write_reg(RegArg0 + 8, arg2);
    write_reg(RegArg0 + 12, arg3);
  endtask

  // Status count as the DUT shows it, to wait until it has caught up with the model
  task automatic queue_count(output int unsigned count);
    logic [31:0] data;
    read_reg(RegStatus, data);
    count = data[4:2];
  endtask

  task automatic sync();
    int unsigned count;
    int unsigned waited;
    waited = 0;
    queue_count(count);
    while (count != mq.size()) begin
      tick(4);
      waited += 6;
      if (waited > SyncTimeout) begin
        fail($sformatf("queue holds %0d commands, model %0d", count, mq.size()));
        return;
      end
      queue_count(count);
    end
    lag = 0;
  endtask

  // Pushes the command whose arguments are already in CMD_ARG0..3
  task automatic push_op(input int unsigned op, input logic [31:0] arg0, input logic [31:0] arg1,
                         input logic [31:0] arg2, input logic [31:0] arg3);
    command_t command;
    bit legal;
    bit expect_error;
    logic [31:0] rdata;
    bit error;
    legal = (op >= 1 && op <= 8);

    // The DUT may still hold commands the model has run, so push only when full is certain
    if (legal && mq.size() < CmdDepth && mq.size() + lag >= CmdDepth) sync();
    expect_error = !legal || (mq.size() == CmdDepth);
    apb(1'b1, RegCmdOp, 32'(op), rdata, error);
    if (error !== expect_error) begin
      fail($sformatf(
           "push of op %0d: pslverr %0d, expected %0d (model queue %0d)",
           op,
           error,
           expect_error,
           mq.size()
           ));
    end
    if (!expect_error) begin
      command.op = op;
      command.arg[0] = arg0;
      command.arg[1] = arg1;
      command.arg[2] = arg2;
      command.arg[3] = arg3;
      m_push(command);
    end
  endtask

  task automatic cmd(input int unsigned op, input logic [31:0] arg0 = '0,
                     input logic [31:0] arg1 = '0, input logic [31:0] arg2 = '0,
                     input logic [31:0] arg3 = '0);
    set_args(arg0, arg1, arg2, arg3);
    push_op(op, arg0, arg1, arg2, arg3);
  endtask

  // Runs one command to completion and checks its result against the model
  task automatic cmd_check(input int unsigned op, input logic [31:0] arg0 = '0,
                           input logic [31:0] arg1 = '0, input logic [31:0] arg2 = '0,
                           input logic [31:0] arg3 = '0, input int expect_result = -1);
    logic [31:0] data;
    cmd(op, arg0, arg1, arg2, arg3);
    sync();
    read_reg(RegCmdResult, data);
    if (data[1:0] != m_result || data[15:8] != m_executed) begin
      fail($sformatf(
           "op %0d: CMD_RESULT 0x%08x, model result %0d count %0d", op, data, m_result, m_executed
           ));
    end
    if (expect_result >= 0 && m_result != expect_result) begin
      fail($sformatf(
           "op %0d: model gives result %0d where the case needs %0d", op, m_result, expect_result));
    end
  endtask

  function automatic logic [31:0] tcont_arg0(input int unsigned alloc, input int unsigned onu,
                                             input int unsigned src, input bit hint_en);
    return {5'b0, hint_en, 2'(src), 8'(onu), 2'b0, 14'(alloc)};
  endfunction

  function automatic logic [31:0] limit_arg(input int unsigned max_words,
                                            input int unsigned weight);
    return {8'b0, 8'(weight), 16'(max_words)};
  endfunction

  // Comparison of the DUT with the model

  // Waits for a quiet stretch of a frame in which the DUT has run everything the model has. With
  // same_frame set, that must happen in the frame the check starts in, so that a commit or a
  // command landing a frame late is caught rather than waited for.
  task automatic quiesce(input string where, input bit same_frame);
    int unsigned count;
    int unsigned start_frame;
    start_frame = frame_idx;
    forever begin
      while (!(phase inside {PhDone, PhIdle}) || cyc_in_frame >= WindowEnd || cyc_in_frame < 2) begin
        tick();
      end
      if (same_frame && frame_idx != start_frame) begin
        fail($sformatf("%s: no quiet window in the frame of the check", where));
      end
      // Commands starved of the T-CONT port by the fixed sweep may still be finishing
      queue_count(count);
      for (
          int tries = 0; tries < 16 && count != mq.size() && cyc_in_frame < WindowEnd; tries++
      ) begin
        queue_count(count);
      end
      if (count == mq.size() && cyc_in_frame < WindowEnd) break;
      if (same_frame) begin
        fail($sformatf("%s: queue holds %0d commands, model %0d", where, count, mq.size()));
        same_frame = 0;
      end
      sync();
    end
    lag = 0;
  endtask

  task automatic check_all(input string where, input bit same_frame = 1'b1);
    tc_entry_t         tc_entries [NumTcont];
    onu_entry_t        onu_entries[  NumOnu];
    logic       [31:0] data;
    bit                has_commit;

    quiesce(where, same_frame);
    peek_all(tc_entries, onu_entries);
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      if (tc_entries[slot].shadow !== m_shadow[slot]) begin
        fail(
            $sformatf(
            "%s: slot %0d shadow %p, model %p", where, slot, tc_entries[slot].shadow, m_shadow[slot]
            ));
      end
      if (tc_entries[slot].live !== m_live[slot]) begin
        fail($sformatf(
             "%s: slot %0d live %p, model %p", where, slot, tc_entries[slot].live, m_live[slot]));
      end
      if (tc_entries[slot].state !== m_state[slot]) begin
        fail($sformatf(
             "%s: slot %0d state %p, model %p", where, slot, tc_entries[slot].state, m_state[slot]
             ));
      end
      if (tc_entries[slot].stat !== m_stat[slot] || tc_entries[slot].hint !== m_hint[slot]) begin
        fail($sformatf("%s: slot %0d status or hint lanes differ from the model", where, slot));
      end
    end
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      if (onu_entries[onu].shadow !== m_onu_shadow[onu] ||
          onu_entries[onu].live !== m_onu_live[onu] || onu_entries[onu].list !== '0) begin
        fail($sformatf(
             "%s: ONU %0d entry %p, model shadow %p live %p",
             where,
             onu,
             onu_entries[onu],
             m_onu_shadow[onu],
             m_onu_live[onu]
             ));
      end
    end

    if (sched !== m_sched_live)
      fail($sformatf("%s: sched %p, model %p", where, sched, m_sched_live));
    for (int unsigned profile = 0; profile < 4; profile++) begin
      if (overhead[profile] !== m_ovh_live[profile]) begin
        fail($sformatf(
             "%s: overhead %0d is %0d, model %0d",
             where,
             profile,
             overhead[profile],
             m_ovh_live[profile]
             ));
      end
      expect_reg(RegLiveOverhead0 + 12'(4 * profile), 32'(m_ovh_live[profile]));
    end
    expect_reg(RegLiveParam, {8'b0, m_sched_live.poll_interval, m_sched_live.min_grant});
    expect_reg(RegLiveDeadline, 32'(m_sched_live.deadline));

    has_commit = 0;
    foreach (mq[index]) has_commit |= (mq[index].op == OpCommit);
    expect_reg(RegStatus, {24'b0, 1'b0, m_read_found, m_read_done, 3'(mq.size()), has_commit, 1'b1
               });
    expect_reg(RegCmdResult, {16'b0, 8'(m_executed), 6'b0, 2'(m_result)});
    expect_reg(RegCounter0 + 12'(4 * CntCmdRefused), (m_refused > 65535) ? 65535 : m_refused);
    for (int unsigned word = 0; word < NumRd; word++) begin
      expect_reg(RegRdData0 + 12'(4 * word), m_rd[word]);
    end
  endtask

  // Writes random state, status and hint lanes into every slot in the next fixed phase, the state
  // through the packer port beside the blind write of the rest
  task automatic preload();
    int unsigned count;

    // A queued read still to run would see the new state where the model saw the old one
    forever begin
      while (!(phase == PhFixed && fixed_count >= 4 && fixed_count < 20)) tick();
      queue_count(count);
      if (count == mq.size()) break;
      tick(FixedCycles);
    end
    lag = 0;
    blind_hold = 1'b1;
    tick(ReadLatency + 1);
    for (int unsigned slot = 0; slot < NumTcont; slot++) begin
      tc_entry_t entry;
      entry = '0;
      entry.state = tc_state_t'({
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      });
      entry.stat = {$urandom(), $urandom(), $urandom(), $urandom()};
      entry.hint = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      preload_valid = 1'b1;
      preload_req = '{
          lane_we: ~((TcLanes'(1) << LaneShadow) | (TcLanes'(1) << LaneLive)),
          slot: SlotW'(slot),
          wdata: entry
      };
      @(negedge clk);
      if (!tc_gnt[TcReqIntake] || !tc_gnt[TcReqPack]) fail("preload write not granted");
      tick();
      m_state[slot] = entry.state;
      m_stat[slot]  = entry.stat;
      m_hint[slot]  = entry.hint;
    end
    preload_valid = 1'b0;
    tick(ReadLatency + 1);
    blind_hold = 1'b0;
  endtask

  task automatic wait_strobe();
    @(posedge strobe);
    tick();
  endtask

  task automatic wait_frames(input int unsigned frames);
    repeat (frames) wait_strobe();
  endtask

  // Sweep side of the PLOAMu table: compare every ONU with the model
  task automatic check_ploam(input string where);
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      // The model takes the strobe one cycle ahead of the table
      while (cyc_in_frame == 1) tick();
      sw_ploam_onu = OnuW'(onu);
      pk_ploam_onu = OnuW'(onu);
      @(negedge clk);
      if (sw_ploam_pending !== m_ploam_pending(onu)) begin
        fail(
            $sformatf(
            "%s: ONU %0d pending %0d, model %0d", where, onu, sw_ploam_pending, m_ploam_pending(onu)
            ));
      end
      if (pk_ploam_charged !== (m_ploam[onu].present && m_ploam[onu].charged) ||
          pk_ploam_charged_fixed !== (m_ploam[onu].present && m_ploam[onu].charged &&
                                      m_ploam[onu].fixed)) begin
        fail($sformatf(
             "%s: ONU %0d charged %0d/%0d, model %0d/%0d",
             where,
             onu,
             pk_ploam_charged,
             pk_ploam_charged_fixed,
             m_ploam[onu].charged,
             m_ploam[onu].fixed
             ));
      end
      tick();
    end
  endtask

  task automatic ploam_request(input int unsigned onu);
    logic [31:0] rdata;
    bit error;
    bit expect_ok;
    apb(1'b1, RegPloamReq, 32'(onu), rdata, error);
    expect_ok = m_ploam_request(onu);
    if (error !== !expect_ok) begin
      fail(
          $sformatf(
          "PLOAM_REQ %0d in cycle %0d: pslverr %0d, model %0d", onu, access_cycle, error, !expect_ok
          ));
    end
  endtask

  task automatic ploam_charge(input int unsigned onu, input bit fixed);
    sw_ploam_onu = OnuW'(onu);
    sw_ploam_charge = 1'b1;
    sw_ploam_fixed = fixed;
    tick();
    sw_ploam_charge = 1'b0;
    sw_ploam_fixed = 1'b0;
    m_ploam[onu].charged = 1;
    m_ploam[onu].fixed = fixed;
  endtask

  // Reset in the middle of anything, released one time unit after a rising edge
  task automatic apply_reset(input int unsigned cycles);
    #2 rst_n = 1'b0;
    m_reset();
    tick(cycles);
    rst_n = 1'b1;
  endtask

  // Directed cases

  task automatic test_first_access();
    logic [31:0] rdata;
    bit error;

    // Setup phase in the last reset cycle, access phase in the first cycle out of reset
    #2 rst_n = 1'b0;
    m_reset();
    tick(3);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegIrqEnable;
    pwdata = 32'h0000_05A5;
    tick();
    rst_n   = 1'b1;
    penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      fail($sformatf("first access after reset: pready %0d pslverr %0d", pready, pslverr));
    end
    tick();
    psel = 1'b0;
    penable = 1'b0;
    expect_reg(RegIrqEnable, 32'h0000_05A5);
    write_reg(RegIrqEnable, 32'h0);

    // STATUS during the initialization sweep, and a command queued meanwhile
    apb(1'b0, RegStatus, '0, rdata, error);
    if (error || rdata[0]) fail($sformatf("STATUS 0x%08x during initialization", rdata));
    write_reg(RegArg0, 32'h0001_0102);
    push_op(OpOnuSet, 32'h0001_0102, '0, '0, '0);
    if (init_done) fail("initialization ended too soon to check a queued command");
    check_all("after reset", 1'b0);
    expect_reg(RegId, 32'h4F4C_5601);
  endtask

  task automatic test_registers();
    logic [31:0] rdata;
    bit error;
    logic [11:0] unlisted[10] = '{
        12'h001,
        12'h002,
        12'h038,
        12'h03C,
        12'h090,
        12'h0A4,
        12'h0FC,
        12'h130,
        12'h200,
        12'hFFC
    };
    int unsigned bad_ops[3] = '{0, 9, 15};

    expect_reg(RegId, 32'h4F4C_5601);
    expect_reg(RegLiveParam, {8'b0, 8'd8, 16'd16});
    expect_reg(RegLiveDeadline, 32'd34000);

    // Arguments read back, read-only registers ignore writes
    set_args(32'hDEAD_BEEF, 32'h0123_4567, 32'h89AB_CDEF, 32'hFFFF_FFFF);
    expect_reg(RegArg0, 32'hDEAD_BEEF);
    expect_reg(RegArg0 + 4, 32'h0123_4567);
    expect_reg(RegArg0 + 8, 32'h89AB_CDEF);
    expect_reg(RegArg0 + 12, 32'hFFFF_FFFF);
    write_reg(RegId, 32'h0);
    expect_reg(RegId, 32'h4F4C_5601);
    write_reg(RegLiveDeadline, 32'h1);
    expect_reg(RegLiveDeadline, 32'd34000);
    expect_reg(RegCmdOp, 32'h0);
    expect_reg(RegPloamReq, 32'h0);
    expect_reg(RegQuietReq, 32'h0);

    // Unlisted addresses
    foreach (unlisted[index]) begin
      apb(1'b0, unlisted[index], '0, rdata, error);
      if (!error || rdata !== '0) begin
        fail($sformatf("read of 0x%03x: err %0d data 0x%08x", unlisted[index], error, rdata));
      end
      write_reg(unlisted[index], 32'hFFFF_FFFF, 1'b1);
    end

    // Commands outside 1 to 8
    foreach (bad_ops[index]) push_op(bad_ops[index], '0, '0, '0, '0);

    // Readbacks
    resume = 10'h2A5;
    tick();
    expect_reg(RegResume, 32'h2A5);
    expect_reg(RegFrame, {14'b0, 2'(last_map), frame});
  endtask

  task automatic test_map_cycles();
    int unsigned high;
    int unsigned last;
    logic [15:0] cycles[4] = '{16'd30000, 16'd1200, 16'd33999, 16'd5};
    high = 0;
    last = 0;
    foreach (cycles[index]) begin
      done_cycle   = cycles[index];
      map_complete = 1'b1;
      tick();
      map_complete = 1'b0;
      last = done_cycle;
      if (last > high) high = last;
      expect_reg(RegMapCycles, {16'(high), 16'(last)});
    end
    write_reg(RegMapCycles, 32'hFFFF_FFFF);
    expect_reg(RegMapCycles, {16'h0, 16'(last)});
    quantum_first = 24'h80_0309;
    quantum_valid = 1'b1;
    tick();
    quantum_valid = 1'b0;
    quantum_first = 24'd1;
    expect_reg(RegQuantum, 32'h0080_0309);
    write_reg(RegQuantum, 32'h0);
    expect_reg(RegQuantum, 32'h0080_0309);

    // LEVEL follows the carried level
    expect_reg(RegLevel, 32'h0);
    level = 24'hFF_FFFF;
    expect_reg(RegLevel, 32'h00FF_FFFF);
    write_reg(RegLevel, 32'h0);
    expect_reg(RegLevel, 32'h00FF_FFFF);
    level = 24'h5A_A5C3;
    expect_reg(RegLevel, 32'h005A_A5C3);
  endtask

  // Pulses by register index, and the number of quiet rejections
  function automatic events_t events_of(input logic [NumEvents-1:0] pulse,
                                        input int unsigned quiet);
    events_t value;
    value.drop_crc        = pulse[0];
    value.drop_unprov     = pulse[1];
    value.drop_not_report = pulse[2];
    value.drop_late       = pulse[3];
    value.hint_reject     = pulse[4];
    value.hint_drop       = pulse[5];
    value.quiet_reject    = QuietRejectW'(quiet);
    value.shortfall       = pulse[7];
    value.deadline_miss   = pulse[8];
    value.fallback        = pulse[9];
    value.map_lost        = pulse[10];
    return value;
  endfunction

  task automatic test_events();
    int unsigned count[NumCounters];
    logic [NumCounters-1:0] sticky;
    logic [31:0] data;

    for (int unsigned index = 0; index < NumCounters; index++) begin
      write_reg(RegCounter0 + 12'(4 * index), 32'h0);
      count[index] = 0;
    end
    write_reg(RegIrqStatus, 32'hFFF);
    m_refused = 0;
    sticky = '0;

    // Random pulses from every source, ORed per cycle. Quiet rejections come only from the packer,
    // up to two in a cycle.
    for (int unsigned step = 0; step < 300; step++) begin
      logic [4:0][NumEvents-1:0] bits;
      logic [NumEvents-1:0] merged;
      int unsigned quiet;
      quiet = ($urandom_range(3, 0) == 0) ? $urandom_range(2, 1) : 0;
      for (int unsigned source = 0; source < 5; source++) begin
        bits[source] = ($urandom_range(3, 0) == 0) ? NumEvents'($urandom()) : '0;
        bits[source][EvQuiet] = 1'b0;
        events[source] = events_of(bits[source], (source == 3) ? quiet : 0);
      end
      merged = bits[0] | bits[1] | bits[2] | bits[3] | bits[4];
      tick();
      events = '0;

      for (int unsigned index = 0; index < NumEvents; index++) begin
        if (merged[index]) begin
          count[index]++;
          sticky[index] = 1'b1;
        end
      end
      count[EvQuiet] += quiet;
      if (quiet != 0) sticky[EvQuiet] = 1'b1;
    end
    for (int unsigned index = 0; index < NumEvents; index++) begin
      expect_reg(RegCounter0 + 12'(4 * index), 32'(count[index]));
    end
    expect_reg(RegIrqStatus, 32'(sticky), 32'h7FF);

    // Clearing some status bits leaves the others
    write_reg(RegIrqStatus, 32'h0000_0555);
    sticky &= ~NumCounters'(12'h555);
    expect_reg(RegIrqStatus, 32'(sticky), 32'h7FF);

    // Interrupt enable and level output
    write_reg(RegIrqEnable, 32'h0);
    tick(2);
    if (irq !== 1'b0) fail("irq high with nothing enabled");
    write_reg(RegIrqEnable, 32'h0000_0FFF);
    expect_reg(RegIrqEnable, 32'h0000_0FFF);
    tick(2);
    if (irq !== (sticky != '0)) fail("irq does not follow enabled status");
    write_reg(RegIrqStatus, 32'h0000_0FFF);
    tick(2);
    if (irq !== 1'b0) fail("irq stays high after clearing every status bit");

    // Write clears one counter only
    write_reg(RegCounter0 + 12'(4 * 3), 32'h0);
    expect_reg(RegCounter0 + 12'(4 * 3), 32'h0);
    expect_reg(RegCounter0 + 12'(4 * 4), 32'(count[4]));

    // A clearing write in a cycle with two quiet rejections leaves 2
    fork
      begin
        wait (psel && penable);
        events[3].quiet_reject = 2'd2;
        tick();
        events = '0;
      end
    join_none
    write_reg(RegCounter0 + 12'(4 * EvQuiet), 32'h0);
    expect_reg(RegCounter0 + 12'(4 * EvQuiet), 32'd2);

    // Two rejections a cycle saturate at 65,535, also from 65,534
    events[3].quiet_reject = 2'd2;
    tick(32766);
    events = '0;
    expect_reg(RegCounter0 + 12'(4 * EvQuiet), 32'd65534);
    events[3].quiet_reject = 2'd2;
    tick();
    events = '0;
    expect_reg(RegCounter0 + 12'(4 * EvQuiet), 32'd65535);
    events[3].quiet_reject = 2'd2;
    tick(3);
    events = '0;
    expect_reg(RegCounter0 + 12'(4 * EvQuiet), 32'd65535);

    // Saturation
    events[2].shortfall = 1'b1;
    tick(70000);
    events = '0;
    expect_reg(RegCounter0 + 12'(4 * 7), 32'd65535);
    read_reg(RegIrqStatus, data);
    if (!data[7]) fail("SHORTFALL status bit not set");
    write_reg(RegCounter0 + 12'(4 * 7), 32'h0);
    expect_reg(RegCounter0 + 12'(4 * 7), 32'h0);
    write_reg(RegIrqStatus, 32'h0000_0FFF);
    write_reg(RegIrqEnable, 32'h0);
  endtask

  task automatic test_quiet();
    logic [31:0] rdata;
    bit error;
    bit seen;

    // A request goes out once, and a second one is refused while busy
    seen = 0;
    fork
      begin
        @(posedge apb_qw_valid);
        seen = 1;
        @(negedge clk);
        if (!(psel && penable && pwrite)) fail("quiet request passed on outside its access phase");
        if (apb_qw_req.offset !== 4'd3 || apb_qw_req.words !== 16'h1234) begin
          fail($sformatf("quiet request %p", apb_qw_req));
        end
        @(negedge clk);
        if (apb_qw_valid) fail("quiet request valid for more than one cycle");
      end
    join_none
    write_reg(RegQuietReq, {16'h1234, 12'h0, 4'd3});
    expect_reg(RegStatus, 32'h80, 32'h80);
    expect_reg(RegQuietResult, 32'h4, 32'h4);
    write_reg(RegQuietReq, {16'h0001, 12'h0, 4'd2}, 1'b1);
    tick(3);
    if (!seen) fail("no quiet request");
    apb_qw_done   = 1'b1;
    apb_qw_status = QuietFull;
    tick();
    apb_qw_done = 1'b0;
    expect_reg(RegQuietResult, 32'(QuietFull));
    expect_reg(RegStatus, 32'h0, 32'h80);

    write_reg(RegQuietReq, {16'h0000, 12'h0, 4'd2});
    tick(2);
    apb_qw_done   = 1'b1;
    apb_qw_status = QuietMalformed;
    tick();
    apb_qw_done = 1'b0;
    expect_reg(RegQuietResult, 32'(QuietMalformed));
  endtask

  // Every result code and argument check
  task automatic test_results();
    // TCONT_SET
    cmd_check(OpTcontSet, tcont_arg0(5, 1, 1, 1), 32'h0000_0180, 32'h0000_0400, limit_arg(2, 7),
              ResOk);
    cmd_check(OpTcontSet, tcont_arg0(5, 1, 1, 1), 32'h0000_0180, 32'h0000_0400, limit_arg(1, 7),
              ResBadArg);
    cmd_check(OpTcontSet, tcont_arg0(6, NumOnu, 1, 0), 32'h0, 32'h0, limit_arg(10, 1), ResBadArg);
    cmd_check(OpTcontSet, tcont_arg0(6, 255, 1, 0), 32'h0, 32'h0, limit_arg(10, 1), ResBadArg);
    cmd_check(OpTcontSet, tcont_arg0(6, 0, 3, 0), 32'h0, 32'h0, limit_arg(10, 1), ResBadArg);
    cmd_check(OpTcontSet, tcont_arg0(6, 0, 0, 0), 32'hFF_FFFF, 32'h0, limit_arg(65535, 1),
              ResBadArg);
    cmd_check(OpTcontSet, tcont_arg0(6, 0, 0, 0), 32'hFF_FF00, 32'h0, limit_arg(65535, 1), ResOk);
    cmd_check(OpTcontSet, tcont_arg0(6, 0, 2, 0), 32'h100, 32'h0, limit_arg(0, 1), ResBadArg);
    cmd_check(OpTcontSet, tcont_arg0(5 + NumTcont, 2, 1, 0), 32'h0, 32'h0, limit_arg(10, 1),
              ResSlotBusy);
    cmd_check(OpTcontSet, tcont_arg0(5, 2, 2, 0), 32'h0, 32'h0, limit_arg(10, 3), ResOk);

    // TCONT_DEL
    cmd_check(OpTcontDel, 32'(5 + NumTcont), .expect_result(ResNotFound));
    cmd_check(OpTcontDel, 32'(7), .expect_result(ResNotFound));
    cmd_check(OpTcontDel, 32'(6), .expect_result(ResOk));
    cmd_check(OpTcontDel, 32'(6), .expect_result(ResNotFound));

    // ONU_SET
    cmd_check(OpOnuSet, 32'h0001_0203, .expect_result(ResOk));
    cmd_check(OpOnuSet, 32'(NumOnu), .expect_result(ResBadArg));
    cmd_check(OpOnuSet, 32'h0001_0303, .expect_result(ResBadArg));
    cmd_check(OpOnuSet, 32'h0000_0107, .expect_result(ResOk));

    // PROFILE_SET
    cmd_check(OpProfileSet, 32'h2, 32'h0001_0040, .expect_result(ResOk));
    cmd_check(OpProfileSet, 32'h3, 32'h40, .expect_result(ResBadArg));

    // PARAM_SET
    cmd_check(OpParamSet, 32'h0, 32'h0, .expect_result(ResBadArg));
    cmd_check(OpParamSet, 32'h0, 32'h1_0000, .expect_result(ResBadArg));
    cmd_check(OpParamSet, 32'h0, 32'hFFFF, .expect_result(ResOk));
    cmd_check(OpParamSet, 32'h1, 32'h0, .expect_result(ResBadArg));
    cmd_check(OpParamSet, 32'h1, 32'h100, .expect_result(ResBadArg));
    cmd_check(OpParamSet, 32'h1, 32'hFF, .expect_result(ResOk));
    cmd_check(OpParamSet, 32'h2, 32'h0, .expect_result(ResBadArg));
    cmd_check(OpParamSet, 32'h2, 32'd35001, .expect_result(ResBadArg));
    cmd_check(OpParamSet, 32'h2, 32'd35000, .expect_result(ResOk));
    cmd_check(OpParamSet, 32'h3, 32'h1, .expect_result(ResBadArg));
    cmd_check(OpParamSet, 32'h1, 32'h8000_0004, .expect_result(ResBadArg));

    // Reads
    cmd_check(OpReadTcont, 32'(5), .expect_result(ResOk));
    cmd_check(OpReadTcont, 32'(5 + NumTcont), .expect_result(ResNotFound));
    cmd_check(OpReadOnu, 32'(3), .expect_result(ResOk));
    cmd_check(OpReadOnu, 32'(NumOnu + 1), .expect_result(ResBadArg));
    cmd_check(OpReadOnu, 32'(7), .expect_result(ResOk));

    // COMMIT
    cmd_check(OpCommit);
    check_all("result codes before the commit", 1'b0);
    wait_strobe();
    sync();
    if (m_result != ResOk) fail("model COMMIT result");
    check_all("result codes after the commit");

    // Found through the live copy alone, and through neither once that is gone too
    cmd_check(OpTcontDel, 32'(5), .expect_result(ResOk));
    cmd_check(OpReadTcont, 32'(5), .expect_result(ResOk));
    cmd_check(OpCommit);
    wait_strobe();
    cmd_check(OpReadTcont, 32'(5), .expect_result(ResNotFound));
    check_all("read after delete");
  endtask

  // Commit at the strobe, writes after commit(), two commits in one frame, state reset
  task automatic test_commit();
    int unsigned frame_before;

    // Live slot 2 and 3 with state
    cmd(OpTcontSet, tcont_arg0(2, 0, 1, 0), 32'h200, 32'h300, limit_arg(100, 4));
    cmd(OpTcontSet, tcont_arg0(3, 1, 2, 1), 32'h0, 32'h300, limit_arg(100, 4));
    cmd(OpOnuSet, 32'h0001_0100);
    cmd(OpCommit);
    wait_strobe();
    preload();
    check_all("first commit", 1'b0);

    // Rate change on slot 2 keeps its state, a new Alloc-ID on slot 3 resets it
    wait_strobe();
    align(20);
    frame_before = frame_idx;
    cmd(OpTcontSet, tcont_arg0(2, 0, 1, 0), 32'h400, 32'h500, limit_arg(200, 9));
    cmd(OpTcontDel, 32'(3));
    cmd(OpTcontSet, tcont_arg0(3 + NumTcont, 1, 2, 1), 32'h0, 32'h300, limit_arg(100, 4));
    cmd(OpProfileSet, 32'h1, 32'd44);
    cmd(OpParamSet, 32'h0, 32'd99);
    cmd(OpCommit);

    // Not live before the strobe
    check_all("commit pushed, before its strobe");
    if (frame_idx != frame_before) fail("commit test crossed a frame before its check");
    wait_strobe();
    check_all("after the identity and rate changes");

    // A write after commit() waits for the commit phase and is not applied with it
    wait_strobe();
    align(30);
    cmd(OpTcontSet, tcont_arg0(9, 2, 0, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpCommit);
    cmd(OpTcontSet, tcont_arg0(10, 2, 0, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpReadTcont, 32'(10));
    expect_reg(RegStatus, 32'h0, 32'h20);
    check_all("write after commit, before the strobe");
    wait_strobe();
    check_all("write after commit, after the strobe");

    // Two commits in one frame both go live at the next strobe
    align(30);
    cmd(OpTcontSet, tcont_arg0(11, 3, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpCommit);
    cmd(OpTcontSet, tcont_arg0(12, 3, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpOnuSet, 32'h0001_0003);
    cmd(OpCommit, .arg0(32'h0));
    check_all("two commits, before the strobe");
    wait_strobe();
    check_all("two commits, after the strobe");
    if (!m_live[11].valid || !m_live[12].valid) fail("model did not apply both commits");
  endtask

  // A full queue behind an unarmed COMMIT, and pushes at the edges of a frame
  task automatic test_queue();
    wait_strobe();
    align(40);
    cmd(OpCommit);
    cmd(OpTcontSet, tcont_arg0(13, 4, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpReadTcont, 32'(13));
    cmd(OpReadOnu, 32'(4));
    cmd(OpTcontSet, tcont_arg0(14, 4, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpCommit);
    if (mq.size() != CmdDepth) fail("queue test did not fill the model queue");
    expect_reg(RegStatus, {24'b0, 3'b000, 3'(CmdDepth), 2'b11}, 32'h7F);
    check_all("full queue");
    wait_strobe();
    check_all("full queue drained");

    // A COMMIT pushed in the last cycle of a frame is armed, one in the first cycle is not
    set_args(32'h0, 32'h0, 32'h0, 32'h0);
    align(FrameCycles - 1);
    push_op(OpCommit, '0, '0, '0, '0);
    if (access_cycle != FrameCycles - 1) fail($sformatf("push landed in cycle %0d", access_cycle));
    wait_strobe();
    check_all("commit pushed in the last cycle");
    set_args(tcont_arg0(15, 5, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    push_op(OpTcontSet, tcont_arg0(15, 5, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    set_args(32'h0, 32'h0, 32'h0, 32'h0);
    align(0);
    push_op(OpCommit, '0, '0, '0, '0);
    if (access_cycle != 0) fail($sformatf("push landed in cycle %0d", access_cycle));
    check_all("commit pushed in the first cycle, same frame");
    wait_strobe();
    check_all("commit pushed in the first cycle, next frame");
    align(1);
    push_op(OpCommit, '0, '0, '0, '0);
    if (access_cycle != 1) fail($sformatf("push landed in cycle %0d", access_cycle));
    check_all("commit pushed in the strobe cycle");
    wait_strobe();
    check_all("commit pushed in the strobe cycle, next frame");
  endtask

  // The commit sweep takes at most two cycles a slot when it owns the port
  task automatic test_sweep_rate();
    bit saved;
    saved = steal;
    steal = 0;
    wait_strobe();
    cmd(OpTcontSet, tcont_arg0(1, 0, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpCommit);
    wait_strobe();
    check_all("sweep rate");
    if (last_commit_cycles > 2 * NumTcont + ReadLatency + 3) begin
      fail($sformatf("commit phase took %0d cycles for %0d slots", last_commit_cycles, NumTcont));
    end
    steal = saved;
    steal_percent = 70;
    cmd(OpTcontSet, tcont_arg0(1, 1, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpCommit);
    wait_strobe();
    check_all("sweep under heavy arbitration loss", 1'b0);
    steal_percent = 40;
  endtask

  // A strobe that arrives during the commit phase
  task automatic test_strobe_in_commit();
    int unsigned strobes_before;
    strobes_before = strobes_in_commit;
    preload();
    align(30);
    cmd(OpTcontSet, tcont_arg0(4, 6, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpTcontSet, tcont_arg0(2 + NumTcont, 6, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpCommit);
    steal_percent = 90;
    drain_hold = FrameCycles - 12;
    wait_strobe();
    drain_hold = 0;
    align(5);
    cmd(OpTcontSet, tcont_arg0(5, 6, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpCommit);
    wait_strobe();
    steal_percent = 40;
    if (strobes_in_commit == strobes_before) fail("no strobe arrived during the commit phase");
    check_all("strobe during the commit phase");
    wait_strobe();
    check_all("strobe during the commit phase, next frame");
  endtask

  function automatic logic [31:0] onu_arg0(input int unsigned onu, input bit active);
    return {15'b0, active, 6'b0, 2'b0, 8'(onu)};
  endfunction

  // Every ONU active with one live report-sourced T-CONT, so that its requests are kept
  task automatic provision_onus();
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      int unsigned alloc;
      alloc = m_shadow[onu].valid ? m_shadow[onu].alloc_id : onu;
      cmd(OpTcontSet, tcont_arg0(alloc, onu, 1, 0), 32'h0, 32'h0, limit_arg(5, 0));
      cmd(OpOnuSet, onu_arg0(onu, 1'b1));
    end
    cmd(OpCommit);
    wait_frames(2);
    check_all("ONUs provisioned", 1'b0);
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      if (!m_eligible(onu)) fail($sformatf("ONU %0d not eligible after provisioning", onu));
    end
  endtask

  task automatic test_ploam();
    provision_onus();

    // Range, merge and full table
    wait_strobe();
    align(10);
    ploam_request(NumOnu);
    ploam_request(255);
    ploam_request(1);
    ploam_request(1);
    ploam_request(2);
    ploam_request(3);
    ploam_request(4);
    ploam_request(5);
    ploam_request(4);
    check_ploam("table filled, before the strobe");
    wait_strobe();
    check_ploam("table filled, after the strobe");

    // Charge by outcome: normal removes, fallback removes fixed charges only, none keeps
    ploam_charge(1, 0);
    ploam_charge(2, 1);
    ploam_charge(3, 0);
    check_ploam("charged");
    random_outcome = 0;
    next_outcome   = MapFallback;
    wait_strobe();
    check_ploam("after a fallback map");
    ploam_charge(1, 1);
    ploam_charge(3, 0);
    next_outcome = MapNone;
    wait_strobe();
    check_ploam("after a lost map");
    ploam_charge(3, 0);
    next_outcome = MapNormal;
    wait_strobe();
    check_ploam("after a normal map");

    // A request charged in the pass is merged and goes with it
    ploam_charge(1, 0);
    ploam_request(1);
    ploam_request(6);
    check_ploam("request for a charged ONU");
    wait_strobe();
    check_ploam("merged request retired");

    // A request in the first cycle of a frame for an ONU whose entry retires at that strobe
    ploam_request(5);
    ploam_request(7);
    ploam_charge(4, 0);
    ploam_charge(6, 0);
    check_ploam("full table before the edge");
    align(0);
    ploam_request(4);
    check_ploam("request in the first cycle");

    // A request in the strobe cycle takes the place of an entry retiring then
    ploam_request(6);
    ploam_charge(5, 0);
    check_ploam("full table before the strobe cycle");
    align(1);
    ploam_request(1);
    check_ploam("request in the strobe cycle");

    // Full with nothing retiring
    align(1);
    ploam_request(2);
    check_ploam("refused in the strobe cycle");
    random_outcome = 1;
  endtask

  // Requests of ONUs that cannot open a burst are withdrawn at the end of the fixed sweep
  task automatic test_ploam_withdraw();
    random_outcome = 0;
    next_outcome   = MapNone;
    apply_reset(2);
    check_all("reset before the withdrawal case", 1'b0);
    provision_onus();

    // Frame k: the table fills, then ONU 7 loses its T-CONT and ONUs 5 and 6 go inactive
    wait_strobe();
    align(WindowEnd - 40);
    ploam_request(4);
    ploam_request(5);
    ploam_request(6);
    ploam_request(7);
    ploam_request(3);
    if (m_ploam[3].present) fail("withdrawal case: the table was not full");
    cmd(OpTcontDel, 32'(m_shadow[7].alloc_id));
    cmd(OpOnuSet, onu_arg0(5, 1'b0));
    cmd(OpOnuSet, onu_arg0(6, 1'b0));
    cmd(OpCommit);

    // Frame k+1: a request for ONU 5 written during the fixed sweep keeps it for one more pass
    wait_strobe();
    while (!(phase == PhFixed && fixed_count >= 2)) tick();
    ploam_request(5);
    while (phase == PhFixed) tick();
    tick(3);
    check_ploam("after the first fixed sweep");
    if (m_ploam[6].present || m_ploam[7].present || !m_ploam[5].present || !m_ploam[4].present) begin
      fail("withdrawal case: the model kept or dropped the wrong requests");
    end
    ploam_request(3);
    ploam_request(2);
    ploam_request(1);
    if (!m_ploam[3].present || !m_ploam[2].present || m_ploam[1].present) begin
      fail("withdrawal case: freed entries not taken as the case needs");
    end

    // Frame k+2: the renewed request goes too, and the requests of active ONUs stay
    wait_strobe();
    while (phase != PhDone) tick();
    tick(3);
    check_ploam("after the second fixed sweep");
    if (m_ploam[5].present || !m_ploam[4].present || !m_ploam[3].present || !m_ploam[2].present)
    begin
      fail("withdrawal case: the renewed request was kept or an eligible one dropped");
    end
    ploam_request(1);
    check_ploam("request after the withdrawal");
    random_outcome = 1;
  endtask

  // Requests of active ONUs whose T-CONTs can never be allocated are withdrawn too
  task automatic test_ploam_opener();
    random_outcome = 0;
    next_outcome   = MapNone;
    apply_reset(2);
    check_all("reset before the opener case", 1'b0);

    // One kind per ONU: ONUs 0 to 3 and 7 can open a burst, ONUs 4 to 6 cannot
    cmd(OpTcontSet, tcont_arg0(0, 0, 1, 0), 32'h0, 32'h0, limit_arg(0, 0));
    cmd(OpTcontSet, tcont_arg0(1, 1, 0, 0), 32'h1, 32'h0, limit_arg(1, 0));
    cmd(OpTcontSet, tcont_arg0(9, 1, 0, 1), 32'h0, 32'h0, limit_arg(0, 7));
    cmd(OpTcontSet, tcont_arg0(2, 2, 2, 0), 32'h0, 32'h0, limit_arg(1, 0));
    cmd(OpTcontSet, tcont_arg0(3, 3, 0, 1), 32'h0, 32'h0, limit_arg(1, 1));
    cmd(OpTcontSet, tcont_arg0(4, 4, 0, 1), 32'h0, 32'h100, limit_arg(0, 255));
    cmd(OpTcontSet, tcont_arg0(12, 4, 2, 0), 32'h0, 32'h800, limit_arg(0, 9));
    cmd(OpTcontSet, tcont_arg0(5, 5, 0, 0), 32'h0, 32'h800, limit_arg(20, 9));
    cmd(OpTcontSet, tcont_arg0(6, 6, 0, 1), 32'h0, 32'h0, limit_arg(20, 0));
    cmd(OpTcontSet, tcont_arg0(7, 7, 0, 1), 32'h0, 32'h1, limit_arg(20, 0));
    for (int unsigned onu = 0; onu < NumOnu; onu++) cmd(OpOnuSet, onu_arg0(onu, 1'b1));
    cmd(OpCommit);
    wait_frames(2);
    check_all("opener case provisioned", 1'b0);
    for (int unsigned onu = 0; onu < NumOnu; onu++) begin
      if (m_eligible(onu) != (onu inside {0, 1, 2, 3, 7})) begin
        fail($sformatf("opener case: model takes ONU %0d as opener %0d", onu, m_eligible(onu)));
      end
    end

    // First pass: the hinted ONU 3 keeps its request, ONUs 4 to 6 lose theirs
    wait_strobe();
    align(WindowEnd - 40);
    ploam_request(3);
    ploam_request(4);
    ploam_request(5);
    ploam_request(6);
    ploam_request(7);
    if (m_ploam[7].present) fail("opener case: the table was not full");
    wait_strobe();
    while (phase != PhDone) tick();
    tick(3);
    check_ploam("opener case, first pass");
    if (!m_ploam[3].present || m_ploam[4].present || m_ploam[5].present || m_ploam[6].present) begin
      fail("opener case: first pass kept or dropped the wrong requests");
    end

    // Second pass: a table full of openers stays full
    align(WindowEnd - 40);
    ploam_request(7);
    ploam_request(0);
    ploam_request(1);
    ploam_request(2);
    if (m_ploam[2].present) fail("opener case: the table was not full again");
    wait_strobe();
    while (phase != PhDone) tick();
    tick(3);
    check_ploam("opener case, second pass");
    if (!m_ploam[3].present || !m_ploam[7].present || !m_ploam[0].present || !m_ploam[1].present)
    begin
      fail("opener case: second pass dropped a request of an opener");
    end
    ploam_charge(0, 1);
    ploam_charge(1, 0);
    next_outcome = MapNormal;

    // Third pass: ONU 2 takes a freed entry, and ONU 3 with weight 0 can no longer open
    wait_strobe();
    next_outcome = MapNone;
    align(WindowEnd - 40);
    ploam_request(2);
    cmd(OpTcontSet, tcont_arg0(3, 3, 0, 1), 32'h0, 32'h0, limit_arg(1, 0));
    cmd(OpCommit);
    wait_strobe();
    while (phase != PhDone) tick();
    tick(3);
    check_ploam("opener case, third pass");
    if (!m_ploam[2].present || m_ploam[3].present || !m_ploam[7].present || m_ploam[0].present) begin
      fail("opener case: third pass kept or dropped the wrong requests");
    end
    random_outcome = 1;
  endtask

  task automatic test_reset_mid_command();
    // Reset with commands running and a commit sweep in progress
    align(50);
    cmd(OpTcontSet, tcont_arg0(8, 1, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    set_args(tcont_arg0(9, 1, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    write_reg(RegCmdOp, OpTcontSet);
    tick(2);
    apply_reset(3);
    check_all("reset during a command", 1'b0);

    cmd(OpTcontSet, tcont_arg0(8, 1, 1, 0), 32'h100, 32'h0, limit_arg(5, 0));
    cmd(OpCommit);
    wait (phase == PhCommit);
    tick(7);
    apply_reset(2);
    check_all("reset during the commit sweep", 1'b0);
    expect_reg(RegCounter0 + 12'(4 * CntCmdRefused), 32'h0);
    expect_reg(RegIrqStatus, 32'h0);
  endtask

  // Random commands, commits, reads and PLOAMu traffic against the model
  task automatic test_random(input int unsigned steps);
    for (int unsigned step = 0; step < steps; step++) begin
      int unsigned choice;
      int unsigned alloc;
      choice = $urandom_range(99, 0);
      alloc  = $urandom_range(3 * NumTcont - 1, 0);
      if (choice < 30) begin
        cmd(OpTcontSet, tcont_arg0(
            alloc, $urandom_range(NumOnu, 0), $urandom_range(3, 0), $urandom_range(1, 0)),
            32'($urandom_range(32'h800, 0)), 32'($urandom_range(32'h2000, 0)), limit_arg(
            $urandom_range(20, 0), $urandom_range(255, 0)));
      end else if (choice < 40) begin
        cmd(OpTcontDel, 32'(alloc));
      end else if (choice < 48) begin
        cmd(OpOnuSet, {15'b0, 1'($urandom()), 6'b0, 2'($urandom()), 8'($urandom_range(NumOnu, 0))});
      end else if (choice < 52) begin
        cmd(OpProfileSet, 32'($urandom_range(3, 0)), $urandom());
      end else if (choice < 56) begin
        cmd(OpParamSet, 32'($urandom_range(3, 0)), 32'($urandom_range(40000, 0)));
      end else if (choice < 68) begin
        cmd(OpCommit);
      end else if (choice < 74) begin
        cmd(OpReadTcont, 32'(alloc));
      end else if (choice < 78) begin
        cmd(OpReadOnu, 32'($urandom_range(NumOnu, 0)));
      end else if (choice < 84) begin
        // The table still holds the entries its strobe retires in a frame's first cycle, so no
        // request goes there
        if (cyc_in_frame == FrameCycles - 1) tick();
        ploam_request($urandom_range(NumOnu, 0));
      end else if (choice < 88) begin
        int unsigned onu;
        onu = $urandom_range(NumOnu - 1, 0);
        if (m_ploam_pending(
                onu
            ) && m_eligible(
                onu
            ) && cyc_in_frame > 2 && cyc_in_frame < FrameCycles - 4) begin
          ploam_charge(onu, $urandom_range(1, 0));
        end
      end else if (choice < 91) begin
        tick($urandom_range(FrameCycles, 1));
      end else if (choice < 94) begin
        if ($urandom_range(1, 0) == 0) preload();
      end else if (choice < 98) begin
        check_all($sformatf("random step %0d", step), 1'b0);
        check_ploam($sformatf("random step %0d", step));
      end else begin
        tick($urandom_range(2 * FrameCycles, 1));
        apply_reset($urandom_range(4, 1));
      end
    end
    check_all("random end", 1'b0);
  endtask

  // Main

  initial begin
    int unsigned steps;
    if (!$value$plusargs("steps=%d", steps)) steps = 300;
    for (int unsigned index = 0; index < 4; index++) m_result_count[index] = 0;
    m_commits = 0;
    m_reset();
    tick(3);
    rst_n = 1'b1;
    tick(2);

    test_first_access();
    test_registers();
    test_map_cycles();
    test_quiet();
    test_results();
    test_commit();
    test_queue();
    test_sweep_rate();
    test_strobe_in_commit();
    test_ploam();
    test_ploam_withdraw();
    test_ploam_opener();
    test_reset_mid_command();
    test_events();
    random_outcome = 1;
    test_random(steps);

    for (int unsigned index = 0; index < 4; index++) begin
      if (m_result_count[index] == 0) fail($sformatf("result code %0d never produced", index));
    end
    if (m_withdrawn == 0) fail("no PLOAMu request was withdrawn");
    $display("PLOAMu requests withdrawn %0d", m_withdrawn);
    $display("commits %0d, results ok %0d slot_busy %0d not_found %0d bad_arg %0d", m_commits,
             m_result_count[0], m_result_count[1], m_result_count[2], m_result_count[3]);
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "FAIL: watchdog");
  end

endmodule
