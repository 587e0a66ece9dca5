// Upstream burst receiver: RS(248,216) decoding, FS burst parsing and XGEM delineation
//
// Bursts are matched to the scheduler's descriptors, cut into codewords and decoded by a
// syndrome, solver and search pipeline behind a delay buffer that releases each codeword in
// order once its errors are known. The parser walks the corrected FS words with the descriptors,
// and the delineation turns every allocation's payload into XGEM frames, status records and one
// report per burst, which also feed the counters.

module olv_usrx
  import olv_usrx_pkg::*;
#(
    parameter usrx_config_t Config = UsrxDefaultConfig
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,
    output logic                irq,

    // Burst descriptors
    input  logic              desc_valid,
    output logic              desc_ready,
    input  logic [AllocW-1:0] desc_alloc_id,
    input  logic [OnuIdW-1:0] desc_onu_id,
    input  logic [GrantW-1:0] desc_grant,
    input  logic              desc_dbru,
    input  logic              desc_ploam,
    input  logic              desc_fec,
    input  logic [FrameW-1:0] desc_frame,
    input  logic [ TimeW-1:0] desc_start_time,
    input  logic              desc_last,

    // PHY adaptation
    input logic              phy_valid,
    input logic [ WordW-1:0] phy_data,
    input logic              phy_start,
    input logic              phy_lost,
    input logic [FrameW-1:0] phy_frame,
    input logic [ TimeW-1:0] phy_start_time,

    // XGEM frames
    output logic                  xg_valid,
    output logic                  xg_sof,
    output logic                  xg_eof,
    output logic [     WordW-1:0] xg_data,
    output logic [ByteCountW-1:0] xg_bytes,
    output logic                  xg_err,
    output logic [      PliW-1:0] xg_pli,
    output logic [      KeyW-1:0] xg_key_index,
    output logic [     PortW-1:0] xg_port_id,
    output logic [  OptionsW-1:0] xg_options,
    output logic                  xg_lf,
    output logic [    AllocW-1:0] xg_alloc_id,
    output logic [    OnuIdW-1:0] xg_onu_id,

    // Allocation-status records
    output logic                st_valid,
    output logic [  AllocW-1:0] st_alloc_id,
    output logic [  FrameW-1:0] st_frame,
    output logic                st_dbru,
    output logic [ BufOccW-1:0] st_bufocc,
    output logic                st_crc_fail,
    output logic [RxWordsW-1:0] st_words,

    // PLOAMu messages
    output logic              pl_valid,
    input  logic              pl_ready,
    output logic [ WordW-1:0] pl_data,
    output logic              pl_first,
    output logic              pl_last,
    output logic [OnuIdW-1:0] pl_onu_id,
    output logic              pl_err,

    // Burst reports
    output logic              br_valid,
    output logic [OnuIdW-1:0] br_onu_id,
    output logic [FrameW-1:0] br_frame,
    output logic [ TimeW-1:0] br_start_time,
    output logic [  IndW-1:0] br_ind,
    output logic [       2:0] br_outcome,
    output logic [  BipW-1:0] br_bip_errors,
    output logic [CountW-1:0] br_cw_count,
    output logic [CountW-1:0] br_cw_corrected,
    output logic [CountW-1:0] br_cw_failed,
    output logic [CountW-1:0] br_symbols,
    output logic [CountW-1:0] br_hec_failures
);

  logic                           rst_sync_n;

  // Control
  logic                           enable;
  logic               [PortW-1:0] idle_port;

  // Descriptors and PHY
  usrx_desc_t                     desc_in;
  usrx_phy_t                      phy_in;

  // Burst unit outputs
  logic                           word_valid;
  usrx_word_t                     word;
  logic                           token_valid;
  logic                           token_ready;
  usrx_token_t                    token;
  logic                           alloc_valid;
  logic                           alloc_ready;
  usrx_desc_t                     alloc;
  usrx_burst_events_t             burst_events;

  // Decoder
  logic                           syn_valid;
  logic                           syn_ready;
  usrx_syn_t                      syn;
  logic                           key_valid;
  logic                           key_ready;
  usrx_key_t                      key;
  usrx_head_t                     head;
  usrx_head_req_t                 head_req;
  logic                           data_valid;
  logic                           data_ready;
  usrx_data_t                     data;

  // Parser and delineation
  logic                           beat_valid;
  usrx_beat_t                     beat;
  usrx_ploam_t                    ploam;
  usrx_fs_events_t                fs_events;
  logic                           frame_valid;
  usrx_frame_t                    frame;
  logic                           status_valid;
  usrx_status_t                   status;
  logic                           report_valid;
  usrx_report_t                   report;
  usrx_xgem_events_t              xgem_events;

  olv_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Port bundles
  assign desc_in = '{
          alloc_id: desc_alloc_id,
          onu_id: desc_onu_id,
          grant: desc_grant,
          dbru: desc_dbru,
          ploam: desc_ploam,
          fec: desc_fec,
          frame: desc_frame,
          start_time: desc_start_time,
          last: desc_last
      };

  assign phy_in = '{
          valid: phy_valid,
          data: phy_data,
          start: phy_start,
          lost: phy_lost,
          frame: phy_frame,
          start_time: phy_start_time
      };

  olv_usrx_burst #(
      .Config        (Config),
      .desc_t        (usrx_desc_t),
      .phy_t         (usrx_phy_t),
      .word_t        (usrx_word_t),
      .token_t       (usrx_token_t),
      .burst_events_t(usrx_burst_events_t)
  ) u_burst (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .enable     (enable),
      .desc_valid (desc_valid),
      .desc_ready (desc_ready),
      .desc_in    (desc_in),
      .phy_in     (phy_in),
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

  olv_rs_syn #(
      .word_t(usrx_word_t),
      .syn_t (usrx_syn_t)
  ) u_syn (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .word_valid(word_valid),
      .word_in   (word),
      .syn_valid (syn_valid),
      .syn_ready (syn_ready),
      .syn_out   (syn)
  );

  olv_rs_kes #(
      .syn_t(usrx_syn_t),
      .key_t(usrx_key_t)
  ) u_kes (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .syn_valid(syn_valid),
      .syn_ready(syn_ready),
      .syn_in   (syn),
      .key_valid(key_valid),
      .key_ready(key_ready),
      .key_out  (key)
  );

  olv_rs_chien #(
      .Config    (Config),
      .key_t     (usrx_key_t),
      .head_t    (usrx_head_t),
      .head_req_t(usrx_head_req_t)
  ) u_chien (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .key_valid(key_valid),
      .key_ready(key_ready),
      .key_in   (key),
      .head_out (head),
      .head_req (head_req)
  );

  olv_rs_buf #(
      .Config    (Config),
      .word_t    (usrx_word_t),
      .data_t    (usrx_data_t),
      .head_t    (usrx_head_t),
      .head_req_t(usrx_head_req_t)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .word_valid(word_valid),
      .word_in   (word),
      .head_in   (head),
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
      .rst_n      (rst_sync_n),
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

  olv_usrx_xgem #(
      .beat_t       (usrx_beat_t),
      .frame_t      (usrx_frame_t),
      .status_t     (usrx_status_t),
      .report_t     (usrx_report_t),
      .xgem_events_t(usrx_xgem_events_t)
  ) u_xgem (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .idle_port   (idle_port),
      .beat_valid  (beat_valid),
      .beat_in     (beat),
      .frame_valid (frame_valid),
      .frame_out   (frame),
      .status_valid(status_valid),
      .status_out  (status),
      .report_valid(report_valid),
      .report_out  (report),
      .events      (xgem_events)
  );

  olv_usrx_ctl #(
      .Config        (Config),
      .report_t      (usrx_report_t),
      .status_t      (usrx_status_t),
      .burst_events_t(usrx_burst_events_t),
      .fs_events_t   (usrx_fs_events_t),
      .xgem_events_t (usrx_xgem_events_t)
  ) u_ctl (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .enable      (enable),
      .idle_port   (idle_port),
      .report_valid(report_valid),
      .report_in   (report),
      .status_valid(status_valid),
      .status_in   (status),
      .frame_start (frame_valid && frame.sof),
      .burst_events(burst_events),
      .fs_events   (fs_events),
      .xgem_events (xgem_events)
  );

  // Output ports
  assign xg_valid        = frame_valid;
  assign xg_sof          = frame.sof;
  assign xg_eof          = frame.eof;
  assign xg_data         = frame.data;
  assign xg_bytes        = frame.bytes;
  assign xg_err          = frame.err;
  assign xg_pli          = frame.pli;
  assign xg_key_index    = frame.key_index;
  assign xg_port_id      = frame.port_id;
  assign xg_options      = frame.options;
  assign xg_lf           = frame.lf;
  assign xg_alloc_id     = frame.alloc_id;
  assign xg_onu_id       = frame.onu_id;

  assign st_valid        = status_valid;
  assign st_alloc_id     = status.alloc_id;
  assign st_frame        = status.frame;
  assign st_dbru         = status.dbru;
  assign st_bufocc       = status.bufocc;
  assign st_crc_fail     = status.crc_fail;
  assign st_words        = status.words;

  assign pl_data         = ploam.data;
  assign pl_first        = ploam.first;
  assign pl_last         = ploam.last;
  assign pl_onu_id       = ploam.onu_id;
  assign pl_err          = ploam.err;

  assign br_valid        = report_valid;
  assign br_onu_id       = report.onu_id;
  assign br_frame        = report.frame;
  assign br_start_time   = report.start_time;
  assign br_ind          = report.ind;
  assign br_outcome      = report.outcome;
  assign br_bip_errors   = report.bip_errors;
  assign br_cw_count     = report.cw_count;
  assign br_cw_corrected = report.cw_corrected;
  assign br_cw_failed    = report.cw_failed;
  assign br_symbols      = report.symbols;
  assign br_hec_failures = report.hec_failures;

  // Assertions
`ifndef SYNTHESIS
  // Reset-state checks wait for the first clock edge in reset. A run started from random register
  // contents with rst_n already low sees no falling edge, so the flops take their reset values
  // only at that edge.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_sync_n) begin
      reset_seen <= 1'b1;
    end
  end

  // pl_valid in reset is checked where it is driven, by the parser's own reset-state assertion
  olv_usrx_no_desc_in_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_sync_n |-> !desc_ready);

  olv_usrx_no_apb_in_reset_a :
  assert property (@(posedge clk) reset_seen && !rst_sync_n |-> !pready);

  olv_usrx_ploam_stable_a :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
                   pl_valid && !pl_ready |=> pl_valid && $stable(
      {pl_data, pl_first, pl_last, pl_onu_id, pl_err}
  ));

  olv_usrx_frame_known_a :
  assert property (@(posedge clk) disable iff (!rst_sync_n) !$isunknown(
      {xg_valid, st_valid, br_valid, pl_valid, desc_ready, irq}
  ));
`endif

endmodule
