// Combinational formal harness of the HEC decoder at one header width

module hec_formal
  import olv_usrx_pkg::*;
#(
    parameter  int unsigned HeaderW   = XgemHeaderW,
    localparam int unsigned DataW     = HeaderW - HecW,
    localparam int unsigned PositionW = $clog2(HeaderW)
) (
    input logic clk,

    input logic [DataW-1:0]                data,
    input logic [      2:0]                flip_used,
    input logic [      2:0][PositionW-1:0] flip_position
);

  localparam int unsigned RemW = HecW - 1;
  localparam logic [RemW:0] Generator = 13'h1539;

  // Reference encoder by long division
  function automatic logic [HeaderW-1:0] encode(input logic [DataW-1:0] payload);
    logic [HeaderW-1:0] header;
    logic [HeaderW-1:0] value;
    header = HeaderW'(payload) << HecW;
    value  = header >> 1;
    for (int degree = HeaderW - 2; degree >= int'(RemW); degree--) begin
      if (value[degree]) begin
        value ^= HeaderW'(Generator) << (degree - int'(RemW));
      end
    end
    header[RemW:1] = value[RemW-1:0];
    header[0] = ^header;
    return header;
  endfunction

  // Up to three flips; equal positions count once
  logic [HeaderW-1:0] original;
  logic [HeaderW-1:0] pattern;
  logic [HeaderW-1:0] received;

  always_comb begin
    original = encode(data);
    pattern  = '0;
    for (int index = 0; index < 3; index++) begin
      if (flip_used[index]) begin
        pattern[flip_position[index]] = 1'b1;
      end
    end
    received = original ^ pattern;
  end

  // The proof script turns the decoder's pipeline registers into wires
  logic               out_valid;
  logic [HeaderW-1:0] out_header;
  logic               out_corrected;
  logic               out_failed;

  olv_bch_hec #(
      .HeaderW(HeaderW)
  ) u_hec (
      .clk          (clk),
      .rst_n        (1'b1),
      .in_valid     (1'b1),
      .in_header    (received),
      .out_valid    (out_valid),
      .out_header   (out_header),
      .out_corrected(out_corrected),
      .out_failed   (out_failed)
  );

  // Up to two flips are corrected, three are flagged and left alone
  always_comb begin
    if ($countones(pattern) <= 2) begin
      assert (out_valid && !out_failed && out_header == original &&
              out_corrected == (pattern != '0));
    end
    if ($countones(pattern) == 3) begin
      assert (out_valid && out_failed && !out_corrected && out_header == received);
    end
  end

endmodule
