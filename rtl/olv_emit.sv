// Record emitter
//
// Records from the packer pass through a two-entry queue to the framer and are counted there. Once
// the packer is done and the queue is empty the map completes, unless the strobe or the deadline
// comes first, in which case the queue is dropped and the map aborted instead. Records that arrive
// while no map is being collected are taken and dropped, so an abandoned walk never blocks. One
// abort also follows every reset, because the framer may still hold records of a map it cut.

module olv_emit
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig,
    parameter type rec_t = olv_pkg::record_t
) (
    input logic clk,
    input logic rst_n,

    // Frame sequence
    input phase_e              phase,
    input logic                phase_start,
    input logic                abandon,
    input logic                strobe,
    input logic   [CycleW-1:0] cycle,
    // verilator lint_off UNUSEDSIGNAL
    input sched_t              sched,
    // verilator lint_on UNUSEDSIGNAL

    // Packer
    input  logic in_valid,
    output logic in_ready,
    input  rec_t in_rec,
    input  logic pack_done,

    // Framer
    output logic                     rec_valid,
    input  logic                     rec_ready,
    output rec_t                     rec,
    output logic                     map_done,
    output map_status_e              map_status,
    output logic        [CountW-1:0] map_count,
    output logic                     map_abort,

    // Sequencer and registers
    output logic              deadline_hit,
    output logic              map_complete,
    output logic [CycleW-1:0] done_cycle,

    output events_t events
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = 2;

  // Map state
  logic                          pack_start;
  logic                          collecting;
  logic                          pack_seen;
  logic                          map_open;
  logic                          map_pending;
  logic        [     CycleW-1:0] pass_deadline;
  logic        [     CycleW-1:0] deadline;
  map_status_e                   mode;
  logic                          finish;
  logic                          strobe_cycle;
  logic                          deadline_now;
  logic                          lost_now;
  logic                          drop;

  // Record queue
  rec_t        [ QueueDepth-1:0] queue;
  logic                          queue_wr;
  logic                          queue_rd;
  logic        [QueueCountW-1:0] queue_count;
  logic                          push;
  logic                          pop;

  assign pack_start = phase_start && (phase == PhPack || phase == PhFallback);

  // Completion and aborts
  //
  // The strobe reaches us through the sequencer a cycle late, so we watch for cycle 0 of the frame
  // instead, which is the framer's strobe cycle itself. A map_done there is too late: the map
  // counts as lost and is aborted in the next cycle, and it does not complete the pass.
  assign strobe_cycle = (cycle == '0);
  assign finish = collecting && pack_seen && (queue_count == '0);
  assign map_done = finish && !strobe && !abandon;
  assign deadline_now = map_pending && !map_done && (cycle == deadline);
  assign lost_now = strobe_cycle && map_open;
  assign drop = deadline_now || lost_now || abandon;

  assign deadline_hit = deadline_now;
  assign map_complete = map_done && !lost_now;
  assign map_status = mode;
  assign done_cycle = cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collecting <= 1'b0;
      pack_seen  <= 1'b0;
      mode       <= MapNone;
      map_count  <= '0;
    end else if (pack_start) begin
      collecting <= 1'b1;
      pack_seen  <= 1'b0;
      mode       <= (phase == PhFallback) ? MapFallback : MapNormal;
      map_count  <= '0;
    end else if (drop || map_done) begin
      collecting <= 1'b0;
      pack_seen  <= 1'b0;
    end else begin
      if (collecting && pack_done) begin
        pack_seen <= 1'b1;
      end
      if (pop) begin
        map_count <= map_count + 1'b1;
      end
    end
  end

  // Deadline of the pass
  //
  // The map of a pass is open from the sequencer's strobe, whatever phase the sequencer is still
  // finishing, so that a deadline of one or two cycles is caught before the drain has begun. The
  // deadline is taken at that strobe and held for the whole pass, because the pass's own commit
  // phase may change the live one. We take it one cycle after the framer's strobe so that a
  // commit phase of the pass before, starting in the strobe cycle, has already loaded it.
  assign map_pending = map_open || strobe;
  assign deadline = strobe ? sched.deadline : pass_deadline;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_deadline <= '0;
    end else if (strobe) begin
      pass_deadline <= sched.deadline;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_open <= 1'b0;
    end else if (map_done || deadline_now || strobe_cycle) begin
      map_open <= 1'b0;
    end else if (strobe || (phase_start && phase == PhFallback)) begin
      map_open <= 1'b1;
    end
  end

  // Abort after reset
  logic reset_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_abort <= 1'b1;
    end else begin
      reset_abort <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_abort <= 1'b0;
      events    <= '0;
    end else begin
      map_abort            <= deadline_now || lost_now || reset_abort;
      events               <= '0;
      events.deadline_miss <= deadline_now;
      events.map_lost      <= lost_now;
      events.fallback      <= map_complete && (mode == MapFallback);
    end
  end

  // Record queue; nothing is kept across a drop or a new walk
  assign in_ready = !collecting || (queue_count != QueueCountW'(QueueDepth));
  assign push = in_valid && collecting && (queue_count != QueueCountW'(QueueDepth)) && !drop &&
      !pack_start;
  assign pop = rec_valid && rec_ready;
  assign rec_valid = (queue_count != '0);
  assign rec = queue[queue_rd];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue       <= '0;
      queue_wr    <= 1'b0;
      queue_rd    <= 1'b0;
      queue_count <= '0;
    end else if (drop || pack_start) begin
      queue_wr    <= 1'b0;
      queue_rd    <= 1'b0;
      queue_count <= '0;
    end else begin
      if (push) begin
        queue[queue_wr] <= in_rec;
        queue_wr <= !queue_wr;
      end
      if (pop) begin
        queue_rd <= !queue_rd;
      end
      queue_count <= queue_count + QueueCountW'(push) - QueueCountW'(pop);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [WordW:0] rec_end;
  logic [WordW:0] last_end;
  logic           complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete <= 1'b0;
    end else if (strobe) begin
      complete <= 1'b0;
    end else if (map_done) begin
      complete <= 1'b1;
    end
  end

  // Map of the pass still owed: from the sequencer's strobe to map_done or map_abort
  logic check_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_owed <= 1'b0;
    end else if (strobe) begin
      check_owed <= 1'b1;
    end else if (map_done || map_abort || strobe_cycle) begin
      check_owed <= 1'b0;
    end
  end

  // With no map_done by cycle D, map_abort comes in cycle D + 1
  olv_emit_abort_by_deadline_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_owed |-> 32'(cycle) <= 32'(pass_deadline) + 1);

  assign rec_end = (WordW + 1)'(rec.start) + (WordW + 1)'(rec.grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_end <= '0;
    end else if (map_done || map_abort || pack_start) begin
      last_end <= '0;
    end else if (pop) begin
      last_end <= rec_end;
    end
  end

  olv_emit_rec_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready && !drop && !pack_start |=> rec_valid && $stable(
      rec
  ));

  olv_emit_grant_nonzero_a :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec.grant != '0);

  olv_emit_start_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !map_abort |-> (WordW + 1)'(rec.start) >= last_end);

  olv_emit_in_frame_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> 32'(rec_end) <= Config.frame_words);

  olv_emit_done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) map_done |-> !complete && collecting);

  olv_emit_done_or_abort_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(map_done && (map_abort || deadline_hit)));

  olv_emit_done_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) map_done |-> map_open);

  // A map_done in the framer's strobe cycle is too late, so the map is lost and aborted
  olv_emit_late_done_abort_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_done && strobe_cycle |=> map_abort && events.map_lost);

  olv_emit_done_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) map_done |-> !rec_valid);

  olv_emit_no_record_with_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(pack_done && in_valid));

  // One abort in the first cycle after reset, and no map can be open by then
  olv_emit_reset_abort_a :
  assert property (@(posedge clk) disable iff (!rst_n) reset_abort |-> !map_open && !collecting);

  olv_emit_reset_abort_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(reset_abort) |-> map_abort);

  olv_emit_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QueueCountW'(QueueDepth));
`endif

endmodule
