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
  olv_rst_sync_follows_a :
  assert property (@(posedge clk) rst_sync_n |-> rst_n);

  olv_rst_sync_release_a :
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(rst_n, 1) && $past(rst_n, 2));
`endif

endmodule
