// Simulation model of the fakeram_256x128 macro

module fakeram_256x128 #(
    localparam int unsigned Words = 256,
    localparam int unsigned AddrW = 8,
    localparam int unsigned Bits  = 128
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [ Bits-1:0] wd_in,
    output logic [ Bits-1:0] rd_out
);

  logic [Bits-1:0] mem[Words];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Read data is undefined except in the cycle after a read, as the macro gives no hold
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_macro_known_a :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));
`endif

endmodule
