// Small flop FIFO between the sweep engine's SRAM accesses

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

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  data_t            store     [Depth];
  logic  [PtrW-1:0] read_ptr;
  logic  [PtrW-1:0] write_ptr;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + PtrW'(1);
  endfunction

  // The pointer never passes the last entry; with a depth that is not a power of two a guard keeps
  // the read inside the store all the same
  if ((1 << PtrW) == Depth) begin : g_whole
    assign head = store[read_ptr];
  end else begin : g_guarded
    assign head = (read_ptr <= LastPtr) ? store[read_ptr] : store[0];
  end

  assign empty = (count == '0);
  assign full  = (count == CountW'(Depth));

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else if (clear) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      if (push && !pop) begin
        count <= count + CountW'(1);
      end else if (pop && !push) begin
        count <= count - CountW'(1);
      end
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (push && !clear) begin
      store[write_ptr] <= push_data;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_sweep_fifo_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full && !pop && !clear));

  olv_sweep_fifo_no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty && !clear));
`endif

endmodule
