// Restoring divider for the surplus quantum
//
// Divides an unsigned dividend by a divisor one quotient bit per cycle, most significant bit
// first, with the dividend's low bits shifting out of the quotient register as quotient bits
// shift in. The remainder starts from the dividend's high bits. When those already reach the
// divisor, the quotient does not fit in QuotientW bits: the division runs all the same and
// overflow is raised with valid, so that the caller can saturate. The caller holds the divisor
// from the start until valid, which saves a register here. A cancel drops the division in
// progress, so that a new one can start in the next cycle.

module olv_sp_div #(
    parameter int unsigned DividendW = olv_pkg::WeightSumW + 1,
    parameter int unsigned DivisorW  = olv_pkg::WeightSumW,
    parameter int unsigned QuotientW = olv_pkg::QuantumW
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic                 cancel,
    input  logic [DividendW-1:0] dividend,
    input  logic [ DivisorW-1:0] divisor,
    output logic                 busy,
    output logic                 valid,
    output logic                 overflow,
    output logic [QuotientW-1:0] quotient
);

  localparam int unsigned CountW = $clog2(QuotientW + 1);
  localparam int unsigned PartialW = DivisorW + 1;

  logic [DivisorW-1:0] remainder_q;
  logic [QuotientW-1:0] shift_q;
  logic [CountW-1:0] count_q;
  logic busy_q;
  logic valid_q;
  logic overflow_q;

  logic [PartialW-1:0] partial;
  logic [DivisorW-1:0] trial;
  logic fits;
  logic first_step;

  // One quotient bit
  assign partial = {remainder_q, shift_q[QuotientW-1]};
  assign fits = partial >= PartialW'(divisor);
  assign trial = partial[DivisorW-1:0] - divisor;

  // The overflow test looks at the loaded remainder in the first step, so that it stays off the
  // caller's path into the start
  assign first_step = busy_q && (count_q == CountW'(QuotientW));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q <= '0;
      shift_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      valid_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      valid_q <= 1'b0;
      if (cancel) begin
        busy_q <= 1'b0;
      end else if (start) begin
        remainder_q <= DivisorW'(dividend[DividendW-1:QuotientW]);
        shift_q <= dividend[QuotientW-1:0];
        count_q <= CountW'(QuotientW);
        busy_q <= 1'b1;
        overflow_q <= 1'b0;
      end else if (busy_q) begin
        if (first_step) begin
          overflow_q <= remainder_q >= divisor;
        end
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
  assign overflow = overflow_q;
  assign quotient = shift_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned HighW = DividendW - QuotientW;
  localparam int unsigned ProductW = DividendW + DivisorW + 1;

  logic [DividendW-1:0] dividend_q;
  logic [ DivisorW-1:0] divisor_held;
  logic                 too_large;
  logic [ ProductW-1:0] quotient_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dividend_q   <= '0;
      divisor_held <= '0;
    end else if (start) begin
      dividend_q   <= dividend;
      divisor_held <= divisor;
    end
  end

  assign too_large = DivisorW'(dividend_q[DividendW-1:QuotientW]) >= divisor_held;
  assign quotient_top = ProductW'(1) << QuotientW;

  olv_sp_div_width_a :
  assert property (@(posedge clk) HighW <= DivisorW && QuotientW >= 2);

  olv_sp_div_nonzero_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> divisor != '0);

  olv_sp_div_divisor_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> divisor == divisor_held);

  olv_sp_div_no_restart_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q);

  olv_sp_div_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !cancel);

  olv_sp_div_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || cancel) start |-> ##(QuotientW+1) valid);

  olv_sp_div_valid_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !busy_q);

  // A quotient that fits keeps the remainder below the divisor throughout
  olv_sp_div_remainder_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && !too_large |-> remainder_q < divisor_held);

  olv_sp_div_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> overflow == too_large);

  // Quotient bounds: exact when it fits, and at least 2^QuotientW when it does not
  olv_sp_div_result_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && !overflow |-> ProductW'(quotient) * ProductW'(divisor_held) + ProductW'(remainder_q)
          == ProductW'(dividend_q) && remainder_q < divisor_held);

  olv_sp_div_overflow_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && overflow |-> ProductW'(dividend_q) >= quotient_top * ProductW'(divisor_held));
`endif

endmodule
