// Configuration command queue
//
// APB pushes are written into a ring at the tail and turn valid one cycle later. A strobe arms
// every valid entry, and an armed COMMIT at the head is what the sequencer's commit phase waits
// for. The head leaves when the engine finishes it, when its commit phase ends, or when the drain
// retires it in favour of a later armed COMMIT.

module olv_cfg_cmd_queue
  import olv_pkg::*;
  import olv_cfg_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig,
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
    output logic                                 push_read,

    // Frame sequence
    input  phase_e phase,
    input  logic   strobe,
    output logic   drained,
    output logic   commit_pending,

    // Engine and commit sweep
    output cmd_t head_cmd,
    output logic head_valid,
    output logic head_commit,
    output logic pop,
    input  logic engine_idle,
    input  logic finish,
    input  logic commit_active,
    input  logic commit_done
);

  localparam int unsigned Depth = Config.cmd_depth;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  cmd_t [Depth-1:0] queue;
  logic [Depth-1:0] queue_valid;
  logic [Depth-1:0] queue_armed;
  logic [Depth-1:0] queued_commit;
  logic [Depth-1:0] armed_commit;
  logic [Depth-1:0] head_onehot;
  logic [ PtrW-1:0] head;
  logic [ PtrW-1:0] tail;
  logic             push;
  logic             push_q;
  logic [ PtrW-1:0] push_slot;
  logic             commit_behind;
  logic             merge_retire;
  logic             commit_retire;
  logic             op_legal;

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
  assign drained = !commit_behind && engine_idle;

  // Two armed COMMITs take effect together, so the drain retires the first one unapplied
  assign merge_retire = (phase == PhDrain) && commit_pending && commit_behind && engine_idle &&
      !commit_active;
  assign commit_retire = commit_done;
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
`endif

endmodule
