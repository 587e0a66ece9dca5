// Flip-flops become wires from D to Q. One with an asynchronous load is mapped only while that
// load is tied off; any other stays, and the proof script then stops.
(* techmap_celltype = "$dff" *)
module flop_to_wire #(
    parameter WIDTH = 1,
    parameter CLK_POLARITY = 1
) (
    input CLK,
    input [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);
  assign Q = D;
endmodule

(* techmap_celltype = "$aldff" *)
module idle_load_flop_to_wire #(
    parameter WIDTH = 1,
    parameter CLK_POLARITY = 1,
    parameter ALOAD_POLARITY = 1,
    parameter _TECHMAP_CONSTMSK_ALOAD_ = 0,
    parameter _TECHMAP_CONSTVAL_ALOAD_ = 0
) (
    input CLK,
    input ALOAD,
    input [WIDTH-1:0] AD,
    input [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);
  generate
    if (_TECHMAP_CONSTMSK_ALOAD_ == 1 && _TECHMAP_CONSTVAL_ALOAD_ != ALOAD_POLARITY) begin : g_wire
      assign Q = D;
    end else begin : g_keep
      wire _TECHMAP_FAIL_ = 1;
    end
  endgenerate
endmodule
