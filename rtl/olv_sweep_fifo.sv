// Small flop FIFO between the sweep engine's SRAM accesses; entries shift towards the head, so the
// head comes straight from a register

module olv_sweep_fifo #(
    parameter  int unsigned Depth  = 2,
    parameter  type         data_t = logic,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               push,
    input  data_t              push_data,
    input  logic               pop,
    output data_t              head,
    output logic               empty,
    output logic               full,
    output logic  [CountW-1:0] count
);

  data_t store[Depth];

  assign head  = store[0];
  assign empty = (count == '0);
  assign full  = (count == CountW'(Depth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= '0;
    end else if (push && !pop) begin
      count <= count + CountW'(1);
    end else if (pop && !push) begin
      count <= count - CountW'(1);
    end
  end

  // A push lands behind the entries that stay
  always_ff @(posedge clk) begin
    if (!clear) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (push && (CountW'(index) == count - CountW'(pop))) begin
          store[index] <= push_data;
        end else if (pop && (index + 1 < Depth)) begin
          store[index] <= store[index+1];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_sweep_fifo_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full && !pop && !clear));

  olv_sweep_fifo_no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty && !clear));

  // Reference ring of the same depth
  localparam int unsigned RingW = (Depth > 1) ? $clog2(Depth) : 1;

  data_t             ring       [Depth];
  logic  [RingW-1:0] ring_read;
  logic  [RingW-1:0] ring_write;
  logic  [     31:0] ring_count;

  function automatic logic [RingW-1:0] ring_next(input logic [RingW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + RingW'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_read  <= '0;
      ring_write <= '0;
      ring_count <= '0;
    end else if (clear) begin
      ring_read  <= '0;
      ring_write <= '0;
      ring_count <= '0;
    end else begin
      if (pop) ring_read <= ring_next(ring_read);
      if (push) ring_write <= ring_next(ring_write);
      ring_count <= ring_count + 32'(push) - 32'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!clear && push) ring[ring_write] <= push_data;
  end

  olv_sweep_fifo_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == ring_count);

  olv_sweep_fifo_flags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (ring_count == 0) && full == (ring_count == Depth));

  olv_sweep_fifo_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> head === ring[ring_read]);
`endif

endmodule
