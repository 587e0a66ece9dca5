// Random traffic and a reference array for one olv_ram_sp shape

module ram_check
  import olv_pkg::*;
#(
    parameter  int unsigned Depth  = 16,
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Cycles = 4000,
    localparam int unsigned AddrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors
);

  typedef struct {
    logic [Width-1:0] data;
    int unsigned      cycle;
  } pending_t;

  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  olv_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [Width-1:0] model[Depth];
  pending_t pending[$];
  int unsigned cycle;
  int unsigned reads;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int chunk = 0; chunk < (Width + 31) / 32; chunk++) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  // Model and read check
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (pending.size() != 0 && cycle - pending[0].cycle == ReadLatency) begin
        pending_t expected;
        expected = pending.pop_front();
        if (rdata !== expected.data) begin
          errors++;
          $error("%0dx%0d: read issued in cycle %0d gave %h, expected %h", Depth, Width,
                 expected.cycle, rdata, expected.data);
        end
      end
      if (req && we) begin
        model[addr] = wdata;
      end else if (req) begin
        pending.push_back('{data: model[addr], cycle: cycle});
        reads <= reads + 1;
      end
    end
  end

  // Fill every word, then random reads and writes that often revisit recent addresses
  initial begin
    logic [AddrW-1:0] recent;
    done = 1'b0;
    errors = 0;
    cycle = 0;
    reads = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    recent = '0;
    @(posedge rst_n);
    for (int word = 0; word < Depth; word++) begin
      @(negedge clk);
      req = 1'b1;
      we = 1'b1;
      addr = AddrW'(word);
      wdata = random_word();
    end
    repeat (Cycles) begin
      @(negedge clk);
      req = ($urandom_range(99) < 80);
      we = ($urandom_range(99) < 50);
      addr = ($urandom_range(99) < 50) ? recent : AddrW'($urandom_range(Depth - 1));
      wdata = random_word();
      recent = addr;
    end
    @(negedge clk);
    req = 1'b0;
    repeat (ReadLatency + 2) @(negedge clk);
    if (pending.size() != 0) begin
      errors++;
      $error("%0dx%0d: %0d reads never checked", Depth, Width, pending.size());
    end
    if (reads == 0) begin
      errors++;
      $error("%0dx%0d: no reads issued", Depth, Width);
    end
    done = 1'b1;
  end

  // Assertions
  olv_ram_check_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n) pending.size() <= ReadLatency);

endmodule
