// Formal harness of the HEC decoder at both header widths, fed a fresh encoded header every cycle

module hec_formal
  import olv_usrx_pkg::*;
(
    input logic clk,

    input logic                             wide_valid,
    input logic [XgemHeaderW-HecW-1:0]      wide_data,
    input logic [                 2:0]      wide_use,
    input logic [                 2:0][5:0] wide_flip,

    input logic                           narrow_valid,
    input logic [FsHeaderW-HecW-1:0]      narrow_data,
    input logic [               2:0]      narrow_use,
    input logic [               2:0][4:0] narrow_flip
);

  localparam int unsigned RemW = HecW - 1;
  localparam logic [RemW:0] Generator = 13'h1539;

  // Reset in the first cycle
  logic [1:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = age != 2'd0;

  // Reference encoder by long division
  function automatic logic [XgemHeaderW-1:0] encode(input logic [XgemHeaderW-1:0] data,
                                                    input int unsigned width);
    logic [XgemHeaderW-1:0] header;
    logic [XgemHeaderW-1:0] value;
    header = data << HecW;
    value  = header >> 1;
    for (int degree = XgemHeaderW - 2; degree >= int'(RemW); degree--) begin
      if (degree <= int'(width) - 2 && value[degree]) begin
        value ^= XgemHeaderW'(Generator) << (degree - int'(RemW));
      end
    end
    header[RemW:1] = value[RemW-1:0];
    header[0] = ^header;
    return header;
  endfunction

  // Up to three flips; equal positions count once
  function automatic logic [XgemHeaderW-1:0] flips(input logic [2:0] use_flip,
                                                   input logic [2:0][5:0] position);
    logic [XgemHeaderW-1:0] pattern;
    pattern = '0;
    for (int index = 0; index < 3; index++) begin
      if (use_flip[index]) pattern[position[index]] = 1'b1;
    end
    return pattern;
  endfunction

  // Wide decoder
  logic [XgemHeaderW-1:0] wide_original;
  logic [XgemHeaderW-1:0] wide_pattern;
  logic                   wide_out_valid;
  logic [XgemHeaderW-1:0] wide_out_header;
  logic                   wide_out_corrected;
  logic                   wide_out_failed;

  assign wide_original = encode(XgemHeaderW'(wide_data), XgemHeaderW);
  assign wide_pattern  = flips(wide_use, wide_flip);

  olv_bch_hec #(
      .HeaderW(XgemHeaderW)
  ) u_wide (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (wide_valid),
      .in_header    (wide_original ^ wide_pattern),
      .out_valid    (wide_out_valid),
      .out_header   (wide_out_header),
      .out_corrected(wide_out_corrected),
      .out_failed   (wide_out_failed)
  );

  // Narrow decoder
  logic [XgemHeaderW-1:0] narrow_original;
  logic [XgemHeaderW-1:0] narrow_pattern;
  logic                   narrow_out_valid;
  logic [  FsHeaderW-1:0] narrow_out_header;
  logic                   narrow_out_corrected;
  logic                   narrow_out_failed;

  assign narrow_original = encode(XgemHeaderW'(narrow_data), FsHeaderW);
  assign narrow_pattern = flips(
      narrow_use, {1'b0, narrow_flip[2], 1'b0, narrow_flip[1], 1'b0, narrow_flip[0]}
  );

  olv_bch_hec #(
      .HeaderW(FsHeaderW)
  ) u_narrow (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (narrow_valid),
      .in_header    (narrow_original[FsHeaderW-1:0] ^ narrow_pattern[FsHeaderW-1:0]),
      .out_valid    (narrow_out_valid),
      .out_header   (narrow_out_header),
      .out_corrected(narrow_out_corrected),
      .out_failed   (narrow_out_failed)
  );

  // Expected results, HecLatency cycles deep
  logic [HecLatency-1:0]                  wide_sent;
  logic [HecLatency-1:0][XgemHeaderW-1:0] wide_sent_original;
  logic [HecLatency-1:0][XgemHeaderW-1:0] wide_sent_pattern;
  logic [HecLatency-1:0]                  narrow_sent;
  logic [HecLatency-1:0][  FsHeaderW-1:0] narrow_sent_original;
  logic [HecLatency-1:0][  FsHeaderW-1:0] narrow_sent_pattern;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wide_sent   <= '0;
      narrow_sent <= '0;
    end else begin
      wide_sent   <= {wide_sent[HecLatency-2:0], wide_valid};
      narrow_sent <= {narrow_sent[HecLatency-2:0], narrow_valid};
    end
    wide_sent_original   <= {wide_sent_original[HecLatency-2:0], wide_original};
    wide_sent_pattern    <= {wide_sent_pattern[HecLatency-2:0], wide_pattern};
    narrow_sent_original <= {narrow_sent_original[HecLatency-2:0], narrow_original[FsHeaderW-1:0]};
    narrow_sent_pattern  <= {narrow_sent_pattern[HecLatency-2:0], narrow_pattern[FsHeaderW-1:0]};
  end

  logic [XgemHeaderW-1:0] wide_expect_original;
  logic [XgemHeaderW-1:0] wide_expect_pattern;
  logic [  FsHeaderW-1:0] narrow_expect_original;
  logic [  FsHeaderW-1:0] narrow_expect_pattern;

  assign wide_expect_original   = wide_sent_original[HecLatency-1];
  assign wide_expect_pattern    = wide_sent_pattern[HecLatency-1];
  assign narrow_expect_original = narrow_sent_original[HecLatency-1];
  assign narrow_expect_pattern  = narrow_sent_pattern[HecLatency-1];

  // Properties
  always_comb begin
    if (rst_n) begin
`ifndef HEC_NARROW_ONLY
      assert (wide_out_valid == wide_sent[HecLatency-1]);

      if (wide_out_valid && $countones(wide_expect_pattern) <= 2) begin
        assert (!wide_out_failed && wide_out_header == wide_expect_original &&
                wide_out_corrected == (wide_expect_pattern != '0));
      end
      if (wide_out_valid && $countones(wide_expect_pattern) == 3) begin
        assert (wide_out_failed && !wide_out_corrected &&
                wide_out_header == (wide_expect_original ^ wide_expect_pattern));
      end

`endif

`ifndef HEC_WIDE_ONLY
      assert (narrow_out_valid == narrow_sent[HecLatency-1]);

      if (narrow_out_valid && $countones(narrow_expect_pattern) <= 2) begin
        assert (!narrow_out_failed && narrow_out_header == narrow_expect_original &&
                narrow_out_corrected == (narrow_expect_pattern != '0));
      end
      if (narrow_out_valid && $countones(narrow_expect_pattern) == 3) begin
        assert (narrow_out_failed && !narrow_out_corrected &&
                narrow_out_header == (narrow_expect_original ^ narrow_expect_pattern));
      end
`endif
    end
  end

endmodule
