// HEC decoder for the 32-bit FS header and the 64-bit XGEM header
//
// Header bits HeaderW-1:1 are a shortened BCH word over GF(2^6) (bit i is degree i-1) and bit 0
// makes the whole header even. We take S1, S3 and the overall parity in the first stage, solve
// the double-error locator in the second and test every header position as a root in the third,
// so one header goes in every cycle and comes out HecLatency cycles later.

module olv_bch_hec
  import olv_gf_pkg::*;
#(
    parameter int unsigned HeaderW = olv_usrx_pkg::XgemHeaderW
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic [HeaderW-1:0] in_header,

    output logic               out_valid,
    output logic [HeaderW-1:0] out_header,
    output logic               out_corrected,
    output logic               out_failed
);

  localparam int unsigned BchBits = HeaderW - 1;
  localparam int unsigned FieldSize = 63;
  localparam int unsigned RootCountW = $clog2(BchBits + 1);

  typedef gf6_t [BchBits-1:0] power_table_t;

  function automatic power_table_t power_table(input int unsigned step);
    power_table_t table_out;
    for (int unsigned position = 0; position < BchBits; position++) begin
      table_out[position] = gf6_alpha_pow(int'(step * position));
    end
    return table_out;
  endfunction

  localparam power_table_t Power1 = power_table(1);
  localparam power_table_t Power2 = power_table(2);
  localparam power_table_t Power3 = power_table(3);

  if (HeaderW < 14 || BchBits > FieldSize) begin : g_bad_width
    $error("olv_bch_hec: HeaderW %0d outside 14 to 64", HeaderW);
  end

  // Stage 1: syndromes and overall parity
  logic               syn_valid;
  logic [HeaderW-1:0] syn_header;
  gf6_t               syn_s1;
  gf6_t               syn_s3;
  logic               syn_odd;
  gf6_t               s1_next;
  gf6_t               s3_next;

  always_comb begin
    s1_next = '0;
    s3_next = '0;
    for (int unsigned position = 0; position < BchBits; position++) begin
      if (in_header[position+1]) begin
        s1_next ^= Power1[position];
        s3_next ^= Power3[position];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_valid <= 1'b0;
    end else begin
      syn_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    syn_header <= in_header;
    syn_s1     <= s1_next;
    syn_s3     <= s3_next;
    syn_odd    <= ^in_header;
  end

  // Stage 2: locator 1 + sigma1 x + sigma2 x^2
  logic               loc_valid;
  logic [HeaderW-1:0] loc_header;
  gf6_t               loc_sigma1;
  gf6_t               loc_sigma2;
  logic               loc_odd;
  logic               loc_clean;
  logic               loc_hopeless;
  gf6_t               s1_cubed;
  gf6_t               sigma2_next;

  assign s1_cubed    = gf6_mul(gf6_mul(syn_s1, syn_s1), syn_s1);
  assign sigma2_next = gf6_mul(syn_s3 ^ s1_cubed, gf6_inv(syn_s1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_valid <= 1'b0;
    end else begin
      loc_valid <= syn_valid;
    end
  end

  always_ff @(posedge clk) begin
    loc_header   <= syn_header;
    loc_sigma1   <= syn_s1;
    loc_sigma2   <= sigma2_next;
    loc_odd      <= syn_odd;
    loc_clean    <= (syn_s1 == '0) && (syn_s3 == '0);
    loc_hopeless <= (syn_s1 == '0) && (syn_s3 != '0);
  end

  // Stage 3: root test at every position and decision
  logic [   BchBits-1:0] roots;
  logic [RootCountW-1:0] root_count;
  logic [   HeaderW-1:0] flips;
  logic                  correct;
  logic                  fail;

  always_comb begin
    for (int unsigned position = 0; position < BchBits; position++) begin
      roots[position] = (Power2[position] ^ gf6_mul(loc_sigma1, Power1[position]) ^ loc_sigma2) ==
          '0;
    end
  end

  always_comb begin
    root_count = '0;
    for (int unsigned position = 0; position < BchBits; position++) begin
      root_count += RootCountW'(roots[position]);
    end
  end

  // A single BCH error leaves sigma2 zero and one root. With even parity the parity bit is the
  // second error. Two BCH errors need even parity and both roots inside the header, which also
  // rejects roots in the positions that shortening removed.
  always_comb begin
    flips   = '0;
    correct = 1'b0;
    fail    = 1'b0;
    if (loc_clean) begin
      flips[0] = loc_odd;
      correct  = loc_odd;
    end else if (loc_hopeless) begin
      fail = 1'b1;
    end else if (loc_sigma2 == '0) begin
      if (root_count == RootCountW'(1)) begin
        flips   = {roots, !loc_odd};
        correct = 1'b1;
      end else begin
        fail = 1'b1;
      end
    end else if (!loc_odd && root_count == RootCountW'(2)) begin
      flips   = {roots, 1'b0};
      correct = 1'b1;
    end else begin
      fail = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= loc_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_header    <= loc_header ^ flips;
    out_corrected <= correct;
    out_failed    <= fail;
  end

endmodule
