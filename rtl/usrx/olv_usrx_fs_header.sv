// Header decoder and word FIFO in front of the FS burst parser
//
// Every corrected word passes a delay line as long as the header decoder, so that the decoder's
// answer for a burst's first word joins that word as it enters a small FIFO. The FIFO's credits
// are counted at the input, which keeps data_ready a register compare and still lets one word a
// cycle through.

module olv_usrx_fs_header
  import olv_usrx_pkg::*;
#(
    parameter type data_t  = olv_usrx_pkg::usrx_data_t,
    parameter type entry_t = logic
) (
    input logic clk,
    // The assertions sample the reset on the clock
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic  data_valid,
    output logic  data_ready,
    input  data_t data_in,

    input  logic   word_take,
    output logic   head_valid,
    output entry_t head
);

  // The word FIFO is two deeper than the delay line, which lets one word a cycle flow with
  // registered credits
  localparam int unsigned FifoDepth = HecLatency + 2;
  localparam int unsigned FifoIndexW = $clog2(FifoDepth);
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  // Delay line and header decoder
  logic                    data_take;
  logic   [HecLatency-1:0] delay_valid_q;
  data_t                   delay_word_q  [HecLatency];
  logic                    hec_valid;
  logic   [ FsHeaderW-1:0] hec_header;
  logic                    hec_corrected;
  logic                    hec_failed;

  // Word FIFO
  entry_t                  fifo_q        [ FifoDepth];
  logic   [FifoIndexW-1:0] fifo_write_q;
  logic   [FifoIndexW-1:0] fifo_read_q;
  logic   [FifoCountW-1:0] fifo_count_q;
  logic   [FifoCountW-1:0] credit_used_q;
  logic                    fifo_push;

  // Delay line
  assign data_take = data_valid && data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[HecLatency-2:0], data_take};
    end
  end

  always_ff @(posedge clk) begin
    delay_word_q[0] <= data_in;
    for (int stage = 1; stage < HecLatency; stage++) begin
      delay_word_q[stage] <= delay_word_q[stage-1];
    end
  end

  olv_bch_hec #(
      .HeaderW(FsHeaderW)
  ) u_hec (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (data_take && data_in.burst_first && data_in.has_data),
      .in_header    (data_in.data),
      .out_valid    (hec_valid),
      .out_header   (hec_header),
      .out_corrected(hec_corrected),
      .out_failed   (hec_failed)
  );

  // Word FIFO
  assign fifo_push  = delay_valid_q[HecLatency-1];
  assign data_ready = credit_used_q < FifoCountW'(FifoDepth);
  assign head_valid = fifo_count_q != '0;

  // Reads below are compare muxes because the depths need not be powers of two
  always_comb begin
    head = fifo_q[0];
    for (int entry = 1; entry < FifoDepth; entry++) begin
      if (fifo_read_q == FifoIndexW'(entry)) head = fifo_q[entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_q  <= '0;
      fifo_read_q   <= '0;
      fifo_count_q  <= '0;
      credit_used_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write_q <= (fifo_write_q == FifoIndexW'(FifoDepth - 1)) ? '0 : fifo_write_q + 1'b1;
      end
      if (word_take) begin
        fifo_read_q <= (fifo_read_q == FifoIndexW'(FifoDepth - 1)) ? '0 : fifo_read_q + 1'b1;
      end
      fifo_count_q  <= fifo_count_q + FifoCountW'(fifo_push) - FifoCountW'(word_take);
      credit_used_q <= credit_used_q + FifoCountW'(data_take) - FifoCountW'(word_take);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < FifoDepth; entry++) begin
      if (fifo_push && fifo_write_q == FifoIndexW'(entry)) begin
        fifo_q[entry] <= '{
            word: delay_word_q[HecLatency-1],
            hec_failed: hec_failed,
            onu_id: hec_header[FsHeaderW-1-:OnuIdW],
            ind: hec_header[FsHeaderW-1-OnuIdW-:IndW]
        };
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_usrx_fs_word_fifo_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fifo_count_q <= FifoCountW'(FifoDepth) && fifo_count_q <= credit_used_q);

  olv_usrx_fs_word_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) word_take |-> head_valid);

  olv_usrx_fs_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !data_ready |-> credit_used_q == FifoCountW'(FifoDepth));

  olv_usrx_fs_hec_align_a :
  assert property (@(posedge clk) disable iff (!rst_n) hec_valid == (fifo_push &&
      delay_word_q[HecLatency-1].burst_first && delay_word_q[HecLatency-1].has_data));

  olv_usrx_fs_hec_result_a :
  assert property (@(posedge clk) disable iff (!rst_n) hec_valid |-> !(hec_corrected && hec_failed));

  olv_usrx_fs_hec_parity_a :
  assert property (@(posedge clk) disable iff (!rst_n) hec_valid && !hec_failed |-> !(^hec_header));
`endif

endmodule
