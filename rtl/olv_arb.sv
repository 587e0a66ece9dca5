// Fixed-priority arbiter in front of one single-port SRAM
//
// The lowest-numbered valid requester is granted in the cycle it asks, and its request goes
// straight to the RAM. A granted read comes back as an rvalid pulse to the same requester
// ReadLatency cycles later, in the cycle the RAM's registered read data is valid.

module olv_arb
  import olv_pkg::*;
#(
    parameter int unsigned Reqs,
    parameter type req_t = logic
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [Reqs-1:0] valid,
    input  logic [Reqs-1:0] read,
    input  req_t [Reqs-1:0] req,
    output logic [Reqs-1:0] gnt,
    output logic [Reqs-1:0] rvalid,
    output logic            out_valid,
    output logic            out_read,
    output req_t            out_req
);

  localparam int unsigned ReqW = $bits(req_t);

  logic [ReqW-1:0] merged;
  logic [ReadLatency-1:0][Reqs-1:0] read_pipe;

  // Lowest index wins; written flat so that synthesis does not build a carry chain
  always_comb begin
    for (int unsigned index = 0; index < Reqs; index++) begin
      gnt[index] = valid[index] && ((valid & ((Reqs'(1) << index) - Reqs'(1))) == '0);
    end
  end

  // Grant is one-hot, so an AND-OR select is enough
  always_comb begin
    merged = '0;
    for (int unsigned index = 0; index < Reqs; index++) begin
      merged |= req[index] & {ReqW{gnt[index]}};
    end
  end

  assign out_valid = |valid;
  assign out_read  = |(gnt & read);
  assign out_req   = req_t'(merged);

  // Read return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe[0] <= gnt & read;
      for (int unsigned stage = 1; stage < ReadLatency; stage++) begin
        read_pipe[stage] <= read_pipe[stage-1];
      end
    end
  end

  assign rvalid = read_pipe[ReadLatency-1];

  // Assertions
`ifndef SYNTHESIS
  olv_arb_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));

  olv_arb_valid_only_a :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~valid) == '0);

  olv_arb_no_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) (|valid) |-> (|gnt));

  for (genvar index = 0; index < Reqs; index++) begin : g_check
    olv_arb_priority_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnt[index] |-> (valid & ((Reqs'(1) << index) - Reqs'(1))) == '0);

    olv_arb_rvalid_a :
    assert property (@(posedge clk) disable iff (!rst_n) rvalid[index] |-> $past(
        gnt[index] && read[index], ReadLatency
    ));

    olv_arb_read_return_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnt[index] && read[index] |-> ##ReadLatency rvalid[index]);

    olv_arb_winner_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnt[index] |-> out_req === req[index] && out_read == read[index]);
  end

  olv_arb_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (gnt != '0));
`endif

endmodule
