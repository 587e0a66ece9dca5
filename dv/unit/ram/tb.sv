// Unit test of olv_ram_sp: flip-flop and macro forms, several tilings and bank counts

module tb;

  localparam int unsigned Shapes = 7;
  localparam int unsigned WatchdogCycles = 40000;

  logic                     clk;
  logic                     rst_n;
  logic        [Shapes-1:0] done;
  int unsigned              errors[Shapes];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Flip-flops, small and at the 4,096-bit limit
  ram_check #(
      .Depth(16),
      .Width(100)
  ) u_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_check #(
      .Depth(64),
      .Width(64)
  ) u_flops_limit (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Macros: 64 + 34 wide, four banks
  ram_check #(
      .Depth(1024),
      .Width(98)
  ) u_conf (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  // 128 + 32 wide, four banks
  ram_check #(
      .Depth(1024),
      .Width(159)
  ) u_state (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  // One 32-wide macro, one bank
  ram_check #(
      .Depth(256),
      .Width(20)
  ) u_list (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4])
  );

  // Two 128s and a 64, two banks
  ram_check #(
      .Depth(512),
      .Width(300)
  ) u_wide (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[5]),
      .errors(errors[5])
  );

  // Shallower than one macro
  ram_check #(
      .Depth(128),
      .Width(40)
  ) u_shallow (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[6]),
      .errors(errors[6])
  );

  initial begin
    int unsigned total;
    int unsigned waited;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    waited = 0;
    while (done != '1) begin
      @(negedge clk);
      waited++;
      if (waited > WatchdogCycles) begin
        $fatal(1, "watchdog: shapes done %b", done);
      end
    end
    total = 0;
    for (int shape = 0; shape < Shapes; shape++) total += errors[shape];
    if (total != 0) begin
      $fatal(1, "%0d errors", total);
    end
    $display("PASS");
    $finish;
  end

endmodule
