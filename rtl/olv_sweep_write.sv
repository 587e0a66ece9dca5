// Write-back stage of the sweep engine
//
// The stage takes a slot from the charge step, builds the state lane from it and holds that write
// and the ONU list write until olv_sweep has granted both. A state write that is granted shows the
// slot to the sums of the sweep, which return the counted flags the ONU write leaves for a burst
// that is still closed.

module olv_sweep_write
  import olv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sweep control
    input sweep_mode_e                 mode,
    input logic                        abandon,
    input logic        [SweepTagW-1:0] sweep_tag,

    // Slot from the charge step
    input  logic        fire,
    input  sweep_post_t post_d,
    input  logic        post_list,
    output logic        free,
    output logic        busy,

    // Write-back
    output logic                    wr_valid,
    input  logic                    wr_done,
    output logic      [  SlotW-1:0] wr_slot,
    output logic      [TcLanes-1:0] wr_lanes,
    output tc_state_t               wr_state,
    output logic                    link_valid,
    input  logic                    link_done,
    output logic      [   OnuW-1:0] link_onu,
    output onu_conf_t               link_shadow,
    output onu_conf_t               link_live,
    output onu_list_t               link_list,
    output logic                    link_flags,

    // Slot shown to the sums
    output logic                     visit_take,
    output logic                     visit_leave,
    output logic      [    OnuW-1:0] visit_onu,
    output tc_conf_t                 visit_conf,
    output tc_state_t                visit_state,
    output logic                     visit_eligible,
    output logic                     visit_again,
    output logic      [     WordW:0] visit_extras,
    output logic      [DeficitW-1:0] visit_product,
    output logic                     visit_counted,
    output logic                     visit_counted_level,
    output logic                     visit_mark,
    input  logic                     mark_counted,
    input  logic                     mark_counted_level
);

  sweep_post_t post_q;
  logic        post_valid;
  logic        post_link;
  logic        post_leave;
  tc_state_t   state_new;

  // The state write and the list write are granted apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_valid <= 1'b0;
      post_link  <= 1'b0;
    end else if (abandon) begin
      post_valid <= 1'b0;
      post_link  <= 1'b0;
    end else if (fire) begin
      post_valid <= 1'b1;
      post_link  <= post_list;
    end else begin
      if (wr_done) post_valid <= 1'b0;
      if (link_done) post_link <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      post_q <= post_d;
    end
  end

  assign free = !post_valid && !post_link;
  assign busy = post_valid || post_link;

  // State lane
  always_comb begin
    state_new = post_q.state;
    if (post_q.alloc) begin
      state_new.alloc = 1'b1;
      state_new.poll_age = '0;
      if (mode == SweepFixed) begin
        state_new.grant_fixed = post_q.data;
        state_new.alloc_fixed = 1'b1;
      end
    end
    if (post_q.link) begin
      state_new.next = post_q.next;
    end
  end

  assign wr_valid = post_valid;
  assign wr_slot = post_q.slot;
  assign wr_lanes = post_q.lanes;
  assign wr_state = state_new;
  assign link_valid = post_link;
  assign link_onu = post_q.onu;
  assign link_shadow = post_q.onu_shadow;
  assign link_live = post_q.onu_live;

  // A list write that only carries flags leaves the heads alone
  assign link_flags = post_link && (post_q.mark || !post_q.link);

  always_comb begin
    link_list = post_q.list;
    if (post_q.mark) begin
      link_list.counted_sweep = mark_counted ? sweep_tag : '0;
      link_list.counted_level = mark_counted_level;
    end
  end

  // A written slot goes on to the sums of the assured sweep and the rounds
  assign post_leave = (post_valid || post_link) && (!post_valid || wr_done) &&
      (!post_link || link_done);
  assign visit_take = wr_done && !abandon && (mode != SweepFixed);
  assign visit_leave = post_leave && !abandon;
  assign visit_onu = post_q.onu;
  assign visit_conf = post_q.conf;
  assign visit_state = state_new;
  assign visit_eligible = post_q.eligible;
  assign visit_again = post_q.again;
  assign visit_extras = post_q.extras;
  assign visit_product = post_q.product;
  assign visit_counted = post_q.counted;
  assign visit_counted_level = post_q.counted_level;
  assign visit_mark = post_q.mark;

  // Assertions
`ifndef SYNTHESIS
  olv_sweep_write_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (post_valid && !wr_done || post_link && !link_done) && !abandon |=> $stable(
      post_q
  ));

  olv_sweep_write_done_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!wr_done || post_valid) && (!link_done || post_link));
`endif

endmodule
