// Unit test of olv_usrx_fifo in flip-flops and in RAM, against a queue

// One FIFO under random pushes and pops, then a streaming phase that must keep one entry a cycle
module fifo_lane #(
    parameter int unsigned Depth = 8,
    parameter int unsigned Width = 8,
    parameter bit          InRam = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    input  logic stream,
    output int   errors,
    output int   pops,
    output int   fulls,
    output int   streamed
);

  typedef logic [Width-1:0] entry_t;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic                push;
  logic                pop;
  entry_t              entry_in;
  logic                valid;
  entry_t              head;
  logic                full;
  logic   [CountW-1:0] count;

  olv_usrx_fifo #(
      .Depth  (Depth),
      .entry_t(entry_t)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .push    (push),
      .entry_in(entry_in),
      .pop     (pop),
      .valid   (valid),
      .head    (head),
      .full    (full),
      .count   (count)
  );

  entry_t model        [$];
  int     waiting;
  int     push_percent;
  int     pop_percent;

  initial begin
    errors = 0;
    pops = 0;
    fulls = 0;
    streamed = 0;
    waiting = 0;
    push_percent = 50;
    pop_percent = 50;
  end

  // Drive on the falling edge, so the rising edge samples settled inputs
  always @(negedge clk) begin
    push = 1'b0;
    pop = 1'b0;
    entry_in = entry_t'({$urandom, $urandom, $urandom, $urandom});
    if (rst_n && run) begin
      if ($urandom_range(199) == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end
      if (stream) begin
        pop  = valid;
        push = !full || (pop && !InRam);
      end else begin
        pop  = valid && $urandom_range(99) < pop_percent;
        push = (!full || (pop && !InRam)) && $urandom_range(99) < push_percent;
      end
    end
  end

  // Compare with the queue on every rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (32'(count) != model.size()) begin
        errors++;
        if (errors < 10) $error("Depth %0d: count %0d, model %0d", Depth, count, model.size());
      end
      if (full != (model.size() == Depth)) begin
        errors++;
        if (errors < 10) $error("Depth %0d: full %0b with %0d entries", Depth, full, model.size());
      end
      if (valid && (model.size() == 0 || head != model[0])) begin
        errors++;
        if (errors < 10) $error("Depth %0d: head %0h is not the oldest entry", Depth, head);
      end
      if (!InRam && valid != (model.size() != 0)) begin
        errors++;
        if (errors < 10)
          $error("Depth %0d: valid %0b with %0d entries", Depth, valid, model.size());
      end

      // In RAM an entry reaches the head four cycles after its push, five on a row conflict
      waiting = (model.size() != 0 && !valid) ? waiting + 1 : 0;
      if (waiting > ((Width <= 32) ? 4 : 3)) begin
        errors++;
        if (errors < 10)
          $error("Depth %0d: %0d entries held but none at the head", Depth, model.size());
      end

      if (full) fulls++;
      if (pop) begin
        pops++;
        if (stream) streamed++;
        if (model.size() != 0) void'(model.pop_front());
      end
      if (push) model.push_back(entry_in);
    end else begin
      model.delete();
      waiting = 0;
    end
  end

endmodule

module tb;

  localparam int unsigned RandomCycles = 60000;
  localparam int unsigned StreamCycles = 2000;

  logic clk;
  logic rst_n;
  logic run;
  logic stream;

  int   errors  [4];
  int   pops    [4];
  int   fulls   [4];
  int   streamed[4];

  // Flip-flops at a depth that is not a power of two, and at one entry
  fifo_lane #(
      .Depth(5),
      .Width(10),
      .InRam(1'b0)
  ) u_flops (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .stream  (stream),
      .errors  (errors[0]),
      .pops    (pops[0]),
      .fulls   (fulls[0]),
      .streamed(streamed[0])
  );

  fifo_lane #(
      .Depth(1),
      .Width(42),
      .InRam(1'b0)
  ) u_single (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .stream  (stream),
      .errors  (errors[1]),
      .pops    (pops[1]),
      .fulls   (fulls[1]),
      .streamed(streamed[1])
  );

  // RAM with two entries to a row (150 x 30 bits) and with entries wider than a row (70 x 76)
  fifo_lane #(
      .Depth(150),
      .Width(30),
      .InRam(1'b1)
  ) u_ram_folded (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .stream  (stream),
      .errors  (errors[2]),
      .pops    (pops[2]),
      .fulls   (fulls[2]),
      .streamed(streamed[2])
  );

  fifo_lane #(
      .Depth(70),
      .Width(76),
      .InRam(1'b1)
  ) u_ram_wide (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run),
      .stream  (stream),
      .errors  (errors[3]),
      .pops    (pops[3]),
      .fulls   (fulls[3]),
      .streamed(streamed[3])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  initial begin
    int total_errors;
    int stream_start [4];
    rst_n  = 1'b0;
    run    = 1'b0;
    stream = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    cycles(2);

    // Random pushes and pops, with a reset in the middle of traffic
    run = 1'b1;
    cycles(RandomCycles / 2);
    @(negedge clk) rst_n = 1'b0;
    cycles(2);
    @(negedge clk) rst_n = 1'b1;
    cycles(RandomCycles / 2);

    // Streaming: once the head is there, one entry leaves every cycle
    stream = 1'b1;
    cycles(10);
    for (int lane = 0; lane < 4; lane++) stream_start[lane] = streamed[lane];
    cycles(StreamCycles);
    stream = 1'b0;
    run    = 1'b0;
    cycles(10);

    total_errors = 0;
    for (int lane = 0; lane < 4; lane++) begin
      $display("lane %0d: %0d pops, %0d cycles full, %0d of %0d streaming cycles with a pop", lane,
               pops[lane], fulls[lane], streamed[lane] - stream_start[lane], StreamCycles);
      total_errors += errors[lane];
      if (pops[lane] < 5000 || fulls[lane] < 100) begin
        $error("lane %0d: too few pops (%0d) or full cycles (%0d)", lane, pops[lane], fulls[lane]);
        total_errors++;
      end
      if (streamed[lane] - stream_start[lane] < int'(StreamCycles) - 1) begin
        $error("lane %0d: %0d pops in %0d streaming cycles", lane,
               streamed[lane] - stream_start[lane], StreamCycles);
        total_errors++;
      end
    end
    if (total_errors != 0) $fatal(1, "%0d checks failed", total_errors);
    $display("PASS");
    $finish;
  end

  initial begin
    #(10 * (RandomCycles + StreamCycles + 1000));
    $fatal(1, "watchdog: simulation ran too long");
  end

endmodule
