// Restoring divider for the surplus quantum
//
// Divides an unsigned dividend by a divisor one quotient bit per cycle, most significant bit
// first, with the dividend's low bits shifting out of the quotient register as quotient bits
// shift in. The caller guarantees that the quotient fits in QuotientW bits, so the remainder
// starts from the dividend's high bits and never reaches the divisor. A cancel drops the division
// in progress, so that a new one can start in the next cycle.

module olv_sp_div #(
    parameter int unsigned DividendW = olv_pkg::WeightSumW + 1,
    parameter int unsigned DivisorW  = olv_pkg::WeightSumW,
    parameter int unsigned QuotientW = olv_pkg::WordW
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic                 cancel,
    input  logic [DividendW-1:0] dividend,
    input  logic [ DivisorW-1:0] divisor,
    output logic                 busy,
    output logic                 valid,
    output logic [QuotientW-1:0] quotient
);

  localparam int unsigned CountW = $clog2(QuotientW + 1);
  localparam int unsigned PartialW = DivisorW + 1;

  logic [DivisorW-1:0] divisor_q;
  logic [DivisorW-1:0] remainder_q;
  logic [QuotientW-1:0] shift_q;
  logic [CountW-1:0] count_q;
  logic busy_q;
  logic valid_q;

  logic [PartialW-1:0] partial;
  logic [DivisorW-1:0] trial;
  logic fits;

  // One quotient bit
  assign partial = {remainder_q, shift_q[QuotientW-1]};
  assign fits = partial >= PartialW'(divisor_q);
  assign trial = partial[DivisorW-1:0] - divisor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divisor_q <= '0;
      remainder_q <= '0;
      shift_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      valid_q <= 1'b0;
      if (cancel) begin
        busy_q <= 1'b0;
      end else if (start) begin
        divisor_q <= divisor;
        remainder_q <= DivisorW'(dividend[DividendW-1:QuotientW]);
        shift_q <= dividend[QuotientW-1:0];
        count_q <= CountW'(QuotientW);
        busy_q <= 1'b1;
      end else if (busy_q) begin
        remainder_q <= fits ? trial : partial[DivisorW-1:0];
        shift_q <= {shift_q[QuotientW-2:0], fits};
        count_q <= count_q - CountW'(1);
        if (count_q == CountW'(1)) begin
          busy_q  <= 1'b0;
          valid_q <= 1'b1;
        end
      end
    end
  end

  assign busy = busy_q;
  assign valid = valid_q;
  assign quotient = shift_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned HighW = DividendW - QuotientW;
  localparam int unsigned ProductW = QuotientW + DivisorW + 1;

  logic [DividendW-1:0] dividend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dividend_q <= '0;
    end else if (start) begin
      dividend_q <= dividend;
    end
  end

  olv_sp_div_width_a :
  assert property (@(posedge clk) HighW <= DivisorW && QuotientW >= 2);

  olv_sp_div_nonzero_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> divisor != '0);

  olv_sp_div_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> DivisorW'(dividend[DividendW-1:QuotientW]) < divisor);

  olv_sp_div_no_restart_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q);

  olv_sp_div_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !cancel);

  olv_sp_div_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || cancel) start |-> ##(QuotientW+1) valid);

  olv_sp_div_valid_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !busy_q);

  olv_sp_div_remainder_a :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> remainder_q < divisor_q);

  olv_sp_div_result_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> ProductW'(quotient) * ProductW'(divisor_q) + ProductW'(remainder_q)
          == ProductW'(dividend_q));
`endif

endmodule
