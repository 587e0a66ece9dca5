// Simulation model of the fakeregfile_128x64 macro

module fakeregfile_128x64 #(
    localparam int unsigned Words = 128,
    localparam int unsigned AddrW = 7,
    localparam int unsigned Bits  = 64
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [ Bits-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ Bits-1:0] wdata_in,
    input  logic [ Bits-1:0] wmask_in
);

  logic [Bits-1:0] mem[Words];

  // Masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data is undefined except in the cycle after a read, and also after a read of the row
  // that was written on the same edge, because the macro gives no ordering between its ports
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_regfile_read_known_a :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));

  olv_regfile_write_known_a :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}));
`endif

endmodule
