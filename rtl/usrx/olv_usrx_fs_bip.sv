// BIP-32 and codeword counts of the burst the FS parser is walking
//
// Every word the parser takes is XORed into the BIP sum, and every decoded codeword end is
// counted. The header word restarts both, so the totals given out always include the word taken
// in this cycle, ready for a report on the same beat. The BIP takes the header as it came, not as
// the HEC corrected it.

module olv_usrx_fs_bip
  import olv_usrx_pkg::*;
#(
    parameter type data_t = olv_usrx_pkg::usrx_data_t
) (
    input logic clk,
    // The assertions sample the reset on the clock
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic  word_take,
    input logic  header_take,
    input data_t word,

    output logic [  BipW-1:0] bip_errors,
    output logic [CountW-1:0] cw_count,
    output logic [CountW-1:0] cw_corrected,
    output logic [CountW-1:0] cw_failed,
    output logic [CountW-1:0] symbols
);

  function automatic logic [BipW-1:0] count_ones(input logic [WordW-1:0] value);
    logic [BipW-1:0] total;
    total = '0;
    for (int bit_index = 0; bit_index < WordW; bit_index++) begin
      total += {{(BipW - 1) {1'b0}}, value[bit_index]};
    end
    return total;
  endfunction

  logic [ WordW-1:0] bip_q;
  logic [ WordW-1:0] bip_d;
  logic [CountW-1:0] cw_count_q;
  logic [CountW-1:0] cw_count_d;
  logic [CountW-1:0] cw_corrected_q;
  logic [CountW-1:0] cw_corrected_d;
  logic [CountW-1:0] cw_failed_q;
  logic [CountW-1:0] cw_failed_d;
  logic [CountW-1:0] symbols_q;
  logic [CountW-1:0] symbols_d;
  logic              cw_decoded;

  always_comb begin
    bip_d          = bip_q;
    cw_count_d     = cw_count_q;
    cw_corrected_d = cw_corrected_q;
    cw_failed_d    = cw_failed_q;
    symbols_d      = symbols_q;
    cw_decoded     = word.cw_end && word.cw_fec && !word.cw_undecoded;
    if (word_take) begin
      if (header_take) begin
        bip_d          = '0;
        cw_count_d     = '0;
        cw_corrected_d = '0;
        cw_failed_d    = '0;
        symbols_d      = '0;
      end
      if (word.has_data) begin
        bip_d = bip_d ^ word.data;
      end
      if (cw_decoded) begin
        cw_count_d = cw_count_d + 1'b1;
        if (word.cw_failed) begin
          cw_failed_d = cw_failed_d + 1'b1;
        end else begin
          symbols_d = symbols_d + CountW'(word.cw_symbols);
          if (word.cw_symbols != '0) begin
            cw_corrected_d = cw_corrected_d + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bip_q          <= '0;
      cw_count_q     <= '0;
      cw_corrected_q <= '0;
      cw_failed_q    <= '0;
      symbols_q      <= '0;
    end else begin
      bip_q          <= bip_d;
      cw_count_q     <= cw_count_d;
      cw_corrected_q <= cw_corrected_d;
      cw_failed_q    <= cw_failed_d;
      symbols_q      <= symbols_d;
    end
  end

  assign bip_errors   = count_ones(bip_d);
  assign cw_count     = cw_count_d;
  assign cw_corrected = cw_corrected_d;
  assign cw_failed    = cw_failed_d;
  assign symbols      = symbols_d;

  // Assertions
`ifndef SYNTHESIS
  olv_usrx_fs_bip_header_a :
  assert property (@(posedge clk) disable iff (!rst_n) header_take |-> word_take);

  // A burst has at most 38,880 words, so the counts never wrap
  olv_usrx_fs_bip_counts_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(cw_corrected_q) + 32'(cw_failed_q) <= 32'(cw_count_q));

  olv_usrx_fs_bip_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({word_take, header_take}));
`endif

endmodule
