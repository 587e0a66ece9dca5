// Command queue, command engine and the configuration sweeps
//
// Commands wait in a queue and run one at a time on the lowest-priority SRAM ports as
// read-modify-writes of the shadow lanes, and a COMMIT at the head holds back everything behind it
// until its commit phase (or until the drain retires it in favour of a later armed COMMIT). The
// commit sweep copies every shadow lane to its live lane with reads and writes interleaved on the
// sweep ports, resetting the state of a slot whose identity changes. After reset the same ports
// write every slot to its reset state before any command runs.

module olv_cfg_cmd
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig,
    localparam int unsigned OpW = 4,
    localparam int unsigned NumArgs = 4,
    localparam int unsigned RdWords = 10,
    localparam int unsigned ExecW = 8,
    localparam int unsigned QueueCountW = $clog2(Config.cmd_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Pushes from the register file
    input  logic                                 push_valid,
    input  logic [        OpW-1:0]               push_op,
    input  logic [    NumArgs-1:0][ApbDataW-1:0] push_args,
    output logic                                 push_ok,
    output logic [QueueCountW-1:0]               queue_count,
    output logic                                 commit_queued,

    // Results
    output logic [        1:0]               result,
    output logic [  ExecW-1:0]               executed,
    output logic                             refused,
    output logic                             read_done,
    output logic                             read_found,
    output logic [RdWords-1:0][ApbDataW-1:0] rd_data,

    // Frame sequence
    input  phase_e phase,
    input  logic   phase_start,
    input  logic   strobe,
    output logic   init_done,
    output logic   drained,
    output logic   commit_pending,
    output logic   commit_done,

    // T-CONT SRAM
    output logic      csw_tc_valid,
    output tc_req_t   csw_tc_req,
    input  logic      csw_tc_gnt,
    input  logic      csw_tc_rvalid,
    output logic      cmd_tc_valid,
    output tc_req_t   cmd_tc_req,
    input  logic      cmd_tc_gnt,
    input  logic      cmd_tc_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  tc_entry_t tc_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // ONU SRAM
    output logic       csw_onu_valid,
    output onu_req_t   csw_onu_req,
    input  logic       csw_onu_gnt,
    input  logic       csw_onu_rvalid,
    output logic       cmd_onu_valid,
    output onu_req_t   cmd_onu_req,
    input  logic       cmd_onu_gnt,
    input  logic       cmd_onu_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  onu_entry_t onu_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // Live parameters
    output sched_t                              sched,
    output logic   [MaxProfiles-1:0][WordW-1:0] overhead
);

  localparam int unsigned Depth = Config.cmd_depth;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Arg0W = 27;
  localparam int unsigned TcCountW = SlotW + 1;
  localparam int unsigned OnuCountW = OnuW + 1;
  localparam int unsigned SweepDepth = 3;
  localparam int unsigned SweepPtrW = 2;
  localparam int unsigned SweepCountW = 3;
  localparam int unsigned SettleCycles = ReadLatency + 1;
  localparam int unsigned SettleW = 2;
  localparam int unsigned PollPhaseW = 3;
  // A slot whose identity changes gets a fresh state lane only. Its status and hint lanes may
  // already hold a record or hint accepted in this frame, which the sweeps check against the live
  // Alloc-ID when they consume it, so the commit leaves them to their own writers.
  localparam logic [TcLanes-1:0] ResetLanes = TcLanes'(1 << LaneState);

  typedef enum logic [OpW-1:0] {
    OpNone       = 4'd0,
    OpTcontSet   = 4'd1,
    OpTcontDel   = 4'd2,
    OpOnuSet     = 4'd3,
    OpProfileSet = 4'd4,
    OpParamSet   = 4'd5,
    OpCommit     = 4'd6,
    OpReadTcont  = 4'd7,
    OpReadOnu    = 4'd8
  } op_e;

  typedef enum logic [1:0] {
    ResultOk       = 2'd0,
    ResultSlotBusy = 2'd1,
    ResultNotFound = 2'd2,
    ResultBadArg   = 2'd3
  } result_e;

  typedef enum logic [1:0] {
    ParamMinGrant     = 2'd0,
    ParamPollInterval = 2'd1,
    ParamDeadline     = 2'd2
  } param_e;

  typedef enum logic [2:0] {
    EngIdle,
    EngDecode,
    EngRead,
    EngWait,
    EngCheck,
    EngWrite
  } eng_state_e;

  typedef struct packed {
    op_e                 op;
    logic [Arg0W-1:0]    arg0;
    logic [ApbDataW-1:0] arg1;
    logic [RateW-1:0]    arg2;
    logic [RateW-1:0]    arg3;
  } cmd_t;

  // Argument layouts
  typedef struct packed {
    logic              hint_en;
    logic [1:0]        src;
    logic [OnuW-1:0]   onu;
    logic [1:0]        reserved;
    logic [AllocW-1:0] alloc_id;
  } tcont_arg_t;

  typedef struct packed {
    logic                active;
    logic [5:0]          reserved;
    logic [ProfileW-1:0] profile;
    logic [OnuW-1:0]     onu;
  } onu_arg_t;

  typedef struct packed {
    logic [WeightW-1:0] weight;
    logic [WordW-1:0]   max_words;
  } limit_arg_t;

  // RD_DATA layouts
  typedef struct packed {
    logic [3:0]        reserved_high;
    logic              valid;
    logic              hint_en;
    src_e              src;
    logic [OnuW-1:0]   onu;
    logic [1:0]        reserved_low;
    logic [AllocW-1:0] alloc_id;
  } conf_word_t;

  typedef struct packed {
    logic [7:0]         reserved;
    logic [WeightW-1:0] weight;
    logic [WordW-1:0]   max_words;
  } limit_word_t;

  typedef struct packed {
    logic [20:0]         reserved_high;
    logic [ProfileW-1:0] live_profile;
    logic                live_active;
    logic [4:0]          reserved_low;
    logic [ProfileW-1:0] shadow_profile;
    logic                shadow_active;
  } onu_word_t;

  // Shadow copy read by the commit sweep, with the reset decision
  typedef struct packed {
    logic     renew;
    tc_conf_t conf;
  } tc_copy_t;

  // Parts of the ONU entry that the commit sweep and ONU_SET write back as they read them
  typedef struct packed {
    onu_conf_t shadow;
    onu_list_t list;
  } onu_copy_t;

  typedef struct packed {
    onu_conf_t live;
    onu_list_t list;
  } onu_kept_t;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  function automatic logic [SweepPtrW-1:0] next_sweep_ptr(input logic [SweepPtrW-1:0] ptr);
    return (32'(ptr) == SweepDepth - 1) ? '0 : ptr + SweepPtrW'(1);
  endfunction

  // The pointers never pass the last entry; the guard keeps the read inside the array all the same
  function automatic logic [SweepPtrW-1:0] sweep_index(input logic [SweepPtrW-1:0] ptr);
    return (32'(ptr) < SweepDepth) ? ptr : '0;
  endfunction

  // The rates and reserved fields go unread here
  // verilator lint_off UNUSEDSIGNAL
  function automatic conf_word_t conf_word(input tc_conf_t conf);
    return
    '{
        reserved_high: '0,
        valid: conf.valid,
        hint_en: conf.hint_en,
        src: conf.src,
        onu: conf.onu,
        reserved_low: '0,
        alloc_id: conf.alloc_id
    }
    ;
  endfunction

  function automatic limit_word_t limit_word(input tc_conf_t conf);
    return '{reserved: '0, weight: conf.weight, max_words: conf.max_words};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Poll ages start from the slot's low bits
  function automatic tc_state_t reset_state(input logic [PollPhaseW-1:0] slot_low);
    tc_state_t state;
    state          = '0;
    state.poll_age = PollW'(slot_low);
    return state;
  endfunction

  // Queue
  cmd_t       [      Depth-1:0]            queue;
  logic       [      Depth-1:0]            queue_valid;
  logic       [      Depth-1:0]            queue_armed;
  logic       [      Depth-1:0]            queued_commit;
  logic       [      Depth-1:0]            armed_commit;
  logic       [      Depth-1:0]            head_onehot;
  logic       [       PtrW-1:0]            head;
  logic       [       PtrW-1:0]            tail;
  logic                                    push;
  logic                                    push_q;
  logic       [       PtrW-1:0]            push_slot;
  logic                                    push_read;
  cmd_t                                    head_cmd;
  logic                                    head_valid;
  logic                                    head_commit;
  logic                                    commit_behind;
  logic                                    pop;
  logic                                    merge_retire;
  logic                                    commit_retire;
  logic                                    op_legal;

  // Engine state
  eng_state_e                              eng_state;
  eng_state_e                              eng_next;
  cmd_t                                    active;
  tc_conf_t                                captured;
  logic                                    start;
  logic                                    finish;
  result_e                                 finish_result;
  logic                                    eng_tc_read;
  logic                                    eng_tc_write;
  logic                                    eng_onu_read;
  logic                                    eng_onu_write;
  logic                                    onu_write_ok;
  onu_kept_t                               onu_kept;
  logic                                    load_param;
  logic                                    load_overhead;

  // Sweep state
  logic                                    init_active;
  logic                                    init_writes_done;
  logic       [    SettleW-1:0]            settle;
  logic                                    commit_active;
  logic                                    commit_start;
  logic                                    commit_end;

  // Shadow parameters
  sched_t                                  shadow_sched;
  logic       [MaxProfiles-1:0][WordW-1:0] shadow_overhead;

  // Queue state
  assign op_legal = (push_op != OpNone) && (push_op <= OpReadOnu);
  assign push_ok  = op_legal && (32'(queue_count) + 32'(push_q) < Depth);
  assign push     = push_valid && push_ok;

  for (genvar index = 0; index < Depth; index++) begin : g_queue_flags
    assign queued_commit[index] = queue_valid[index] && (queue[index].op == OpCommit);
    assign armed_commit[index]  = queued_commit[index] && queue_armed[index];
    assign head_onehot[index]   = (32'(head) == index);
  end

  assign head_cmd = queue[head];
  assign head_valid = queue_valid[head];
  assign head_commit = head_valid && (head_cmd.op == OpCommit);
  assign commit_behind = ((armed_commit & ~head_onehot) != '0);
  assign commit_pending = head_commit && queue_armed[head];
  assign commit_queued = (queued_commit != '0);
  assign drained = !commit_behind && (eng_state == EngIdle);

  // Two armed COMMITs take effect together, so the drain retires the first one unapplied
  assign merge_retire = (phase == PhDrain) && commit_pending && commit_behind &&
      (eng_state == EngIdle) && !commit_active;
  assign pop = finish || merge_retire || commit_retire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q    <= 1'b0;
      push_slot <= '0;
      push_read <= 1'b0;
    end else begin
      push_q    <= push;
      push_slot <= tail;
      push_read <= push && ((push_op == OpReadTcont) || (push_op == OpReadOnu));
    end
  end

  // A push is written in the cycle of its APB write but turns valid one cycle later, so that a
  // write in the strobe's frame is not armed by that strobe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue       <= '0;
      queue_valid <= '0;
      queue_armed <= '0;
      head        <= '0;
      tail        <= '0;
      queue_count <= '0;
    end else begin
      if (strobe) begin
        queue_armed <= queue_armed | queue_valid;
      end

      if (pop) begin
        queue_valid[head] <= 1'b0;
        queue_armed[head] <= 1'b0;
        head              <= next_ptr(head);
      end

      if (push) begin
        queue[tail] <= '{
            op: op_e'(push_op),
            arg0: push_args[0][Arg0W-1:0],
            arg1: push_args[1],
            arg2: push_args[2][RateW-1:0],
            arg3: push_args[3][RateW-1:0]
        };
        tail <= next_ptr(tail);
      end

      if (push_q) begin
        queue_valid[push_slot] <= 1'b1;
        queue_armed[push_slot] <= 1'b0;
      end

      queue_count <= queue_count + QueueCountW'(push_q) - QueueCountW'(pop);
    end
  end

  // Argument fields
  logic       [  AllocW-1:0] arg_alloc;
  logic       [    OnuW-1:0] arg_onu;
  logic       [ProfileW-1:0] arg_onu_profile;
  logic                      arg_onu_active;
  logic       [ProfileW-1:0] arg_profile;
  param_e                    arg_param;
  logic       [   SlotW-1:0] arg_slot;
  tc_conf_t                  arg_conf;
  logic       [     WordW:0] fixed_words;
  logic                      bad_arg;
  // verilator lint_off UNUSEDSIGNAL
  tcont_arg_t                tcont_arg;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  onu_arg_t                  onu_arg;
  // verilator lint_on UNUSEDSIGNAL
  limit_arg_t                limit_arg;

  assign tcont_arg = tcont_arg_t'(active.arg0);
  assign onu_arg = onu_arg_t'(active.arg0);
  assign limit_arg = limit_arg_t'(active.arg3);
  assign arg_alloc = tcont_arg.alloc_id;
  assign arg_slot = SlotW'(arg_alloc & AllocW'(Config.num_tcont - 1));
  assign arg_onu_profile = onu_arg.profile;
  assign arg_onu_active = onu_arg.active;
  assign arg_profile = active.arg0[ProfileW-1:0];
  assign arg_param = param_e'(active.arg0[1:0]);
  assign arg_conf = '{
          valid: 1'b1,
          alloc_id: arg_alloc,
          onu: tcont_arg.onu,
          src: src_e'(tcont_arg.src),
          hint_en: tcont_arg.hint_en,
          fixed_rate: active.arg1[RateW-1:0],
          assured_rate: active.arg2,
          max_words: limit_arg.max_words,
          weight: limit_arg.weight
      };

  assign arg_onu = (active.op == OpTcontSet) ? tcont_arg.onu : onu_arg.onu;

  // Fixed rate rounded up to whole words
  assign fixed_words = (WordW + 1)'(active.arg1[RateW-1:FracW]) +
      (WordW + 1)'(active.arg1[FracW-1:0] != '0);

  always_comb begin
    bad_arg = 1'b0;
    case (active.op)
      OpTcontSet: begin
        bad_arg = (32'(arg_onu) >= Config.num_onu) || (tcont_arg.src == 2'd3) ||
            ((WordW + 1)'(arg_conf.max_words) < fixed_words);
      end
      OpOnuSet: begin
        bad_arg = (32'(arg_onu) >= Config.num_onu) || (32'(arg_onu_profile) >= Config.num_profile);
      end
      OpProfileSet: begin
        bad_arg = (32'(arg_profile) >= Config.num_profile);
      end
      OpParamSet: begin
        case (active.arg0[1:0])
          ParamMinGrant: bad_arg = (active.arg1 == '0) || (active.arg1 > 32'((1 << WordW) - 1));
          ParamPollInterval: bad_arg = (active.arg1 == '0) || (active.arg1 > 32'((1 << PollW) - 1));
          ParamDeadline: bad_arg = (active.arg1 == '0) || (active.arg1 > 32'(DeadlineMax));
          default: bad_arg = 1'b1;
        endcase
      end
      OpReadOnu: begin
        bad_arg = (32'(arg_onu) >= Config.num_onu);
      end
      default: bad_arg = 1'b0;
    endcase
  end

  // Engine
  logic       read_hit;
  // verilator lint_off UNUSEDSIGNAL
  conf_word_t read_shadow;
  conf_word_t read_live;
  // verilator lint_on UNUSEDSIGNAL

  // ONU_SET rewrites the whole ONU entry, so it reads and writes it only outside the sweeps, whose
  // list writes carry the rest of the entry as they read it. A drain waits for the engine, so no
  // sweep starts between the read and the write.
  assign onu_write_ok = !(phase inside {PhFixed, PhAssured, PhSurplus});

  // The head command stays in place until it finishes, so the engine reads it there
  assign active = head_cmd;
  assign start = (eng_state == EngIdle) && head_valid && !head_commit && init_done &&
      !commit_active && !commit_retire && (phase != PhCommit);

  // The read results sit in RD_DATA0 and RD_DATA4 by the time of the check
  assign read_shadow = conf_word_t'(rd_data[0]);
  assign read_live = conf_word_t'(rd_data[4]);
  assign read_hit = (read_shadow.valid && (read_shadow.alloc_id == arg_alloc)) ||
      (read_live.valid && (read_live.alloc_id == arg_alloc));

  always_comb begin
    eng_next      = eng_state;
    finish        = 1'b0;
    finish_result = ResultOk;
    eng_tc_read   = 1'b0;
    eng_tc_write  = 1'b0;
    eng_onu_read  = 1'b0;
    eng_onu_write = 1'b0;
    load_param    = 1'b0;
    load_overhead = 1'b0;
    case (eng_state)
      EngIdle: begin
        if (start) eng_next = EngDecode;
      end

      EngDecode: begin
        if (bad_arg) begin
          finish        = 1'b1;
          finish_result = ResultBadArg;
        end else begin
          case (active.op)
            OpTcontSet, OpTcontDel, OpReadTcont, OpReadOnu, OpOnuSet: eng_next = EngRead;
            OpProfileSet: begin
              load_overhead = 1'b1;
              finish        = 1'b1;
            end
            OpParamSet: begin
              load_param = 1'b1;
              finish     = 1'b1;
            end
            default:                                                  finish = 1'b1;
          endcase
        end
      end

      EngRead: begin
        if (active.op == OpReadOnu || active.op == OpOnuSet) begin
          eng_onu_read = (active.op == OpReadOnu) || onu_write_ok;
          if (cmd_onu_gnt) eng_next = EngWait;
        end else begin
          eng_tc_read = 1'b1;
          if (cmd_tc_gnt) eng_next = EngWait;
        end
      end

      EngWait: begin
        if (cmd_tc_rvalid || cmd_onu_rvalid) eng_next = EngCheck;
      end

      EngCheck: begin
        case (active.op)
          OpTcontSet: begin
            if (captured.valid && (captured.alloc_id != arg_alloc)) begin
              finish        = 1'b1;
              finish_result = ResultSlotBusy;
            end else begin
              eng_next = EngWrite;
            end
          end
          OpTcontDel: begin
            if (!(captured.valid && (captured.alloc_id == arg_alloc))) begin
              finish        = 1'b1;
              finish_result = ResultNotFound;
            end else begin
              eng_next = EngWrite;
            end
          end
          OpReadTcont: begin
            finish        = 1'b1;
            finish_result = read_hit ? ResultOk : ResultNotFound;
          end
          OpOnuSet: eng_next = EngWrite;
          default:  finish = 1'b1;
        endcase
      end

      EngWrite: begin
        if (active.op == OpOnuSet) begin
          eng_onu_write = 1'b1;
          finish        = cmd_onu_gnt;
        end else begin
          eng_tc_write = 1'b1;
          finish       = cmd_tc_gnt;
        end
      end

      default: eng_next = EngIdle;
    endcase

    if (finish) eng_next = EngIdle;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state <= EngIdle;
      captured  <= '0;
      onu_kept  <= '0;
    end else begin
      eng_state <= eng_next;
      if ((eng_state == EngWait) && cmd_tc_rvalid) captured <= tc_rdata.shadow;
      if ((eng_state == EngWait) && cmd_onu_rvalid) begin
        onu_kept <= '{live: onu_rdata.live, list: onu_rdata.list};
      end
    end
  end

  // Engine requests
  tc_conf_t write_conf;

  always_comb begin
    write_conf = captured;
    write_conf.valid = 1'b0;
    if (active.op == OpTcontSet) write_conf = arg_conf;
  end

  assign cmd_tc_valid = eng_tc_read || eng_tc_write;
  always_comb begin
    cmd_tc_req = '0;
    cmd_tc_req.slot = arg_slot;
    cmd_tc_req.lane_we[LaneShadow] = eng_tc_write;
    cmd_tc_req.wdata.shadow = write_conf;
  end

  assign cmd_onu_valid = eng_onu_read || eng_onu_write;
  always_comb begin
    cmd_onu_req = '0;
    cmd_onu_req.onu = arg_onu;
    cmd_onu_req.lane_we = {OnuLanes{eng_onu_write}};
    cmd_onu_req.wdata.shadow = '{active: arg_onu_active, profile: arg_onu_profile};
    cmd_onu_req.wdata.live = onu_kept.live;
    cmd_onu_req.wdata.list = onu_kept.list;
  end

  // Results
  logic finish_read;

  assign finish_read = finish && ((active.op == OpReadTcont) || (active.op == OpReadOnu));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result     <= ResultOk;
      executed   <= '0;
      refused    <= 1'b0;
      read_done  <= 1'b0;
      read_found <= 1'b0;
    end else begin
      refused <= finish && (finish_result != ResultOk);
      if (pop) begin
        result   <= finish ? finish_result : ResultOk;
        executed <= executed + ExecW'(1);
      end

      // A newer read still to come outranks the one that just finished
      if (push_read) begin
        read_done  <= 1'b0;
        read_found <= 1'b0;
      end else if (finish_read) begin
        read_done  <= 1'b1;
        read_found <= (finish_result == ResultOk);
      end
    end
  end

  // Read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data <= '0;
    end else if ((eng_state == EngWait) && cmd_tc_rvalid && (active.op == OpReadTcont)) begin
      rd_data[0] <= conf_word(tc_rdata.shadow);
      rd_data[1] <= ApbDataW'(tc_rdata.shadow.fixed_rate);
      rd_data[2] <= ApbDataW'(tc_rdata.shadow.assured_rate);
      rd_data[3] <= limit_word(tc_rdata.shadow);
      rd_data[4] <= conf_word(tc_rdata.live);
      rd_data[5] <= ApbDataW'(tc_rdata.live.fixed_rate);
      rd_data[6] <= ApbDataW'(tc_rdata.live.assured_rate);
      rd_data[7] <= limit_word(tc_rdata.live);
      rd_data[8] <= {tc_rdata.state.grant, tc_rdata.state.demand};
      rd_data[9] <= ApbDataW'(tc_rdata.state.deficit);
    end else if ((eng_state == EngWait) && cmd_onu_rvalid && (active.op == OpReadOnu)) begin
      rd_data[0] <= onu_word_t'{
          reserved_high: '0,
          live_profile: onu_rdata.live.profile,
          live_active: onu_rdata.live.active,
          reserved_low: '0,
          shadow_profile: onu_rdata.shadow.profile,
          shadow_active: onu_rdata.shadow.active
      };
    end
  end

  // Shadow and live parameters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_sched <= '{
          min_grant: WordW'(MinGrantDefault),
          poll_interval: PollW'(PollIntervalDefault),
          deadline: CycleW'(DeadlineDefault)
      };
      shadow_overhead <= '0;
      sched <= '{
          min_grant: WordW'(MinGrantDefault),
          poll_interval: PollW'(PollIntervalDefault),
          deadline: CycleW'(DeadlineDefault)
      };
      overhead <= '0;
    end else begin
      if (load_param) begin
        case (arg_param)
          ParamMinGrant: shadow_sched.min_grant <= active.arg1[WordW-1:0];
          ParamPollInterval: shadow_sched.poll_interval <= active.arg1[PollW-1:0];
          default: shadow_sched.deadline <= active.arg1[CycleW-1:0];
        endcase
      end
      if (load_overhead) shadow_overhead[arg_profile] <= active.arg1[WordW-1:0];
      if (commit_start) begin
        sched    <= shadow_sched;
        overhead <= shadow_overhead;
      end
    end
  end

  // T-CONT sweep
  tc_copy_t [ SweepDepth-1:0] tc_fifo;
  logic     [  SweepPtrW-1:0] tc_fifo_head;
  logic     [  SweepPtrW-1:0] tc_fifo_tail;
  logic     [SweepCountW-1:0] tc_fifo_count;
  logic     [SweepCountW-1:0] tc_in_flight;
  logic     [   TcCountW-1:0] tc_next_read;
  logic     [   TcCountW-1:0] tc_next_write;
  logic                       tc_reads_left;
  logic                       tc_writes_left;
  logic                       tc_init_write;
  logic                       tc_copy_write;
  logic                       tc_copy_read;
  tc_copy_t                   tc_copy;
  logic                       identity_change;

  assign tc_reads_left = (32'(tc_next_read) < Config.num_tcont);
  assign tc_writes_left = (32'(tc_next_write) < Config.num_tcont);
  assign tc_copy = tc_fifo[sweep_index(tc_fifo_head)];
  assign identity_change = (tc_rdata.shadow.valid != tc_rdata.live.valid) ||
      (tc_rdata.shadow.alloc_id != tc_rdata.live.alloc_id) ||
      (tc_rdata.shadow.onu != tc_rdata.live.onu) || (tc_rdata.shadow.src != tc_rdata.live.src);

  // Writes go first so that read results never pile up
  assign tc_init_write = init_active && tc_writes_left;
  assign tc_copy_write = commit_active && (tc_fifo_count != '0);
  assign tc_copy_read = commit_active && !tc_copy_write && tc_reads_left &&
      (32'(tc_in_flight) < SweepDepth);

  assign csw_tc_valid = tc_init_write || tc_copy_write || tc_copy_read;

  always_comb begin
    csw_tc_req = '0;
    csw_tc_req.slot = SlotW'(tc_copy_read ? tc_next_read : tc_next_write);
    csw_tc_req.wdata.state = reset_state(tc_next_write[PollPhaseW-1:0]);
    if (tc_init_write) begin
      csw_tc_req.lane_we = '1;
    end else if (tc_copy_write) begin
      csw_tc_req.lane_we = (TcLanes'(1) << LaneLive) | (tc_copy.renew ? ResetLanes : '0);
      csw_tc_req.wdata.live = tc_copy.conf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_fifo       <= '0;
      tc_fifo_head  <= '0;
      tc_fifo_tail  <= '0;
      tc_fifo_count <= '0;
      tc_in_flight  <= '0;
      tc_next_read  <= '0;
      tc_next_write <= '0;
    end else begin
      if (commit_start) begin
        tc_next_read  <= '0;
        tc_next_write <= '0;
      end else if (csw_tc_gnt) begin
        if (tc_copy_read) tc_next_read <= tc_next_read + TcCountW'(1);
        else tc_next_write <= tc_next_write + TcCountW'(1);
      end

      if (csw_tc_rvalid) begin
        tc_fifo[tc_fifo_tail] <= '{renew: identity_change, conf: tc_rdata.shadow};
        tc_fifo_tail <= next_sweep_ptr(tc_fifo_tail);
      end
      if (tc_copy_write && csw_tc_gnt) tc_fifo_head <= next_sweep_ptr(tc_fifo_head);

      tc_fifo_count <= tc_fifo_count + SweepCountW'(csw_tc_rvalid) -
          SweepCountW'(tc_copy_write && csw_tc_gnt);
      tc_in_flight <= tc_in_flight + SweepCountW'(tc_copy_read && csw_tc_gnt) -
          SweepCountW'(tc_copy_write && csw_tc_gnt);
    end
  end

  // ONU sweep; the list half of the entry is written back with the live copy, since the two
  // share one RAM
  onu_copy_t [ SweepDepth-1:0] onu_fifo;
  onu_copy_t                   onu_copy;
  logic      [  SweepPtrW-1:0] onu_fifo_head;
  logic      [  SweepPtrW-1:0] onu_fifo_tail;
  logic      [SweepCountW-1:0] onu_fifo_count;
  logic      [SweepCountW-1:0] onu_in_flight;
  logic      [  OnuCountW-1:0] onu_next_read;
  logic      [  OnuCountW-1:0] onu_next_write;
  logic                        onu_reads_left;
  logic                        onu_writes_left;
  logic                        onu_init_write;
  logic                        onu_copy_write;
  logic                        onu_copy_read;

  assign onu_copy = onu_fifo[sweep_index(onu_fifo_head)];

  assign onu_reads_left = (32'(onu_next_read) < Config.num_onu);
  assign onu_writes_left = (32'(onu_next_write) < Config.num_onu);

  assign onu_init_write = init_active && onu_writes_left;
  assign onu_copy_write = commit_active && (onu_fifo_count != '0);
  assign onu_copy_read = commit_active && !onu_copy_write && onu_reads_left &&
      (32'(onu_in_flight) < SweepDepth);

  assign csw_onu_valid = onu_init_write || onu_copy_write || onu_copy_read;

  always_comb begin
    csw_onu_req = '0;
    csw_onu_req.onu = OnuW'(onu_copy_read ? onu_next_read : onu_next_write);
    if (onu_init_write) begin
      csw_onu_req.lane_we = '1;
    end else if (onu_copy_write) begin
      csw_onu_req.lane_we = '1;
      csw_onu_req.wdata.shadow = onu_copy.shadow;
      csw_onu_req.wdata.live = onu_copy.shadow;
      csw_onu_req.wdata.list = onu_copy.list;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      onu_fifo       <= '0;
      onu_fifo_head  <= '0;
      onu_fifo_tail  <= '0;
      onu_fifo_count <= '0;
      onu_in_flight  <= '0;
      onu_next_read  <= '0;
      onu_next_write <= '0;
    end else begin
      if (commit_start) begin
        onu_next_read  <= '0;
        onu_next_write <= '0;
      end else if (csw_onu_gnt) begin
        if (onu_copy_read) onu_next_read <= onu_next_read + OnuCountW'(1);
        else onu_next_write <= onu_next_write + OnuCountW'(1);
      end

      if (csw_onu_rvalid) begin
        onu_fifo[onu_fifo_tail] <= '{shadow: onu_rdata.shadow, list: onu_rdata.list};
        onu_fifo_tail <= next_sweep_ptr(onu_fifo_tail);
      end
      if (onu_copy_write && csw_onu_gnt) onu_fifo_head <= next_sweep_ptr(onu_fifo_head);

      onu_fifo_count <= onu_fifo_count + SweepCountW'(csw_onu_rvalid) -
          SweepCountW'(onu_copy_write && csw_onu_gnt);
      onu_in_flight <= onu_in_flight + SweepCountW'(onu_copy_read && csw_onu_gnt) -
          SweepCountW'(onu_copy_write && csw_onu_gnt);
    end
  end

  // Sweep control
  assign commit_start = phase_start && (phase == PhCommit);
  assign commit_end = commit_active && !tc_writes_left && !onu_writes_left;
  assign init_writes_done = init_active && !tc_writes_left && !onu_writes_left;
  assign commit_retire = commit_done;

  // The first command may write a slot the sweep has just written, so init_done waits out the
  // SRAM's write history to keep a single writer per lane in that window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active   <= 1'b1;
      settle        <= '0;
      init_done     <= 1'b0;
      commit_active <= 1'b0;
      commit_done   <= 1'b0;
    end else begin
      if (init_writes_done) init_active <= 1'b0;
      if (!init_active && !init_done) begin
        settle <= settle + SettleW'(1);
        if (32'(settle) == SettleCycles - 1) init_done <= 1'b1;
      end

      commit_done <= commit_end;
      if (commit_start) commit_active <= 1'b1;
      else if (commit_end) commit_active <= 1'b0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_cfg_cmd_queue_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= Depth);

  olv_cfg_cmd_queue_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) == $countones(queue_valid));

  olv_cfg_cmd_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> !queue_valid[tail] && !(push_q && push_slot == tail));

  olv_cfg_cmd_pop_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  olv_cfg_cmd_one_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {finish, merge_retire, commit_retire}
  ));

  olv_cfg_cmd_retire_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_retire |-> commit_pending);

  olv_cfg_cmd_commit_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_start |-> commit_pending && drained && init_done && !commit_active);

  olv_cfg_cmd_sweep_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_active && (eng_state != EngIdle)));

  olv_cfg_cmd_init_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_state != EngIdle) |-> init_done);

  olv_cfg_cmd_init_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_active && commit_active));

  olv_cfg_cmd_tc_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tc_init_write, tc_copy_write, tc_copy_read}
  ));

  olv_cfg_cmd_onu_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {onu_init_write, onu_copy_write, onu_copy_read}
  ));

  olv_cfg_cmd_engine_one_port_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {eng_tc_read, eng_tc_write, eng_onu_read, eng_onu_write}
  ));

  olv_cfg_cmd_tc_fifo_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(tc_fifo_count) <= SweepDepth && tc_fifo_count <= tc_in_flight);

  olv_cfg_cmd_onu_fifo_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(onu_fifo_count) <= SweepDepth && onu_fifo_count <= onu_in_flight);

  olv_cfg_cmd_tc_rvalid_a :
  assert property (@(posedge clk) disable iff (!rst_n) csw_tc_rvalid |-> commit_active);

  olv_cfg_cmd_onu_rvalid_a :
  assert property (@(posedge clk) disable iff (!rst_n) csw_onu_rvalid |-> commit_active);

  olv_cfg_cmd_onu_write_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) eng_onu_write |-> onu_write_ok);

  olv_cfg_cmd_engine_rvalid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tc_rvalid || cmd_onu_rvalid |-> eng_state == EngWait);

  olv_cfg_cmd_tc_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_end |-> tc_in_flight == '0 && onu_in_flight == '0);

  // Reference queue of the commands taken, oldest first
  cmd_t                   model_queue [Depth];
  logic        [PtrW-1:0] model_read;
  logic        [PtrW-1:0] model_put;
  int unsigned            model_count;
  logic                   model_ok;
  logic                   model_take;

  assign model_ok = (push_op >= OpW'(OpTcontSet)) && (push_op <= OpW'(OpReadOnu)) &&
      (model_count < Depth);
  assign model_take = push_valid && model_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_read  <= '0;
      model_put   <= '0;
      model_count <= 0;
    end else begin
      if (pop) model_read <= next_ptr(model_read);
      if (model_take) model_put <= next_ptr(model_put);
      model_count <= model_count + 32'(model_take) - 32'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (model_take) begin
      model_queue[model_put] <= '{
          op: op_e'(push_op),
          arg0: push_args[0][Arg0W-1:0],
          arg1: push_args[1],
          arg2: push_args[2][RateW-1:0],
          arg3: push_args[3][RateW-1:0]
      };
    end
  end

  olv_cfg_cmd_push_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_ok == model_ok);

  olv_cfg_cmd_entries_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(queue_count) + 32'(push_q) == model_count);

  olv_cfg_cmd_pop_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> model_count != 0);

  olv_cfg_cmd_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_count != 0 |-> head_cmd == model_queue[model_read]);

  // Valid entries run from the head, and the tail follows them and any push in flight
  olv_cfg_cmd_tail_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(tail) == (32'(head) + 32'(queue_count) + 32'(push_q)) % Depth);

  olv_cfg_cmd_push_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_q |-> 32'(push_slot) == (32'(head) + 32'(queue_count)) % Depth);

  for (genvar index = 0; index < Depth; index++) begin : g_run_check
    olv_cfg_cmd_valid_run_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_valid[index] == ((index + Depth - 32'(head)) % Depth < 32'(queue_count)));
  end

  // The engine and the commit sweep work only on a head of their own kind
  olv_cfg_cmd_engine_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_state != EngIdle |-> head_valid && !head_commit && !commit_active && !commit_done);

  olv_cfg_cmd_commit_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_active || commit_done |-> commit_pending && phase == PhCommit);
`endif

endmodule
