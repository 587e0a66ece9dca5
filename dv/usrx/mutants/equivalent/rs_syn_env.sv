// Word stream into the syndrome unit as the burst unit delivers it
module rs_syn_env
  import olv_usrx_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       word_valid,
    input usrx_word_t word_in
);

  logic fec_word;
  logic open;

  assign fec_word = word_valid && word_in.has_data && word_in.fec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else if (word_valid && (!word_in.has_data || (word_in.fec && word_in.cw_last))) begin
      open <= 1'b0;
    end else if (fec_word) begin
      open <= 1'b1;
    end
  end

  // Only a codeword that is already open can take a word other than its first
  always_comb begin
    if (rst_n && fec_word && !word_in.cw_first) assume (open);
  end

endmodule

bind olv_rs_syn rs_syn_env u_env (
    .clk       (clk),
    .rst_n     (rst_n),
    .word_valid(word_valid),
    .word_in   (word_in)
);
