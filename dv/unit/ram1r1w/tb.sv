// Unit test of olv_ram_1r1w: flip-flop and macro forms, folded and wide words, several banks

module ram1r1w_check #(
    parameter  int unsigned Depth  = 16,
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Cycles = 4000,
    localparam int unsigned AddrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int unsigned ReadLatency = 2;
  localparam int unsigned RowShift = (Width <= 32) ? 1 : 0;

  typedef struct {
    logic [Width-1:0] data;
    int unsigned      cycle;
    int unsigned      addr;
  } pending_t;

  logic             we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic             re;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;

  olv_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  logic [Width-1:0] model[Depth];
  pending_t pending[$];
  int unsigned cycle;
  int unsigned reads;
  int unsigned writes;
  int unsigned fresh_reads;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int chunk = 0; chunk < (Width + 31) / 32; chunk++) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  // Reference array and read check at exactly the read latency
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (pending.size() != 0 && cycle - pending[0].cycle == ReadLatency) begin
        pending_t expected;
        expected = pending.pop_front();
        checks++;
        if (rdata !== expected.data) begin
          errors++;
          $error("%0dx%0d: read of %0d issued in cycle %0d gave %h, expected %h", Depth, Width,
                 expected.addr, expected.cycle, rdata, expected.data);
        end
      end
      if (re) begin
        pending.push_back('{data: model[raddr], cycle: cycle, addr: 32'(raddr)});
        reads <= reads + 1;
      end
      if (we) begin
        model[waddr] = wdata;
        writes <= writes + 1;
      end
    end
  end

  // Fill every word, then random traffic that often reads the word written just before
  initial begin
    logic [AddrW-1:0] last_write;
    done = 1'b0;
    errors = 0;
    checks = 0;
    cycle = 0;
    reads = 0;
    writes = 0;
    fresh_reads = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    last_write = '0;
    @(posedge rst_n);
    for (int word = 0; word < Depth; word++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = AddrW'(word);
      wdata = random_word();
    end
    repeat (Cycles) begin
      @(negedge clk);
      we = ($urandom_range(99) < 60);
      re = ($urandom_range(99) < 70);
      waddr = AddrW'($urandom_range(Depth - 1));
      wdata = random_word();
      raddr = ($urandom_range(99) < 30) ? last_write : AddrW'($urandom_range(Depth - 1));
      if (raddr == last_write) fresh_reads++;

      // A read and a write of the same row in one cycle are not allowed
      if (we && re && (waddr >> RowShift) == (raddr >> RowShift)) begin
        if ($urandom_range(1) == 0) we = 1'b0;
        else re = 1'b0;
      end
      if (we) last_write = waddr;
    end
    @(negedge clk);
    we = 1'b0;
    re = 1'b0;
    repeat (ReadLatency + 2) @(negedge clk);
    if (pending.size() != 0) begin
      errors++;
      $error("%0dx%0d: %0d reads never checked", Depth, Width, pending.size());
    end
    if (reads < Cycles / 2 || writes < Cycles / 2 || fresh_reads == 0) begin
      errors++;
      $error("%0dx%0d: too little traffic (%0d reads, %0d writes)", Depth, Width, reads, writes);
    end
    done = 1'b1;
  end

endmodule

module tb;

  localparam int unsigned Shapes = 7;
  localparam int unsigned WatchdogCycles = 40000;

  logic                     clk;
  logic                     rst_n;
  logic        [Shapes-1:0] done;
  int unsigned              errors[Shapes];
  int unsigned              checks[Shapes];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Flip-flops, wide and at the limit with narrow words
  ram1r1w_check #(
      .Depth(16),
      .Width(100)
  ) u_flops_wide (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  ram1r1w_check #(
      .Depth(128),
      .Width(32)
  ) u_flops_limit (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  // Delay buffer shape: two folded macros
  ram1r1w_check #(
      .Depth(512),
      .Width(32)
  ) u_folded (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  // Folded narrow words, partly used second bank
  ram1r1w_check #(
      .Depth(300),
      .Width(20)
  ) u_folded_partial (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // One word a row, shallower than a macro
  ram1r1w_check #(
      .Depth(100),
      .Width(48)
  ) u_shallow (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  // Two columns, two banks
  ram1r1w_check #(
      .Depth(200),
      .Width(100)
  ) u_wide (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  // Bytes, four folded banks
  ram1r1w_check #(
      .Depth(1000),
      .Width(8)
  ) u_bytes (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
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
    total_errors = 0;
    total_checks = 0;
    for (int shape = 0; shape < Shapes; shape++) begin
      total_errors += errors[shape];
      total_checks += checks[shape];
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d errors in %0d checks", total_errors, total_checks);
    end
    $display("%0d reads checked", total_checks);
    $display("PASS");
    $finish;
  end

endmodule
