// Port bundle of olv_dba with the handshake checks of every port

interface olv_dba_if
  import olv_pkg::*;
(
    input logic clk
);

  // High at time zero, so that the first reset is seen as a falling edge by every register
  logic rst_n = 1'b1;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;

  // Frame start
  logic fs_strobe;
  logic [FrameW-1:0] fs_frame;

  // Allocation status
  logic st_valid;
  logic [AllocW-1:0] st_alloc_id;
  logic [FrameW-1:0] st_frame;
  logic st_dbru;
  logic [BufOccW-1:0] st_bufocc;
  logic st_crc_fail;
  logic [WordW-1:0] st_words;

  // Records
  logic rec_valid;
  logic rec_ready;
  logic [AllocW-1:0] rec_alloc_id;
  logic [WordW-1:0] rec_start;
  logic [WordW-1:0] rec_grant;
  logic rec_dbru;
  logic rec_ploam;
  logic [ProfileW-1:0] rec_profile;
  logic map_done;
  logic [1:0] map_status;
  logic [CountW-1:0] map_count;
  logic map_abort;

  // Quiet windows
  logic qw_valid;
  logic qw_ready;
  logic [3:0] qw_offset;
  logic [WordW-1:0] qw_words;
  logic qw_rsp_valid;
  logic [1:0] qw_rsp_status;

  // Hints
  logic hint_valid;
  logic hint_ready;
  logic [AllocW-1:0] hint_alloc_id;
  logic [2:0] hint_offset;
  logic [WordW-1:0] hint_words;

  logic irq;

  // Records counted since the latest map_done or map_abort. The count runs through a reset of
  // the block, as the framer does.
  int unsigned records_in_map = 0;

  always_ff @(posedge clk) begin
    if (map_done === 1'b1 || map_abort === 1'b1) begin
      records_in_map <= 0;
    end else if (rec_valid === 1'b1 && rec_ready === 1'b1) begin
      records_in_map <= records_in_map + 1;
    end
  end

  // Record port
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready && !map_abort ##1 rec_valid && !map_abort
    |-> $stable(
      {rec_alloc_id, rec_start, rec_grant, rec_dbru, rec_ploam, rec_profile}
  ))
  else $error("record payload changed while it waited for rec_ready");

  a_rec_known :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> !$isunknown(
      {rec_alloc_id, rec_start, rec_grant, rec_dbru, rec_ploam, rec_profile}
  ))
  else $error("record payload unknown while rec_valid");

  a_map_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) map_done |=> !map_done)
  else $error("map_done longer than one cycle");

  a_map_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) map_abort |=> !map_abort)
  else $error("map_abort longer than one cycle");

  a_map_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_done |-> map_status == 2'd1 || map_status == 2'd2)
  else $error("map_done with map_status %0d", map_status);

  a_map_count :
  assert property (@(posedge clk) disable iff (!rst_n) map_done |-> map_count == records_in_map)
  else $error("map_count %0d with %0d records seen", $sampled(map_count), $sampled(records_in_map));

  a_map_done_after_records :
  assert property (@(posedge clk) disable iff (!rst_n) map_done |-> !(rec_valid && rec_ready))
  else $error("a record was transferred in the cycle of map_done");

  a_done_not_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(map_done && map_abort))
  else $error("map_done and map_abort in one cycle");

  // Quiet-window port
  a_qw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    qw_valid && !qw_ready |=> qw_valid && $stable(
      {qw_offset, qw_words}
  ))
  else $error("quiet request changed while it waited for qw_ready");

  a_qw_response :
  assert property (@(posedge clk) disable iff (!rst_n) qw_valid && qw_ready |=> qw_rsp_valid)
  else $error("no qw_rsp_valid one cycle after a quiet request");

  a_qw_response_only :
  assert property (@(posedge clk) disable iff (!rst_n) qw_rsp_valid |-> $past(qw_valid && qw_ready))
  else $error("qw_rsp_valid without a quiet request in the cycle before");

  // Hint port
  a_hint_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    hint_valid && !hint_ready |=> hint_valid && $stable(
      {hint_alloc_id, hint_offset, hint_words}
  ))
  else $error("hint changed while it waited for hint_ready");

`ifndef OLV_BUILD_CO
  a_hint_ready_low :
  assert property (@(posedge clk) disable iff (!rst_n) !hint_ready)
  else $error("hint_ready high in the sr build");
`endif

  // APB
  a_apb_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata}
  ))
  else $error("APB request changed before pready");

  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      {pslverr, prdata}
  ))
  else $error("APB response unknown");

  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("pready high while reset is asserted");

  // Frame strobe
  a_strobe_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fs_strobe |=> !fs_strobe)
  else $error("fs_strobe longer than one cycle");

  // Controls known out of reset
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rec_valid, map_done, map_abort, qw_ready, qw_rsp_valid, hint_ready, irq, pready}
  ))
  else $error("a control output is unknown");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {map_done ? {map_status, map_count} : 13'd0, qw_rsp_valid ? qw_rsp_status : 2'd0}
  ))
  else $error("map_done or quiet response payload unknown");

  // Test-plan cover points
  covergroup record_cg @(posedge clk iff (rst_n && rec_valid && rec_ready));
    dbru: coverpoint rec_dbru;
    ploam: coverpoint rec_ploam {bins carried = {1'b1};}
    profile: coverpoint rec_profile;
    poll: coverpoint rec_grant {bins dbru_only = {16'd1}; bins data = {[16'd2 : $]};}
  endgroup

  covergroup map_cg @(posedge clk iff (rst_n && (map_done || map_abort)));
    outcome: coverpoint {
      map_done, map_status
    } {
      bins normal = {3'b101}; bins fallback = {3'b110}; bins aborted = {3'b001, 3'b010, 3'b000};
    }
    empty: coverpoint map_count {bins none = {0}; bins some = {[1 : $]};}
  endgroup

  covergroup request_cg @(posedge clk iff rst_n);
    quiet: coverpoint qw_rsp_status iff (qw_rsp_valid) {
      bins accepted = {2'd0}; bins too_late = {2'd1}; bins full = {2'd2}; bins malformed = {2'd3};
    }
    hint: coverpoint hint_offset iff (hint_valid && hint_ready) {
      bins legal[] = {[3'd2 : 3'd4]}; bins rejected = {3'd0, 3'd1, [3'd5 : 3'd7]};
    }
    status: coverpoint {
      st_crc_fail, st_dbru
    } iff (st_valid) {
      bins count_only = {2'b00}; bins report = {2'b01}; bins crc_fail = {2'b10, 2'b11};
    }
    apb_error: coverpoint pslverr iff (psel && penable && pready) {bins refused = {1'b1};}
    interrupt: coverpoint irq {bins raised = {1'b1};}
    stall: coverpoint rec_valid && !rec_ready {bins stalled = {1'b1};}
  endgroup

  record_cg record_cover = new();
  map_cg map_cover = new();
  request_cg request_cover = new();

endinterface
