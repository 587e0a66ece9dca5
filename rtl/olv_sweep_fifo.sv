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
`endif

endmodule
