// RS(248,216) syndromes, four bytes a cycle, with a finished set held for the solver
//
// Each of the 32 syndromes folds in one word a cycle by Horner's rule with constant multipliers
// only. The first word of a FEC codeword starts from zero, and its last word moves the whole set
// into the output register, which the solver empties while the next codeword accumulates. A cut
// marker simply drops the open codeword, and FEC-off segments are ignored.

module olv_rs_syn
  import olv_usrx_pkg::*;
  import olv_gf_pkg::*;
#(
    parameter type word_t = olv_usrx_pkg::usrx_word_t,
    parameter type syn_t  = olv_usrx_pkg::usrx_syn_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  word_valid,
    input  word_t word_in,
    output logic  syn_valid,
    input  logic  syn_ready,
    output syn_t  syn_out
);

  typedef logic [NumSyn-1:0][SymW-1:0] syndrome_set_t;

  logic          [CwLenW-1:0] words;
  syndrome_set_t              accumulator;
  syndrome_set_t              out_syndrome;
  logic          [CwLenW-1:0] out_words;

  logic                       fec_word;
  logic                       cut;
  logic                       complete;
  logic          [CwLenW-1:0] words_next;
  syndrome_set_t              horner_in;
  syndrome_set_t              horner_out;

  // Word classes
  assign fec_word   = word_valid && word_in.has_data && word_in.fec;
  assign complete   = fec_word && word_in.cw_last;
  assign cut        = word_valid && !word_in.has_data;

  assign words_next = (word_in.cw_first ? CwLenW'(0) : words) + CwLenW'(1);
  assign horner_in  = word_in.cw_first ? '0 : accumulator;

  // Horner step
  for (genvar j = 0; j < NumSyn; j++) begin : g_syndrome
    localparam gf8_t Alpha1 = gf8_alpha_pow(j);
    localparam gf8_t Alpha2 = gf8_alpha_pow(2 * j);
    localparam gf8_t Alpha3 = gf8_alpha_pow(3 * j);
    localparam gf8_t Alpha4 = gf8_alpha_pow(4 * j);

    assign horner_out[j] = gf8_mul(
        horner_in[j], Alpha4
    ) ^ gf8_mul(
        word_in.data[31:24], Alpha3
    ) ^ gf8_mul(
        word_in.data[23:16], Alpha2
    ) ^ gf8_mul(
        word_in.data[15:8], Alpha1
    ) ^ word_in.data[7:0];
  end

  // Open codeword
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= '0;
    end else if (complete || cut) begin
      words <= '0;
    end else if (fec_word) begin
      words <= words_next;
    end
  end

  always_ff @(posedge clk) begin
    if (fec_word) begin
      accumulator <= horner_out;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_valid <= 1'b0;
    end else if (complete) begin
      syn_valid <= 1'b1;
    end else if (syn_ready) begin
      syn_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_words <= '0;
    end else if (complete) begin
      out_words <= words_next;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      out_syndrome <= horner_out;
    end
  end

  always_comb begin
    syn_out          = '0;
    syn_out.syndrome = out_syndrome;
    syn_out.words    = out_words;
  end

  // Assertions
`ifndef SYNTHESIS
  logic open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else if (complete || cut) begin
      open <= 1'b0;
    end else if (fec_word) begin
      open <= 1'b1;
    end
  end

  olv_rs_syn_output_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> !syn_valid || syn_ready);

  olv_rs_syn_first_opens_a :
  assert property (@(posedge clk) disable iff (!rst_n) fec_word && !word_in.cw_first |-> open);

  olv_rs_syn_whole_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   complete |-> 32'(words_next) > CwParityWords);

  olv_rs_syn_length_a :
  assert property (@(posedge clk) disable iff (!rst_n) fec_word |-> 32'(words_next) <= CwWords);

  olv_rs_syn_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({word_valid, syn_valid}));

  olv_rs_syn_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   syn_valid && !syn_ready |=> syn_valid && $stable(
      syn_out
  ));
`endif

endmodule
