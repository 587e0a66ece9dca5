// Formal harness of the sweep FIFO at the sweep engine's depth, with one tracked entry

module sweep_fifo_formal #(
    parameter  int unsigned Depth  = 3,
    localparam int unsigned DataW  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,

    input logic             clear,
    input logic             push,
    input logic [DataW-1:0] push_data,
    input logic             pop,

    // Chooses the push that is tracked
    input logic pick
);

  // Reset in the first cycle
  logic [1:0] age = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  assign rst_n = (age != 2'd0);

  logic [ DataW-1:0] head;
  logic              empty;
  logic              full;
  logic [CountW-1:0] count;

  olv_sweep_fifo #(
      .Depth (Depth),
      .data_t(logic [DataW-1:0])
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // Legal use: no push into a full FIFO that does not pop, no pop from an empty one
  always @(posedge clk) begin
    if (rst_n) begin
      assume (!(push && full && !pop && !clear));
      assume (!(pop && empty && !clear));
    end
  end

  // Occupancy
  logic [CountW-1:0] model_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + CountW'(push) - CountW'(pop);
    end
  end

  // Tracked entry: its data, and how many entries are ahead of it
  logic              tracking;
  logic              tracked_gone;
  logic [ DataW-1:0] tracked_data;
  logic [CountW-1:0] ahead;
  logic              take;

  assign take = rst_n && !clear && push && pick && !tracking && !tracked_gone;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      tracked_gone <= 1'b0;
    end else if (clear) begin
      tracking <= 1'b0;
    end else if (take) begin
      tracking     <= 1'b1;
      tracked_data <= push_data;
      ahead        <= model_count - CountW'(pop);
    end else if (tracking && pop) begin
      if (ahead == '0) begin
        tracking     <= 1'b0;
        tracked_gone <= 1'b1;
      end else begin
        ahead <= ahead - CountW'(1);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Flags and count follow the pushes and pops
      assert (count == model_count);
      assert (32'(model_count) <= Depth);
      assert (empty == (model_count == '0));
      assert (full == (32'(model_count) == Depth));

      // The tracked entry keeps its place and data, and leaves once at the head
      if (tracking) begin
        assert (ahead < model_count);
        assert (u_fifo.store[ahead] == tracked_data);
        if (ahead == '0) begin
          assert (head == tracked_data);
        end
      end

      // Reachable: the tracked entry leaves after a full FIFO, and a clear drops it
      cover (tracking && ahead == '0 && pop && tracked_gone == 1'b0 && full);
      cover (tracking && clear);
      cover (push && pop && full);
    end
  end

endmodule
