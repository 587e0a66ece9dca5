// Configuration command unit: the command queue, its engine and the commit sweep
//
// Commands run one at a time from the head of the queue, and a COMMIT at the head holds back
// everything behind it until its commit phase copies the shadow lanes to the live ones. The
// engine and the sweep share no port, and the sequencer keeps them apart in time.

module olv_cfg_cmd
  import olv_pkg::*;
  import olv_cfg_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig,
    parameter type tc_request_t = olv_pkg::tc_req_t,
    parameter type tc_response_t = olv_pkg::tc_entry_t,
    parameter type onu_request_t = olv_pkg::onu_req_t,
    parameter type onu_response_t = olv_pkg::onu_entry_t,
    localparam int unsigned QueueCountW = $clog2(Config.cmd_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Pushes from the register file
    input  logic                                 push_valid,
    input  logic [        OpW-1:0]               push_op,
    input  logic [    NumArgs-1:0][ApbDataW-1:0] push_args,
    output logic                                 push_ok,
    output logic [QueueCountW-1:0]               queue_count,
    output logic                                 commit_queued,

    // Results
    output logic [        1:0]               result,
    output logic [  ExecW-1:0]               executed,
    output logic                             refused,
    output logic                             read_done,
    output logic                             read_found,
    output logic [RdWords-1:0][ApbDataW-1:0] rd_data,

    // Frame sequence
    input  phase_e phase,
    input  logic   phase_start,
    input  logic   strobe,
    output logic   init_done,
    output logic   drained,
    output logic   commit_pending,
    output logic   commit_done,

    // T-CONT SRAM
    output logic         csw_tc_valid,
    output tc_request_t  csw_tc_req,
    input  logic         csw_tc_gnt,
    input  logic         csw_tc_rvalid,
    output logic         cmd_tc_valid,
    output tc_request_t  cmd_tc_req,
    input  logic         cmd_tc_gnt,
    input  logic         cmd_tc_rvalid,
    input  tc_response_t tc_rdata,

    // ONU SRAM
    output logic          csw_onu_valid,
    output onu_request_t  csw_onu_req,
    input  logic          csw_onu_gnt,
    input  logic          csw_onu_rvalid,
    output logic          cmd_onu_valid,
    output onu_request_t  cmd_onu_req,
    input  logic          cmd_onu_gnt,
    input  logic          cmd_onu_rvalid,
    input  onu_response_t onu_rdata,

    // Live parameters
    output sched_t                              sched,
    output logic   [MaxProfiles-1:0][WordW-1:0] overhead
);

  // Queue to engine
  cmd_t head_cmd;
  logic head_valid;
  logic head_commit;
  logic pop;
  logic push_read;
  logic engine_idle;
  logic finish;

  // Commit sweep
  logic commit_start;
  logic commit_active;

  olv_cfg_cmd_queue #(
      .Config(Config)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_op       (push_op),
      .push_args     (push_args),
      .push_ok       (push_ok),
      .queue_count   (queue_count),
      .commit_queued (commit_queued),
      .push_read     (push_read),
      .phase         (phase),
      .strobe        (strobe),
      .drained       (drained),
      .commit_pending(commit_pending),
      .head_cmd      (head_cmd),
      .head_valid    (head_valid),
      .head_commit   (head_commit),
      .pop           (pop),
      .engine_idle   (engine_idle),
      .finish        (finish),
      .commit_active (commit_active),
      .commit_done   (commit_done)
  );

  olv_cfg_cmd_exec #(
      .Config        (Config),
      .tc_request_t  (tc_request_t),
      .tc_response_t (tc_response_t),
      .onu_request_t (onu_request_t),
      .onu_response_t(onu_response_t)
  ) u_exec (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_cmd      (head_cmd),
      .head_valid    (head_valid),
      .head_commit   (head_commit),
      .pop           (pop),
      .push_read     (push_read),
      .engine_idle   (engine_idle),
      .finish        (finish),
      .result        (result),
      .executed      (executed),
      .refused       (refused),
      .read_done     (read_done),
      .read_found    (read_found),
      .rd_data       (rd_data),
      .phase         (phase),
      .init_done     (init_done),
      .commit_start  (commit_start),
      .commit_active (commit_active),
      .commit_done   (commit_done),
      .cmd_tc_valid  (cmd_tc_valid),
      .cmd_tc_req    (cmd_tc_req),
      .cmd_tc_gnt    (cmd_tc_gnt),
      .cmd_tc_rvalid (cmd_tc_rvalid),
      .tc_rdata      (tc_rdata),
      .cmd_onu_valid (cmd_onu_valid),
      .cmd_onu_req   (cmd_onu_req),
      .cmd_onu_gnt   (cmd_onu_gnt),
      .cmd_onu_rvalid(cmd_onu_rvalid),
      .onu_rdata     (onu_rdata),
      .sched         (sched),
      .overhead      (overhead)
  );

  olv_cfg_commit #(
      .Config        (Config),
      .tc_request_t  (tc_request_t),
      .tc_response_t (tc_response_t),
      .onu_request_t (onu_request_t),
      .onu_response_t(onu_response_t)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase         (phase),
      .phase_start   (phase_start),
      .init_done     (init_done),
      .commit_start  (commit_start),
      .commit_active (commit_active),
      .commit_done   (commit_done),
      .csw_tc_valid  (csw_tc_valid),
      .csw_tc_req    (csw_tc_req),
      .csw_tc_gnt    (csw_tc_gnt),
      .csw_tc_rvalid (csw_tc_rvalid),
      .tc_rdata      (tc_rdata),
      .csw_onu_valid (csw_onu_valid),
      .csw_onu_req   (csw_onu_req),
      .csw_onu_gnt   (csw_onu_gnt),
      .csw_onu_rvalid(csw_onu_rvalid),
      .onu_rdata     (onu_rdata)
  );

  // Assertions
`ifndef SYNTHESIS
  olv_cfg_cmd_commit_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_start |-> commit_pending && drained && init_done && !commit_active);

  // The commit sweep works only on a head of its own kind
  olv_cfg_cmd_commit_head_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_active || commit_done |-> commit_pending && phase == PhCommit);
`endif

endmodule
