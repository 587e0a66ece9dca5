// Reset in the first cycle, then the miter's inputs run free
module miter_top (
    input clk,
    input rst_n
);
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @* if (first) assume (!rst_n);

  miter check (
      .in_clk  (clk),
      .in_rst_n(rst_n)
  );
endmodule
