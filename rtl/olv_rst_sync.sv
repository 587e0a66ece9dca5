// Reset synchronizer: asserts with rst_n, releases two clock edges after it

module olv_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic meta_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_n <= 1'b0;
      rst_sync_n <= 1'b0;
    end else begin
      meta_n <= 1'b1;
      rst_sync_n <= meta_n;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // A random start with the reset already low gives no falling edge, so the outputs keep their
  // random values up to the first clock edge and the past values before it are defaults. The
  // checks are armed once a reset has taken effect. The flag is cleared by an initial statement
  // rather than by a reset, because a register can start at 1.
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  olv_rst_sync_follows_a :
  assert property (@(posedge clk) armed && rst_sync_n |-> rst_n);

  olv_rst_sync_release_a :
  assert property (@(posedge clk) armed && $rose(rst_sync_n) |-> $past(rst_n) && $past(rst_n, 2));
`endif

endmodule
