// Configuration command engine
//
// The engine runs the command at the head of the queue, one at a time, on the lowest-priority
// ports of the two SRAMs. Table commands are read-modify-writes of the shadow lanes, reads fill
// RD_DATA, and PROFILE_SET and PARAM_SET load shadow registers that a commit phase copies to the
// live parameters. Every command ends with a result code.

module olv_cfg_cmd_exec
  import olv_pkg::*;
  import olv_cfg_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig,
    parameter type tc_request_t = olv_pkg::tc_req_t,
    parameter type tc_response_t = olv_pkg::tc_entry_t,
    parameter type onu_request_t = olv_pkg::onu_req_t,
    parameter type onu_response_t = olv_pkg::onu_entry_t
) (
    input logic clk,
    input logic rst_n,

    // Queue
    input  cmd_t head_cmd,
    input  logic head_valid,
    input  logic head_commit,
    input  logic pop,
    input  logic push_read,
    output logic engine_idle,
    output logic finish,

    // Results
    output logic [        1:0]               result,
    output logic [  ExecW-1:0]               executed,
    output logic                             refused,
    output logic                             read_done,
    output logic                             read_found,
    output logic [RdWords-1:0][ApbDataW-1:0] rd_data,

    // Frame sequence and commit sweep
    input phase_e phase,
    input logic   init_done,
    input logic   commit_start,
    input logic   commit_active,
    input logic   commit_done,

    // T-CONT SRAM
    output logic         cmd_tc_valid,
    output tc_request_t  cmd_tc_req,
    input  logic         cmd_tc_gnt,
    input  logic         cmd_tc_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  tc_response_t tc_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // ONU SRAM
    output logic          cmd_onu_valid,
    output onu_request_t  cmd_onu_req,
    input  logic          cmd_onu_gnt,
    input  logic          cmd_onu_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input  onu_response_t onu_rdata,
    // verilator lint_on UNUSEDSIGNAL

    // Live parameters
    output sched_t                              sched,
    output logic   [MaxProfiles-1:0][WordW-1:0] overhead
);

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

  // Parts of the ONU entry that ONU_SET writes back as it reads them
  typedef struct packed {
    onu_conf_t live;
    onu_list_t list;
  } onu_kept_t;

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

  // Engine state
  eng_state_e                              eng_state;
  eng_state_e                              eng_next;
  cmd_t                                    active;
  tc_conf_t                                captured;
  logic                                    start;
  result_e                                 finish_result;
  logic                                    eng_tc_read;
  logic                                    eng_tc_write;
  logic                                    eng_onu_read;
  logic                                    eng_onu_write;
  logic                                    onu_write_ok;
  onu_kept_t                               onu_kept;
  logic                                    load_param;
  logic                                    load_overhead;

  // Shadow parameters
  sched_t                                  shadow_sched;
  logic       [MaxProfiles-1:0][WordW-1:0] shadow_overhead;

  assign engine_idle = (eng_state == EngIdle);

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
      !commit_active && !commit_done && (phase != PhCommit);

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
      rd_data[9] <= {
        {(ApbDataW - DeficitW) {tc_rdata.state.deficit[DeficitW-1]}}, tc_rdata.state.deficit
      };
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

  // Assertions
`ifndef SYNTHESIS
  olv_cfg_cmd_sweep_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_active && (eng_state != EngIdle)));

  olv_cfg_cmd_init_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_state != EngIdle) |-> init_done);

  olv_cfg_cmd_engine_one_port_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {eng_tc_read, eng_tc_write, eng_onu_read, eng_onu_write}
  ));

  olv_cfg_cmd_onu_write_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) eng_onu_write |-> onu_write_ok);

  olv_cfg_cmd_engine_rvalid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tc_rvalid || cmd_onu_rvalid |-> eng_state == EngWait);

  // The engine works only on a head of its own kind
  olv_cfg_cmd_engine_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_state != EngIdle |-> head_valid && !head_commit && !commit_active && !commit_done);
`endif

endmodule
