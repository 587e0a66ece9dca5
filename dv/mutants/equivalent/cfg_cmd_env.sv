// Surroundings of the command unit as the top level gives them: reset first, the arbiter's read
// return on the commit sweep's T-CONT port, and a commit phase started only under the unit's own
// entry check. Without ENV_ASSUME only the registers are built, so that a copy that must not be
// constrained keeps the same register names.
module cfg_cmd_env
  import olv_pkg::*;
#(
    parameter int unsigned CountW = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input phase_e               phase,
    input logic                 phase_start,
    input logic                 commit_pending,
    input logic                 drained,
    input logic                 init_done,
    input logic                 commit_active,
    input logic                 valid,
    input tc_req_t              req,
    input logic                 gnt,
    input logic                 rvalid,
    input logic    [CountW-1:0] in_flight,
    input logic    [CountW-1:0] fifo_count
);

  (* keep *) logic first = 1'b1;
  (* keep *) logic [ReadLatency-1:0] pipe;

  always_ff @(posedge clk) first <= 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe <= '0;
    end else begin
      pipe <= {pipe[ReadLatency-2:0], valid && gnt && (req.lane_we == '0)};
    end
  end

`ifdef ENV_ASSUME
  always_comb begin
    if (first) assume (!rst_n);
    assume (!gnt || valid);
    assume (rvalid == pipe[ReadLatency-1]);
    if (phase_start && (phase == PhCommit)) begin
      assume (commit_pending && drained && init_done && !commit_active);
    end
  end
`endif

  // Reads are issued only while the copy FIFO is empty, and then no more than ReadLatency of them
  // can be on their way back
`ifdef ENV_CHECK_FLIGHT
  always_comb assert ((fifo_count != '0) || (32'(in_flight) <= ReadLatency));
`endif
`ifdef ENV_ASSUME_FLIGHT
  always_comb assume ((fifo_count != '0) || (32'(in_flight) <= ReadLatency));
`endif

endmodule

bind olv_cfg_cmd cfg_cmd_env #(
    .CountW(SweepCountW)
) u_env (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .phase_start   (phase_start),
    .commit_pending(commit_pending),
    .drained       (drained),
    .init_done     (init_done),
    .commit_active (commit_active),
    .valid         (csw_tc_valid),
    .req           (csw_tc_req),
    .gnt           (csw_tc_gnt),
    .rvalid        (csw_tc_rvalid),
    .in_flight     (tc_in_flight),
    .fifo_count    (tc_fifo_count)
);
