// Progress of a surplus round through the charge step: where the next round resumes, and whether
// this one was cut or stopped before its last slot

module olv_sweep_round
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    input logic clk,
    input logic rst_n,

    // Sweep control
    input sweep_mode_e             mode,
    input logic                    start,
    input logic                    abandon,
    input logic        [WordW-1:0] room,

    // Slot that the charge step takes
    input logic             fire,
    input logic [SlotW-1:0] slot,
    input logic             eligible,
    input logic             alloc,
    input logic             cut,

    // Results
    output logic             resume_valid,
    output logic [SlotW-1:0] resume_slot,
    output logic             resume_cut,
    output logic             round_cut,
    output logic             round_stopped,
    output logic             round_over
);

  localparam logic [SlotW-1:0] SlotMask = SlotW'(Config.num_tcont - 1);

  logic surplus_fire;
  logic round_last;

  assign surplus_fire = fire && (mode == SweepSurplus);

  // Resume pointer, moved by every surplus allocation or cut
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_valid <= 1'b0;
      resume_slot  <= '0;
      resume_cut   <= 1'b0;
    end else begin
      resume_valid <= 1'b0;
      if (surplus_fire && !abandon && eligible && (alloc || cut)) begin
        resume_valid <= 1'b1;
        resume_cut   <= cut;
        resume_slot  <= cut ? slot : (slot + SlotW'(1)) & SlotMask;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_cut <= 1'b0;
    end else if (start || abandon) begin
      round_cut <= 1'b0;
    end else if (surplus_fire && cut) begin
      round_cut <= 1'b1;
    end
  end

  // A round reaches its last slot unless the room stops it first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_last <= 1'b0;
    end else if (start || abandon) begin
      round_last <= 1'b0;
    end else if (surplus_fire && (slot == SlotMask) && !cut) begin
      round_last <= 1'b1;
    end
  end

  assign round_stopped = round_cut || !round_last;

  // A surplus round ends when the room runs out or at the first slot the room cuts
  assign round_over = (mode == SweepSurplus) && ((room == '0) || round_cut);

  // Assertions
`ifndef SYNTHESIS
  olv_sweep_round_cut_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) surplus_fire && cut |-> !round_cut);

  // The resume pointer moves only for a surplus allocation or cut, one event per slot
  olv_sweep_round_resume_event_a :
  assert property (@(posedge clk) disable iff (!rst_n) resume_valid |-> $past(
      mode == SweepSurplus && fire && !abandon
  ));
`endif

endmodule
