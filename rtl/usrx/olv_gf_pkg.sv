// GF(2^8) arithmetic of the RS(248,216) code and GF(2^6) arithmetic of the header BCH code

package olv_gf_pkg;
  import olv_gf_table_pkg::*;

  localparam int unsigned Gf8W = 8;
  localparam int unsigned Gf6W = 6;

  // x^8 + x^4 + x^3 + x^2 + 1 and x^6 + x + 1, without the leading term
  localparam logic [Gf8W-1:0] Gf8Poly = 8'h1d;
  localparam logic [Gf6W-1:0] Gf6Poly = 6'h03;

  typedef logic [Gf8W-1:0] gf8_t;
  typedef logic [Gf6W-1:0] gf6_t;

  // General multiply; with a constant operand synthesis reduces it to an XOR network
  function automatic gf8_t gf8_mul(input gf8_t a, input gf8_t b);
    gf8_t product;
    gf8_t shifted;
    product = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < Gf8W; bit_index++) begin
      if (b[bit_index]) begin
        product ^= shifted;
      end
      shifted = {shifted[Gf8W-2:0], 1'b0} ^ (shifted[Gf8W-1] ? Gf8Poly : '0);
    end
    return product;
  endfunction

  function automatic gf8_t gf8_inv(input gf8_t a);
    return Gf8Inv[a];
  endfunction

  // alpha^power for any integer power, negative ones included; for constants only
  function automatic gf8_t gf8_alpha_pow(input int power);
    gf8_t value;
    int   reduced;
    reduced = power % 255;
    if (reduced < 0) begin
      reduced += 255;
    end
    value = 8'h01;
    for (int step = 0; step < reduced; step++) begin
      value = {value[Gf8W-2:0], 1'b0} ^ (value[Gf8W-1] ? Gf8Poly : '0);
    end
    return value;
  endfunction

  function automatic gf6_t gf6_mul(input gf6_t a, input gf6_t b);
    gf6_t product;
    gf6_t shifted;
    product = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < Gf6W; bit_index++) begin
      if (b[bit_index]) begin
        product ^= shifted;
      end
      shifted = {shifted[Gf6W-2:0], 1'b0} ^ (shifted[Gf6W-1] ? Gf6Poly : '0);
    end
    return product;
  endfunction

  function automatic gf6_t gf6_inv(input gf6_t a);
    return Gf6Inv[a];
  endfunction

  function automatic gf6_t gf6_alpha_pow(input int power);
    gf6_t value;
    int   reduced;
    reduced = power % 63;
    if (reduced < 0) begin
      reduced += 63;
    end
    value = 6'h01;
    for (int step = 0; step < reduced; step++) begin
      value = {value[Gf6W-2:0], 1'b0} ^ (value[Gf6W-1] ? Gf6Poly : '0);
    end
    return value;
  endfunction

endpackage
