// Weighted quantum of each slot of a sweep
//
// The surplus stage adds weight times quantum to the deficit. The assured sweep weighs the carried
// level instead, or the level after an unfinished round for the slots that round has still to
// visit, all but a slot whose open turn the round will serve alone. The multiplier runs from
// registers in the cycle after the entry lands and its product is registered, which keeps it off
// the landing path, and the products then wait in a queue beside olv_sweep's join queue.

module olv_sweep_weigh
  import olv_pkg::*;
#(
    parameter int unsigned Depth = 2,
    localparam int unsigned QueueCountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Sweep control
    input sweep_mode_e                mode,
    input logic                       start,
    input logic                       fixed_start,
    input logic                       assured_start,
    input logic                       abandon,
    input logic        [QuantumW-1:0] quantum,
    input logic        [QuantumW-1:0] level,
    input logic        [QuantumW-1:0] level_finish,
    input logic        [   SlotW-1:0] first_slot,
    input logic                       turn_open,
    input logic                       unfinished,

    // Slots as they land and as they leave the join queue
    input  logic                   land,
    input  logic [      SlotW-1:0] land_slot,
    input  logic [    WeightW-1:0] land_weight,
    input  logic                   pop,
    output logic [  WeightedW-1:0] weighted,
    output logic                   ready,
    output logic [QueueCountW+1:0] pending
);

  localparam int unsigned ProductW = WeightW + QuantumW;

  logic [   QuantumW-1:0] round_quantum;
  logic [   QuantumW-1:0] finish_quantum;
  logic                   land_finish;
  logic                   weigh_valid;
  logic [    WeightW-1:0] weigh_weight;
  logic [   QuantumW-1:0] weigh_quantum;
  logic [   ProductW-1:0] weigh_product;
  logic                   product_valid;
  logic                   product_over;
  logic [  WeightedW-1:0] product_low;
  logic [  WeightedW-1:0] product;
  logic [  WeightedW-1:0] queue_head;
  logic                   queue_empty;
  logic                   queue_full;
  logic [QueueCountW-1:0] queue_count;

  // Quanta of the sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_quantum  <= '0;
      finish_quantum <= '0;
    end else if (assured_start) begin
      round_quantum  <= level;
      finish_quantum <= level_finish;
    end else if (start && !fixed_start) begin
      round_quantum <= quantum;
    end
  end

  assign land_finish = (mode == SweepAssured) && unfinished && (land_slot >= first_slot) &&
      !(turn_open && (land_slot == first_slot));

  // Multiplier between two registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weigh_valid   <= 1'b0;
      product_valid <= 1'b0;
    end else begin
      weigh_valid   <= land;
      product_valid <= weigh_valid && !abandon;
    end
  end

  always_ff @(posedge clk) begin
    if (land) begin
      weigh_weight  <= land_weight;
      weigh_quantum <= land_finish ? finish_quantum : round_quantum;
    end
    if (weigh_valid) begin
      product_over <= |weigh_product[ProductW-1:WeightedW];
      product_low  <= weigh_product[WeightedW-1:0];
    end
  end

  assign weigh_product = ProductW'(weigh_weight) * ProductW'(weigh_quantum);
  assign product = product_over ? '1 : product_low;

  // A product whose slot leaves the join queue as it is registered skips the queue. A slot leaves
  // no earlier than its ONU entry returns, two cycles after it landed, so by then its product is
  // registered or queued beside it.
  olv_sweep_fifo #(
      .Depth (Depth),
      .data_t(logic [WeightedW-1:0])
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abandon),
      .push     (product_valid && !(queue_empty && pop)),
      .push_data(product),
      .pop      (pop && !queue_empty),
      .head     (queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  assign weighted = queue_empty ? product : queue_head;
  assign ready = !queue_empty || product_valid;
  assign pending  = (QueueCountW + 2)'(queue_count) + (QueueCountW + 2)'(weigh_valid) +
      (QueueCountW + 2)'(product_valid);

  // Assertions
`ifndef SYNTHESIS
  // Reference products in landing order, each formed whole as its slot lands
  localparam int unsigned RefDepth = Depth + 2;

  logic [   RefDepth-1:0][WeightedW-1:0] expected;
  logic [QueueCountW+1:0]                expected_count;
  logic [   ProductW-1:0]                land_product;
  logic [  WeightedW-1:0]                land_expected;

  assign land_product = ProductW'(land_weight) *
      ProductW'(land_finish ? finish_quantum : round_quantum);
  assign land_expected = (land_product > ProductW'({WeightedW{1'b1}})) ? '1 :
      land_product[WeightedW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_count <= '0;
    end else if (abandon) begin
      expected_count <= '0;
    end else begin
      expected_count <= expected_count + (QueueCountW + 2)'(land) - (QueueCountW + 2)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int unsigned index = 0; index + 1 < RefDepth; index++) begin
        expected[index] <= expected[index+1];
      end
    end
    if (land) begin
      expected[expected_count-(QueueCountW+2)'(pop)] <= land_expected;
    end
  end

  olv_sweep_weigh_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) pending == expected_count);

  // Every slot that leaves takes the product of its own weight and quantum
  olv_sweep_weigh_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> expected_count != '0 && weighted == expected[0]);

  olv_sweep_weigh_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      land |-> expected_count < (QueueCountW + 2)'(RefDepth) || pop);

  olv_sweep_weigh_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> ready);

  olv_sweep_weigh_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid |-> !queue_full || pop);
`endif

endmodule
