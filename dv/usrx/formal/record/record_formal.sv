// Formal harness of the burst unit, delay buffer and FS parser on free descriptors and line words

module record_formal
  import olv_usrx_pkg::*;
#(
    localparam int unsigned ItemW = 6
) (
    input logic clk,

    // Scheduler
    input logic       desc_valid,
    input usrx_desc_t desc_choice,

    // Line
    input usrx_phy_t phy_choice,

    // PLOAMu sink
    input logic pl_ready,

    // Descriptor to follow, taken during reset
    input logic [ItemW-1:0] watch_choice
);

  localparam usrx_config_t Config = '{
      num_onu: 4,
      desc_depth: 4,
      burst_depth: 2,
      token_depth: 2,
      ploam_depth: 1,
      buf_depth: 16,
      ring_depth: 2,
      counter_w: 8
  };

  // Reset in the first cycle
  logic [1:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = age != 2'd0;

  // FEC-off bursts only: their words pass the delay buffer without waiting for a search, so the
  // syndrome, solver and search units are left out
  usrx_desc_t desc;

  always_comb begin
    desc     = desc_choice;
    desc.fec = 1'b0;
  end

  // Event rules: a start comes with a word after an idle cycle, a lost event without a word, and
  // never both
  usrx_phy_t phy;
  logic      phy_valid_q;

  always_comb begin
    phy = phy_choice;
    if (phy.start && (phy.lost || phy_valid_q)) begin
      phy.start = 1'b0;
    end
    if (phy.start) begin
      phy.valid = 1'b1;
    end
    if (phy.lost) begin
      phy.valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phy_valid_q <= 1'b1;
    end else begin
      phy_valid_q <= phy.valid;
    end
  end

  // Burst unit, delay buffer and parser, wired as at the top level
  logic               desc_ready;
  logic               word_valid;
  usrx_word_t         word;
  logic               token_valid;
  logic               token_ready;
  usrx_token_t        token;
  logic               alloc_valid;
  logic               alloc_ready;
  usrx_desc_t         alloc;
  usrx_burst_events_t burst_events;
  usrx_head_req_t     head_req;
  logic               data_valid;
  logic               data_ready;
  usrx_data_t         data;
  logic               beat_valid;
  usrx_beat_t         beat;
  logic               pl_valid;
  usrx_ploam_t        ploam;
  usrx_fs_events_t    fs_events;

  olv_usrx_burst #(
      .Config        (Config),
      .desc_t        (usrx_desc_t),
      .phy_t         (usrx_phy_t),
      .word_t        (usrx_word_t),
      .token_t       (usrx_token_t),
      .burst_events_t(usrx_burst_events_t)
  ) u_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (1'b1),
      .desc_valid (desc_valid),
      .desc_ready (desc_ready),
      .desc_in    (desc),
      .phy_in     (phy),
      .word_valid (word_valid),
      .word_out   (word),
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token_out  (token),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_out  (alloc),
      .events     (burst_events)
  );

  olv_rs_buf #(
      .Config    (Config),
      .word_t    (usrx_word_t),
      .data_t    (usrx_data_t),
      .head_t    (usrx_head_t),
      .head_req_t(usrx_head_req_t)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(word_valid),
      .word_in   (word),
      .head_in   ('0),
      .head_req  (head_req),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data_out  (data)
  );

  olv_usrx_fs #(
      .Config     (Config),
      .data_t     (usrx_data_t),
      .desc_t     (usrx_desc_t),
      .token_t    (usrx_token_t),
      .beat_t     (usrx_beat_t),
      .ploam_t    (usrx_ploam_t),
      .fs_events_t(usrx_fs_events_t)
  ) u_fs (
      .clk        (clk),
      .rst_n      (rst_n),
      .data_valid (data_valid),
      .data_ready (data_ready),
      .data_in    (data),
      .token_valid(token_valid),
      .token_ready(token_ready),
      .token_in   (token),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_in   (alloc),
      .beat_valid (beat_valid),
      .beat_out   (beat),
      .pl_valid   (pl_valid),
      .pl_ready   (pl_ready),
      .pl_out     (ploam),
      .events     (fs_events)
  );

  // Descriptors taken and records given, and the followed descriptor
  logic                   desc_push;
  logic                   desc_pop;
  logic                   record_out;
  logic       [ItemW-1:0] pushed;
  logic       [ItemW-1:0] recorded;
  logic                   pop_q;
  logic       [ItemW-1:0] watch_index;
  logic                   watch_seen;
  usrx_desc_t             watch_desc;

  assign desc_push  = desc_valid && desc_ready;
  assign desc_pop   = alloc_valid && alloc_ready;
  assign record_out = beat_valid && beat.alloc_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed      <= '0;
      recorded    <= '0;
      pop_q       <= 1'b0;
      watch_index <= watch_choice;
      watch_seen  <= 1'b0;
    end else begin
      pushed   <= pushed + ItemW'(desc_push);
      recorded <= recorded + ItemW'(record_out);
      pop_q    <= desc_pop;
      if (desc_push && pushed == watch_index) begin
        watch_seen <= 1'b1;
        watch_desc <= desc;
      end
    end
  end

  // A record leaves in the cycle after its descriptor is popped, and the records name the
  // descriptors in the order they were taken, each exactly once
  always_comb begin
    if (rst_n) begin
      assert (record_out == pop_q);
      if (record_out) begin
        assert (recorded != pushed);
      end
      if (record_out && recorded == watch_index) begin
        assert (watch_seen && beat.record.alloc_id == watch_desc.alloc_id &&
                beat.record.frame == watch_desc.frame);
      end
    end
  end

  // Reachable: the followed record behind others, a received allocation's record, a full queue
  // and a record after the queue has wrapped
  always_comb begin
    if (rst_n) begin
      cover (record_out && recorded == watch_index && watch_index >= ItemW'(2));
      cover (record_out && beat.payload);
      cover (!desc_ready && pushed == ItemW'(Config.desc_depth));
      cover (record_out && recorded == ItemW'(Config.desc_depth));
    end
  end

endmodule
