// PLOAMu message FIFO of the FS burst parser, whole messages only
//
// The parser writes a message word by word into the slot at the write pointer and commits the
// slot with its twelfth word. The port offers a slot only once it is committed, so a reader never
// waits for the line and a message cut short simply leaves its slot uncommitted.

module olv_usrx_fs_ploam
  import olv_usrx_pkg::*;
#(
    parameter usrx_config_t Config = UsrxDefaultConfig,
    parameter type ploam_t = olv_usrx_pkg::usrx_ploam_t,
    localparam int unsigned PloamIndexW = $clog2(PloamWords)
) (
    input logic clk,
    // The assertions sample the reset on the clock
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // Message words from the parser
    input  logic                   write,
    input  logic                   complete,
    input  logic [PloamIndexW-1:0] word_index,
    input  logic [      WordW-1:0] word,
    input  logic                   word_err,
    input  logic [     OnuIdW-1:0] onu_id,
    output logic                   slot_free,

    // PLOAMu port
    output logic   pl_valid,
    input  logic   pl_ready,
    output ploam_t pl_out
);

  localparam int unsigned PloamSlots = Config.ploam_depth;
  localparam int unsigned SlotW = (PloamSlots > 1) ? $clog2(PloamSlots) : 1;
  localparam int unsigned SlotCountW = $clog2(PloamSlots + 1);

  logic [      WordW-1:0] ploam_mem_q     [PloamSlots] [PloamWords];
  logic [     OnuIdW-1:0] slot_onu_q      [PloamSlots];
  logic [ PloamSlots-1:0] slot_err_q;
  logic [      SlotW-1:0] write_slot_q;
  logic [      SlotW-1:0] read_slot_q;
  logic [PloamIndexW-1:0] read_index_q;
  logic [ SlotCountW-1:0] stored_q;
  logic                   ploam_first;
  logic                   ploam_read_last;

  assign ploam_first     = word_index == '0;

  // A slot freed by a read in this cycle still counts as taken, which keeps pl_ready off this path
  assign slot_free       = stored_q < SlotCountW'(PloamSlots);

  // Read side
  assign pl_valid        = stored_q != '0;
  assign ploam_read_last = pl_valid && pl_ready && read_index_q == PloamIndexW'(PloamWords - 1);

  always_comb begin
    pl_out       = '0;
    pl_out.first = read_index_q == '0;
    pl_out.last  = read_index_q == PloamIndexW'(PloamWords - 1);
    for (int slot = 0; slot < PloamSlots; slot++) begin
      if (read_slot_q == SlotW'(slot)) begin
        for (int index = 0; index < PloamWords; index++) begin
          if (read_index_q == PloamIndexW'(index)) pl_out.data = ploam_mem_q[slot][index];
        end
        pl_out.onu_id = slot_onu_q[slot];
        pl_out.err    = slot_err_q[slot];
      end
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      read_index_q <= '0;
      stored_q     <= '0;
    end else begin
      if (complete) begin
        write_slot_q <= (write_slot_q == SlotW'(PloamSlots - 1)) ? '0 : write_slot_q + 1'b1;
      end
      if (pl_valid && pl_ready) begin
        read_index_q <= ploam_read_last ? '0 : read_index_q + 1'b1;
      end
      if (ploam_read_last) begin
        read_slot_q <= (read_slot_q == SlotW'(PloamSlots - 1)) ? '0 : read_slot_q + 1'b1;
      end
      stored_q <= stored_q + SlotCountW'(complete) - SlotCountW'(ploam_read_last);
    end
  end

  // Message store
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < PloamSlots; slot++) begin
      if (write && write_slot_q == SlotW'(slot)) begin
        for (int index = 0; index < PloamWords; index++) begin
          if (word_index == PloamIndexW'(index)) ploam_mem_q[slot][index] <= word;
        end
        slot_onu_q[slot] <= onu_id;
        slot_err_q[slot] <= word_err || (!ploam_first && slot_err_q[slot]);
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_usrx_fs_ploam_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) stored_q <= SlotCountW'(PloamSlots));

  olv_usrx_fs_ploam_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> slot_free);

  olv_usrx_fs_ploam_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   complete |-> write && word_index == PloamIndexW'(PloamWords - 1));

  olv_usrx_fs_ploam_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pl_valid && !pl_ready |=> pl_valid && $stable(
      pl_out
  ));

  // Waits for the first clock edge in reset, so a random start state does not trip it
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  olv_usrx_fs_ploam_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pl_valid);
`endif

endmodule
