// Unit test of olv_mem: arbitration, read latency and lane isolation, co and sr builds side by side

module tb;
  import olv_pkg::*;

  localparam int unsigned NumTcont = 16;
  localparam int unsigned NumOnu = 8;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned TcW = $bits(tc_entry_t);
  localparam int unsigned OnuEntryW = $bits(onu_entry_t);

  localparam olv_config_t CoConfig = '{
      num_tcont: NumTcont,
      num_onu: NumOnu,
      frame_words: 38880,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: 8,
      max_rounds: 4,
      build: BuildCo
  };

  localparam olv_config_t SrConfig = '{
      num_tcont: NumTcont,
      num_onu: NumOnu,
      frame_words: 38880,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: 8,
      max_rounds: 4,
      build: BuildSr
  };

  // Lanes each requester may write in random traffic, so that every lane has one owner. The packer
  // only reads, and the intake and hint port only write status and hint lanes.
  localparam logic [TcReqs-1:0][TcLanes-1:0] TcOwned = '{
      TcReqCmd: TcLanes'(1) << LaneShadow,
      TcReqPack: '0,
      TcReqSweep:
      (
      TcLanes'(1) << LaneState
      ) | (
      TcLanes'(1) << LaneHint2
      ) | (
      TcLanes'(1) << LaneHint3
      ),
      TcReqCfgSweep: TcLanes'(1) << LaneLive,
      TcReqHint: (TcLanes'(1) << LaneHint0) | (TcLanes'(1) << LaneHint1),
      TcReqIntake: (TcLanes'(1) << LaneStat0) | (TcLanes'(1) << LaneStat1)
  };

  // The ONU lanes share one RAM word and are written together, so they have one owner here
  localparam logic [OnuReqs-1:0][OnuLanes-1:0] OnuOwned = '{
      OnuReqCmd: '0,
      OnuReqPack: '0,
      OnuReqSweep: '1,
      OnuReqCfgSweep: '0
  };

  localparam logic [TcReqs-1:0] BlindMask = (TcReqs'(1) << TcReqIntake) | (TcReqs'(1) << TcReqHint);

  typedef struct {
    tc_entry_t   data;
    int unsigned cycle;
    bit          beside;
  } tc_pending_t;

  typedef struct {
    onu_entry_t  data;
    int unsigned cycle;
  } onu_pending_t;

  logic                     clk;
  logic                     rst_n;

  logic       [ TcReqs-1:0] tc_valid;
  tc_req_t    [ TcReqs-1:0] tc_req;
  logic       [ TcReqs-1:0] tc_gnt_co;
  logic       [ TcReqs-1:0] tc_gnt_sr;
  logic       [ TcReqs-1:0] tc_rvalid_co;
  logic       [ TcReqs-1:0] tc_rvalid_sr;
  tc_entry_t                tc_rdata_co;
  tc_entry_t                tc_rdata_sr;
  logic       [OnuReqs-1:0] onu_valid;
  onu_req_t   [OnuReqs-1:0] onu_req;
  logic       [OnuReqs-1:0] onu_gnt_co;
  logic       [OnuReqs-1:0] onu_gnt_sr;
  logic       [OnuReqs-1:0] onu_rvalid_co;
  logic       [OnuReqs-1:0] onu_rvalid_sr;
  onu_entry_t               onu_rdata_co;
  onu_entry_t               onu_rdata_sr;

  olv_mem #(
      .Config(CoConfig)
  ) u_co (
      .clk       (clk),
      .rst_n     (rst_n),
      .tc_valid  (tc_valid),
      .tc_req    (tc_req),
      .tc_gnt    (tc_gnt_co),
      .tc_rvalid (tc_rvalid_co),
      .tc_rdata  (tc_rdata_co),
      .onu_valid (onu_valid),
      .onu_req   (onu_req),
      .onu_gnt   (onu_gnt_co),
      .onu_rvalid(onu_rvalid_co),
      .onu_rdata (onu_rdata_co)
  );

  olv_mem #(
      .Config(SrConfig)
  ) u_sr (
      .clk       (clk),
      .rst_n     (rst_n),
      .tc_valid  (tc_valid),
      .tc_req    (tc_req),
      .tc_gnt    (tc_gnt_sr),
      .tc_rvalid (tc_rvalid_sr),
      .tc_rdata  (tc_rdata_sr),
      .onu_valid (onu_valid),
      .onu_req   (onu_req),
      .onu_gnt   (onu_gnt_sr),
      .onu_rvalid(onu_rvalid_sr),
      .onu_rdata (onu_rdata_sr)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Reference model
  tc_entry_t tc_model[NumTcont];
  onu_entry_t onu_model[NumOnu];
  tc_pending_t tc_pending[TcReqs][$];
  onu_pending_t onu_pending[OnuReqs][$];
  bit tc_pair_seen[TcReqs][TcReqs];
  bit onu_pair_seen[OnuReqs][OnuReqs];
  int unsigned tc_reads;
  int unsigned tc_beside;
  int unsigned tc_blocked;
  int unsigned tc_writes;
  int unsigned onu_reads;
  int unsigned onu_writes;

  function automatic tc_entry_t tc_apply(input tc_entry_t entry, input tc_req_t request);
    tc_entry_t result;
    result = entry;
    if (request.lane_we[LaneShadow]) result.shadow = request.wdata.shadow;
    if (request.lane_we[LaneLive]) result.live = request.wdata.live;
    if (request.lane_we[LaneState]) result.state = request.wdata.state;
    for (int index = 0; index < 2; index++) begin
      if (request.lane_we[LaneStat0+index]) result.stat[index] = request.wdata.stat[index];
    end
    for (int index = 0; index < HintSlots; index++) begin
      if (request.lane_we[LaneHint0+index]) result.hint[index] = request.wdata.hint[index];
    end
    return result;
  endfunction

  function automatic onu_entry_t onu_apply(input onu_entry_t entry, input onu_req_t request);
    onu_entry_t result;
    result = entry;
    if (request.lane_we[OnuLaneShadow]) result.shadow = request.wdata.shadow;
    if (request.lane_we[OnuLaneLive]) result.live = request.wdata.live;
    if (request.lane_we[OnuLaneList]) result.list = request.wdata.list;
    return result;
  endfunction

  // The sr build has no hint lanes
  function automatic tc_entry_t sr_view(input tc_entry_t entry);
    tc_entry_t result;
    result = entry;
    result.hint = '0;
    return result;
  endfunction

  // A read beside a blind write sees the status and hint lanes as they were left
  function automatic tc_entry_t blind_view(input tc_entry_t entry, input tc_entry_t rdata);
    tc_entry_t result;
    result = entry;
    result.stat = rdata.stat;
    result.hint = rdata.hint;
    return result;
  endfunction

  function automatic bit blind_writer(input int index);
    return index == TcReqIntake || index == TcReqHint;
  endfunction

  function automatic bit blind_free(input int index);
    return index == TcReqPack || index == TcReqCmd;
  endfunction

  // Intake ahead of hints on the status and hint lanes; the lowest-numbered of the rest on the
  // others, where only the packer and commands go beside a blind write
  function automatic logic [TcReqs-1:0] tc_winner(input logic [TcReqs-1:0] valid);
    logic [TcReqs-1:0] result;
    bit blind;
    result = '0;
    blind  = valid[TcReqIntake] || valid[TcReqHint];
    if (valid[TcReqIntake]) result[TcReqIntake] = 1'b1;
    else if (valid[TcReqHint]) result[TcReqHint] = 1'b1;
    for (int index = 0; index < TcReqs; index++) begin
      if (valid[index] && !blind_writer(index) && (!blind || blind_free(index))) begin
        result[index] = 1'b1;
        break;
      end
    end
    return result;
  endfunction

  function automatic logic [OnuReqs-1:0] onu_winner(input logic [OnuReqs-1:0] valid);
    for (int index = 0; index < OnuReqs; index++) begin
      if (valid[index]) return OnuReqs'(1) << index;
    end
    return '0;
  endfunction

  // Monitor: arbitration, read returns, then this cycle's access
  always @(posedge clk) begin
    if (rst_n) begin
      logic [ TcReqs-1:0] tc_expect_gnt;
      logic [OnuReqs-1:0] onu_expect_gnt;

      tc_expect_gnt  = tc_winner(tc_valid);
      onu_expect_gnt = onu_winner(onu_valid);

      if (tc_gnt_co !== tc_expect_gnt || tc_gnt_sr !== tc_expect_gnt) begin
        errors++;
        $error("T-CONT grant co %b sr %b for valid %b, expected %b", tc_gnt_co, tc_gnt_sr,
               tc_valid, tc_expect_gnt);
      end
      if (onu_gnt_co !== onu_expect_gnt || onu_gnt_sr !== onu_expect_gnt) begin
        errors++;
        $error("ONU grant co %b sr %b for valid %b, expected %b", onu_gnt_co, onu_gnt_sr,
               onu_valid, onu_expect_gnt);
      end

      for (int first = 0; first < TcReqs; first++) begin
        for (int second = first + 1; second < TcReqs; second++) begin
          if (tc_valid[first] && tc_valid[second]) tc_pair_seen[first][second] = 1'b1;
        end
      end
      for (int first = 0; first < OnuReqs; first++) begin
        for (int second = first + 1; second < OnuReqs; second++) begin
          if (onu_valid[first] && onu_valid[second]) onu_pair_seen[first][second] = 1'b1;
        end
      end

      // Read returns
      for (int index = 0; index < TcReqs; index++) begin
        if (tc_rvalid_co[index] !== tc_rvalid_sr[index]) begin
          errors++;
          $error("T-CONT rvalid differs between builds for requester %0d", index);
        end
        if (tc_rvalid_co[index]) begin
          if (tc_pending[index].size() == 0) begin
            errors++;
            $error("T-CONT rvalid to requester %0d with no read outstanding", index);
          end else begin
            tc_pending_t pending;
            pending = tc_pending[index].pop_front();
            if (cycle - pending.cycle != ReadLatency) begin
              errors++;
              $error("T-CONT read of requester %0d returned after %0d cycles", index,
                     cycle - pending.cycle);
            end
            if (pending.beside) begin
              pending.data = blind_view(pending.data, tc_rdata_co);
            end
            if (tc_rdata_co !== pending.data) begin
              errors++;
              $error("T-CONT co read data of requester %0d: got %h expected %h", index,
                     tc_rdata_co, pending.data);
            end
            if (pending.beside) begin
              pending.data = blind_view(pending.data, tc_rdata_sr);
            end
            if (tc_rdata_sr !== sr_view(pending.data)) begin
              errors++;
              $error("T-CONT sr read data of requester %0d: got %h expected %h", index,
                     tc_rdata_sr, sr_view(pending.data));
            end
          end
        end else if (tc_pending[index].size() != 0 &&
                     cycle - tc_pending[index][0].cycle >= ReadLatency) begin
          errors++;
          void'(tc_pending[index].pop_front());
          $error("T-CONT read of requester %0d not returned after %0d cycles", index, ReadLatency);
        end
      end

      for (int index = 0; index < OnuReqs; index++) begin
        if (onu_rvalid_co[index] !== onu_rvalid_sr[index]) begin
          errors++;
          $error("ONU rvalid differs between builds for requester %0d", index);
        end
        if (onu_rvalid_co[index]) begin
          if (onu_pending[index].size() == 0) begin
            errors++;
            $error("ONU rvalid to requester %0d with no read outstanding", index);
          end else begin
            onu_pending_t pending;
            pending = onu_pending[index].pop_front();
            if (cycle - pending.cycle != ReadLatency) begin
              errors++;
              $error("ONU read of requester %0d returned after %0d cycles", index,
                     cycle - pending.cycle);
            end
            if (onu_rdata_co !== pending.data || onu_rdata_sr !== pending.data) begin
              errors++;
              $error("ONU read data of requester %0d: co %h sr %h expected %h", index,
                     onu_rdata_co, onu_rdata_sr, pending.data);
            end
          end
        end else if (onu_pending[index].size() != 0 &&
                     cycle - onu_pending[index][0].cycle >= ReadLatency) begin
          errors++;
          void'(onu_pending[index].pop_front());
          $error("ONU read of requester %0d not returned after %0d cycles", index, ReadLatency);
        end
      end

      // This cycle's access
      if ((tc_expect_gnt & ~BlindMask) != '0 && (tc_expect_gnt & BlindMask) != '0) tc_beside++;
      for (int index = 0; index < TcReqs; index++) begin
        if (tc_valid[index] && !blind_writer(
                index
            ) && !blind_free(
                index
            ) && (tc_valid & BlindMask) != '0) begin
          tc_blocked++;
        end
      end
      for (int index = 0; index < TcReqs; index++) begin
        if (tc_expect_gnt[index]) begin
          int slot;
          slot = int'(tc_req[index].slot);
          if (tc_req[index].lane_we == '0) begin
            tc_pending[index].push_back('{data: tc_model[slot], cycle: cycle,
                                        beside: tc_valid[TcReqIntake] || tc_valid[TcReqHint]});
            tc_reads++;
          end else begin
            tc_model[slot] = tc_apply(tc_model[slot], tc_req[index]);
            tc_writes++;
          end
        end
      end

      for (int index = 0; index < OnuReqs; index++) begin
        if (onu_expect_gnt[index]) begin
          int onu;
          onu = int'(onu_req[index].onu);
          if (onu_req[index].lane_we == '0) begin
            onu_pending[index].push_back('{data: onu_model[onu], cycle: cycle});
            onu_reads++;
          end else begin
            onu_model[onu] = onu_apply(onu_model[onu], onu_req[index]);
            onu_writes++;
          end
        end
      end
    end
  end

  // Stimulus helpers
  function automatic tc_entry_t random_tc_entry();
    logic [TcW-1:0] bits;
    bits = '0;
    for (int chunk = 0; chunk < (TcW + 31) / 32; chunk++) begin
      bits = (bits << 32) | TcW'($urandom());
    end
    return tc_entry_t'(bits);
  endfunction

  function automatic onu_entry_t random_onu_entry();
    logic [OnuEntryW-1:0] bits;
    bits = '0;
    for (int chunk = 0; chunk < (OnuEntryW + 31) / 32; chunk++) begin
      bits = (bits << 32) | OnuEntryW'($urandom());
    end
    return onu_entry_t'(bits);
  endfunction

  // A read, or a write of a random non-empty subset of the lanes the requester owns
  function automatic tc_req_t random_tc_req(input int requester, input bit may_write);
    tc_req_t request;
    logic [TcLanes-1:0] lanes;
    request.slot = SlotW'($urandom_range(NumTcont - 1));
    request.wdata = random_tc_entry();
    lanes = TcOwned[requester] & TcLanes'($urandom());
    if (lanes == '0) lanes = TcOwned[requester];
    request.lane_we = (may_write && (blind_writer(requester) || $urandom_range(99) < 60)) ? lanes :
        '0;
    return request;
  endfunction

  function automatic onu_req_t random_onu_req(input int requester, input bit may_write);
    onu_req_t request;
    request.onu = OnuW'($urandom_range(NumOnu - 1));
    request.wdata = random_onu_entry();
    request.lane_we = (may_write && $urandom_range(99) < 60) ? OnuOwned[requester] : '0;
    return request;
  endfunction

  function automatic bit tc_phase_engine(input int requester);
    return requester == TcReqCfgSweep || requester == TcReqSweep || requester == TcReqPack;
  endfunction

  function automatic bit onu_phase_engine(input int requester);
    return requester == OnuReqCfgSweep || requester == OnuReqSweep || requester == OnuReqPack;
  endfunction

  // Requests that were granted at the last edge leave
  task automatic retire_granted();
    for (int index = 0; index < TcReqs; index++) begin
      if (tc_valid[index] && tc_gnt_co[index]) tc_valid[index] = 1'b0;
    end
    for (int index = 0; index < OnuReqs; index++) begin
      if (onu_valid[index] && onu_gnt_co[index]) onu_valid[index] = 1'b0;
    end
  endtask

  // Init sweep: write every lane of every entry, as the configuration unit does after reset
  task automatic fill();
    for (int slot = 0; slot < NumTcont; slot++) begin
      @(negedge clk);
      tc_valid[TcReqCfgSweep] = 1'b1;
      tc_req[TcReqCfgSweep]   = '{lane_we: '1, slot: SlotW'(slot), wdata: random_tc_entry()};
      if (slot < NumOnu) begin
        onu_valid[OnuReqCfgSweep] = 1'b1;
        onu_req[OnuReqCfgSweep]   = '{lane_we: '1, onu: OnuW'(slot), wdata: random_onu_entry()};
      end else begin
        onu_valid[OnuReqCfgSweep] = 1'b0;
      end
    end
    @(negedge clk);
    tc_valid  = '0;
    onu_valid = '0;

    // Let the last sweep writes age out of the lane-owner check
    repeat (ReadLatency + 2) @(negedge clk);
  endtask

  // Two requesters ask in the same cycle. The lower index must win, then the other one, except that
  // a blind write and the packer or a command go together.
  task automatic tc_pair(input int first, input int second);
    bit together;
    together = blind_writer(first) && blind_free(second);
    @(negedge clk);
    tc_valid = '0;
    tc_valid[first] = 1'b1;
    tc_valid[second] = 1'b1;
    tc_req[first] = random_tc_req(first, 1'b1);
    tc_req[second] = random_tc_req(second, 1'b1);
    #1;
    if (tc_gnt_co != ((TcReqs'(1) << first) | (together ? TcReqs'(1) << second : '0))) begin
      errors++;
      $error("T-CONT pair %0d/%0d: grant %b", first, second, tc_gnt_co);
    end
    @(negedge clk);
    tc_valid[first] = 1'b0;
    if (together) tc_valid[second] = 1'b0;
    #1;
    if (!together && tc_gnt_co != (TcReqs'(1) << second)) begin
      errors++;
      $error("T-CONT pair %0d/%0d: second grant %b", first, second, tc_gnt_co);
    end
    @(negedge clk);
    tc_valid = '0;
  endtask

  task automatic onu_pair(input int first, input int second);
    @(negedge clk);
    onu_valid = '0;
    onu_valid[first] = 1'b1;
    onu_valid[second] = 1'b1;
    onu_req[first] = random_onu_req(first, 1'b1);
    onu_req[second] = random_onu_req(second, 1'b1);
    #1;
    if (onu_gnt_co != (OnuReqs'(1) << first)) begin
      errors++;
      $error("ONU pair %0d/%0d: grant %b", first, second, onu_gnt_co);
    end
    @(negedge clk);
    onu_valid[first] = 1'b0;
    #1;
    if (onu_gnt_co != (OnuReqs'(1) << second)) begin
      errors++;
      $error("ONU pair %0d/%0d: second grant %b", first, second, onu_gnt_co);
    end
    @(negedge clk);
    onu_valid = '0;
  endtask

  // Random traffic; only one phase engine per SRAM may ask at a time
  task automatic random_traffic(input int unsigned cycles);
    int tc_engine;
    int onu_engine;
    int unsigned tc_rate[TcReqs];
    int unsigned onu_rate[OnuReqs];
    tc_engine  = TcReqSweep;
    onu_engine = OnuReqSweep;
    for (int index = 0; index < TcReqs; index++) tc_rate[index] = $urandom_range(20, 70);
    for (int index = 0; index < OnuReqs; index++) onu_rate[index] = $urandom_range(20, 70);
    repeat (cycles) begin
      @(negedge clk);
      retire_granted();

      if (!tc_valid[tc_engine] && $urandom_range(99) < 5) begin
        tc_engine = TcReqCfgSweep + $urandom_range(2);
      end
      if (!onu_valid[onu_engine] && $urandom_range(99) < 5) begin
        onu_engine = OnuReqCfgSweep + $urandom_range(2);
      end

      for (int index = 0; index < TcReqs; index++) begin
        if (!tc_valid[index] && (!tc_phase_engine(
                index
            ) || index == tc_engine) && $urandom_range(
                99
            ) < tc_rate[index]) begin
          tc_valid[index] = 1'b1;
          tc_req[index]   = random_tc_req(index, 1'b1);
        end
      end
      for (int index = 0; index < OnuReqs; index++) begin
        if (!onu_valid[index] && (!onu_phase_engine(
                index
            ) || index == onu_engine) && $urandom_range(
                99
            ) < onu_rate[index]) begin
          onu_valid[index] = 1'b1;
          onu_req[index]   = random_onu_req(index, 1'b1);
        end
      end
    end
    @(negedge clk);
    retire_granted();
    while (tc_valid != '0 || onu_valid != '0) begin
      @(negedge clk);
      retire_granted();
    end
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    tc_valid = '0;
    tc_req = '0;
    onu_valid = '0;
    onu_req = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fill();

    // Pairs of phase engines never ask together in the design, so their check is off here
    for (int first = 0; first < TcReqs; first++) begin
      for (int second = first + 1; second < TcReqs; second++) begin
        if (tc_phase_engine(first) && tc_phase_engine(second)) begin
          $assertoff(0, u_co.olv_mem_tc_phase_engines_a, u_sr.olv_mem_tc_phase_engines_a);
        end
        tc_pair(first, second);
        $asserton(0, u_co.olv_mem_tc_phase_engines_a, u_sr.olv_mem_tc_phase_engines_a);
      end
    end
    for (int first = 0; first < OnuReqs; first++) begin
      for (int second = first + 1; second < OnuReqs; second++) begin
        if (onu_phase_engine(first) && onu_phase_engine(second)) begin
          $assertoff(0, u_co.olv_mem_onu_phase_engines_a, u_sr.olv_mem_onu_phase_engines_a);
        end
        onu_pair(first, second);
        $asserton(0, u_co.olv_mem_onu_phase_engines_a, u_sr.olv_mem_onu_phase_engines_a);
      end
    end

    random_traffic(RandomCycles);
    repeat (ReadLatency + 2) @(negedge clk);

    for (int index = 0; index < TcReqs; index++) begin
      if (tc_pending[index].size() != 0) begin
        errors++;
        $error("T-CONT requester %0d has reads that never returned", index);
      end
    end
    for (int index = 0; index < OnuReqs; index++) begin
      if (onu_pending[index].size() != 0) begin
        errors++;
        $error("ONU requester %0d has reads that never returned", index);
      end
    end
    for (int first = 0; first < TcReqs; first++) begin
      for (int second = first + 1; second < TcReqs; second++) begin
        if (!tc_pair_seen[first][second]) begin
          errors++;
          $error("T-CONT requesters %0d and %0d never contended", first, second);
        end
      end
    end
    for (int first = 0; first < OnuReqs; first++) begin
      for (int second = first + 1; second < OnuReqs; second++) begin
        if (!onu_pair_seen[first][second]) begin
          errors++;
          $error("ONU requesters %0d and %0d never contended", first, second);
        end
      end
    end

    if (tc_beside == 0 || tc_blocked == 0) begin
      errors++;
      $error(
          "T-CONT blind writes were never granted beside another access (%0d) or never held one back (%0d)",
          tc_beside, tc_blocked);
    end

    $display("T-CONT %0d reads %0d writes, %0d beside a blind write, %0d held back by one",
             tc_reads, tc_writes, tc_beside, tc_blocked);
    $display("ONU %0d reads %0d writes", onu_reads, onu_writes);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
