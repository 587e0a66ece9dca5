// Quiet-window table
//
// Each entry holds the next frame a window covers and the words it still has to covered there and
// after. At every strobe the entry whose frame starts moves on by one frame, or is freed when that
// was its last one, and the prefix of the next map is taken as the largest part over the entries.
// The part an entry contributes is worked out from its remaining words as the strobe samples the
// table, and the maximum over the entries is taken a cycle later. A newly accepted window waits
// one cycle in a register of its own, laid over its entry, so the request check does not reach
// the table's write enables.

module olv_pk_quiet
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    input logic clk,
    input logic rst_n,

    input logic              strobe,
    input logic [FrameW-1:0] frame,
    input logic              intake_en,

    // Activation manager port
    input  logic          qw_valid,
    output logic          qw_ready,
    input  quiet_req_t    qw_req,
    output logic          qw_rsp_valid,
    output quiet_status_e qw_rsp_status,

    // QUIET_REQ register
    input  logic          apb_qw_valid,
    input  quiet_req_t    apb_qw_req,
    output logic          apb_qw_done,
    output quiet_status_e apb_qw_status,

    output logic [       WordW-1:0] prefix,
    output logic [QuietRejectW-1:0] reject
);

  localparam int unsigned Depth = Config.quiet_depth;
  localparam int unsigned MinOffset = 2;
  localparam int unsigned RemW = WordW + 2;
  localparam logic [RemW-1:0] FrameWords = RemW'(Config.frame_words);
  localparam logic [RemW-1:0] TwoFrames = RemW'(2 * Config.frame_words);

  typedef struct packed {
    logic              valid;
    logic [FrameW-1:0] target;
    logic [WordW-1:0]  rest;
  } window_t;

  typedef struct packed {
    logic              valid;
    logic [FrameW-1:0] target;
    logic [WordW-1:0]  words;
  } grant_t;

  window_t [Depth-1:0] table_q;
  window_t [Depth-1:0] table_d;
  window_t [Depth-1:0] windows;

  // Words a window covers in its current frame and in the one after
  function automatic logic [WordW-1:0] first_part(input logic [RemW-1:0] words);
    return (words > FrameWords) ? WordW'(FrameWords) : WordW'(words);
  endfunction

  function automatic logic [WordW-1:0] second_part(input logic [RemW-1:0] words);
    if (words <= FrameWords) begin
      return '0;
    end
    return (words > TwoFrames) ? WordW'(FrameWords) : WordW'(words - FrameWords);
  endfunction

  function automatic window_t new_window(input logic [FrameW-1:0] now, input quiet_req_t req);
    window_t window;
    window.valid  = 1'b1;
    window.target = now + FrameW'(req.offset);
    window.rest   = req.words;
    return window;
  endfunction

  function automatic logic [Depth-1:0] lowest_one(input logic [Depth-1:0] vec);
    logic [Depth-1:0] below;
    below = vec << 1;
    for (int unsigned shift = 1; shift < Depth; shift <<= 1) begin
      below |= below << shift;
    end
    return vec & ~below;
  endfunction

  function automatic quiet_status_e check(input quiet_req_t req, input logic [Depth-1:0] vacant);
    if (32'(req.offset) < MinOffset) begin
      return QuietTooLate;
    end
    if (req.words == '0) begin
      return QuietMalformed;
    end
    if (vacant == '0) begin
      return QuietFull;
    end
    return QuietAccepted;
  endfunction

  // Windows accepted last cycle over the stored table
  logic    [Depth-1:0] port_new_slot_q;
  window_t             port_new_q;
  logic    [Depth-1:0] apb_new_slot_q;
  window_t             apb_new_q;

  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      windows[index] = table_q[index];
      if (port_new_slot_q[index]) begin
        windows[index] = port_new_q;
      end
      if (apb_new_slot_q[index]) begin
        windows[index] = apb_new_q;
      end
    end
  end

  // Aging at the strobe
  logic [Depth-1:0] starts;
  logic [Depth-1:0] frees;
  logic [Depth-1:0] free;

  for (genvar index = 0; index < Depth; index++) begin : g_age
    logic [FrameW-1:0] behind;

    // Targets are at most 16 frames ahead, so the sign of the distance tells reached from ahead
    assign behind = frame - windows[index].target;
    assign starts[index] = strobe && windows[index].valid && !behind[FrameW-1];
    assign frees[index] = starts[index] && (RemW'(windows[index].rest) <= FrameWords);
    assign free[index] = !windows[index].valid || frees[index];
  end

  // Requests are answered in the cycle after they arrive. The frame number and the strobe reach
  // this unit one cycle after the framer's strobe, so a request made in the framer's strobe cycle
  // is then checked against the new frame and the table it has aged, as it must be.
  logic       port_take;
  logic       port_held;
  quiet_req_t port_req;
  logic       apb_held;
  quiet_req_t apb_req;

  assign qw_ready  = intake_en;
  assign port_take = qw_valid && qw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_held <= 1'b0;
      port_req  <= '0;
      apb_held  <= 1'b0;
      apb_req   <= '0;
    end else begin
      port_held <= port_take;
      apb_held  <= apb_qw_valid;
      if (port_take) begin
        port_req <= qw_req;
      end
      if (apb_qw_valid) begin
        apb_req <= apb_qw_req;
      end
    end
  end

  // Port first, then the register
  quiet_status_e             port_status;
  logic          [Depth-1:0] port_slot;
  quiet_status_e             apb_status;
  logic          [Depth-1:0] apb_slot;

  assign port_status = check(port_req, free);
  assign port_slot = (port_held && port_status == QuietAccepted) ? lowest_one(free) : '0;
  assign apb_status = check(apb_req, free & ~port_slot);
  assign apb_slot = (apb_held && apb_status == QuietAccepted) ? lowest_one(free & ~port_slot) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_new_slot_q <= '0;
      port_new_q      <= '0;
      apb_new_slot_q  <= '0;
      apb_new_q       <= '0;
    end else begin
      port_new_slot_q <= port_slot;
      apb_new_slot_q  <= apb_slot;
      if (port_slot != '0) begin
        port_new_q <= new_window(frame, port_req);
      end
      if (apb_slot != '0) begin
        apb_new_q <= new_window(frame, apb_req);
      end
    end
  end

  // Next table
  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      table_d[index] = windows[index];
      if (frees[index]) begin
        table_d[index].valid = 1'b0;
      end else if (starts[index]) begin
        table_d[index].target = windows[index].target + FrameW'(1);
        table_d[index].rest   = windows[index].rest - WordW'(FrameWords);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else begin
      table_q <= table_d;
    end
  end

  // Prefix of map frame + 1, from the table as it stands before the strobe ages it. The parts
  // are taken at the strobe and their maximum one cycle later, so the prefix is in place from
  // the second cycle after the strobe, well before the fixed sweep reads it.
  logic [FrameW-1:0]            map_frame;
  logic [ Depth-1:0][WordW-1:0] covered_d;
  logic [ Depth-1:0][WordW-1:0] covered_q;
  logic                         covered_new;
  logic [ WordW-1:0]            prefix_d;

  assign map_frame = frame + FrameW'(1);

  for (genvar index = 0; index < Depth; index++) begin : g_cover
    logic [WordW-1:0] part;
    logic [WordW-1:0] part_next;

    assign part = first_part(RemW'(windows[index].rest));
    assign part_next = second_part(RemW'(windows[index].rest));
    assign covered_d[index] = !windows[index].valid ? '0 :
        (windows[index].target == map_frame) ? part :
        (windows[index].target == frame) ? part_next : '0;
  end

  always_comb begin
    prefix_d = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      if (covered_q[index] > prefix_d) begin
        prefix_d = covered_q[index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      covered_q   <= '0;
      covered_new <= 1'b0;
      prefix      <= '0;
    end else begin
      covered_new <= strobe;
      if (strobe) begin
        covered_q <= covered_d;
      end
      if (covered_new) begin
        prefix <= prefix_d;
      end
    end
  end

  // Responses
  assign qw_rsp_valid  = port_held;
  assign qw_rsp_status = port_status;
  assign apb_qw_done   = apb_held;
  assign apb_qw_status = apb_status;

  // Rejections of the cycle, counted a cycle later
  logic port_reject;
  logic apb_reject;

  assign port_reject = port_held && port_status != QuietAccepted;
  assign apb_reject  = apb_held && apb_status != QuietAccepted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reject <= '0;
    end else begin
      reject <= QuietRejectW'(port_reject) + QuietRejectW'(apb_reject);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  olv_pk_quiet_port_one_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_slot));

  olv_pk_quiet_apb_one_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(apb_slot));

  olv_pk_quiet_slot_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((port_slot | apb_slot) & ~free) == '0 && (port_slot & apb_slot) == '0);

  // Every answer other than accepted is counted, two in a cycle when both sources are refused
  olv_pk_quiet_reject_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reject) == $past(
      32'(qw_rsp_valid && qw_rsp_status != QuietAccepted) +
      32'(apb_qw_done && apb_qw_status != QuietAccepted)
  ));

  olv_pk_quiet_prefix_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !covered_new |=> $stable(prefix));

  olv_pk_quiet_prefix_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(prefix) <= Config.frame_words);

  for (genvar index = 0; index < Depth; index++) begin : g_check
    // A new window only lands on an entry that aging left empty, so laying it over loses nothing
    olv_pk_quiet_new_on_empty_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (port_new_slot_q[index] || apb_new_slot_q[index]) |-> !table_q[index].valid);
  end
`endif

endmodule
