// FIFO of the upstream burst receiver, with the head always on the output
//
// Up to 4,096 bits the entries sit in flip-flops and a push is at the head in the next cycle.
// Larger FIFOs keep them in the 1R1W RAM wrapper and prefetch the oldest ones into a small output
// queue, so the head stays a register. A pushed entry then reaches the head four cycles later, or
// five when its RAM row is being written. In flip-flops a full FIFO may take a push together with
// a pop, in RAM it may not.

module olv_usrx_fifo #(
    parameter  int unsigned Depth   = 8,
    parameter  type         entry_t = logic,
    localparam int unsigned CountW  = $clog2(Depth + 1)
) (
    input logic clk,
    // The assertions sample the reset on the clock
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                push,
    input  entry_t              entry_in,
    input  logic                pop,
    output logic                valid,
    output entry_t              head,
    output logic                full,
    output logic   [CountW-1:0] count
);

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned FlopBits = 4096;
  localparam bit InRam = Depth * EntryW > FlopBits;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  if (Depth < 1) begin : g_depth_check
    $error("olv_usrx_fifo: Depth must be at least 1");
  end

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  logic [  PtrW-1:0] write_ptr;
  logic [  PtrW-1:0] read_ptr;
  logic [CountW-1:0] count_q;

  assign count = count_q;
  assign full  = count_q == CountW'(Depth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  if (!InRam) begin : g_flops

    entry_t store[Depth];

    assign valid = count_q != '0;
    assign head  = store[read_ptr];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
      end else begin
        if (push) begin
          write_ptr <= next_ptr(write_ptr);
        end
        if (pop) begin
          read_ptr <= next_ptr(read_ptr);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        store[write_ptr] <= entry_in;
      end
    end

  end else begin : g_ram

    // Two reads in flight and one entry on its way out keep the full rate
    localparam int unsigned OutDepth = 4;
    localparam int unsigned OutPtrW = 2;
    localparam int unsigned OutCountW = 3;

    logic   [   CountW-1:0] stored;
    logic                   conflict;
    logic                   credit;
    logic                   read;
    logic                   read_stage1;
    logic                   read_stage2;
    logic   [   EntryW-1:0] read_data;
    entry_t                 out_store   [OutDepth];
    logic   [  OutPtrW-1:0] out_read;
    logic   [  OutPtrW-1:0] out_write;
    logic   [OutCountW-1:0] out_count;

    // Entries of up to 32 bits share a RAM row in pairs, and the RAM takes no read and write of
    // one row together
    localparam int unsigned RowShift = (EntryW <= 32) ? 1 : 0;

    assign conflict = push && (write_ptr >> RowShift) == (read_ptr >> RowShift);
    assign credit = 32'(out_count) + 32'(read_stage1) + 32'(read_stage2) < OutDepth;
    assign read = stored != '0 && credit && !conflict;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr   <= '0;
        read_ptr    <= '0;
        stored      <= '0;
        read_stage1 <= 1'b0;
        read_stage2 <= 1'b0;
      end else begin
        if (push) begin
          write_ptr <= next_ptr(write_ptr);
        end
        if (read) begin
          read_ptr <= next_ptr(read_ptr);
        end
        stored      <= stored + CountW'(push) - CountW'(read);
        read_stage1 <= read;
        read_stage2 <= read_stage1;
      end
    end

    olv_ram_1r1w #(
        .Depth(Depth),
        .Width(EntryW)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (push),
        .waddr(write_ptr),
        .wdata(entry_in),
        .re   (read),
        .raddr(read_ptr),
        .rdata(read_data)
    );

    // Output queue
    assign valid = out_count != '0;
    assign head  = out_store[out_read];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_read  <= '0;
        out_write <= '0;
        out_count <= '0;
      end else begin
        if (read_stage2) begin
          out_write <= out_write + OutPtrW'(1);
        end
        if (pop) begin
          out_read <= out_read + OutPtrW'(1);
        end
        out_count <= out_count + OutCountW'(read_stage2) - OutCountW'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (read_stage2) begin
        out_store[out_write] <= entry_t'(read_data);
      end
    end

`ifndef SYNTHESIS
    olv_usrx_fifo_ram_push_a :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

    olv_usrx_fifo_ram_split_a :
    assert property (@(posedge clk) disable iff (!rst_n)
                     32'(stored) + 32'(read_stage1) + 32'(read_stage2) + 32'(out_count)
                     == 32'(count_q));

    olv_usrx_fifo_ram_out_a :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(out_count) <= OutDepth);
`endif

  end

  // Assertions
`ifndef SYNTHESIS
  olv_usrx_fifo_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop);

  olv_usrx_fifo_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);

  olv_usrx_fifo_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= Depth);

  olv_usrx_fifo_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> count_q != '0);

  olv_usrx_fifo_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}));

  // Reference queue that shifts towards its head, unlike the ring above, so that every pop is
  // checked against the oldest entry pushed and not yet popped
  entry_t        reference       [Depth];
  logic   [31:0] reference_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_count <= '0;
    end else begin
      reference_count <= reference_count + 32'(push) - 32'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < Depth; index++) begin
      if (push && index == reference_count - 32'(pop)) begin
        reference[index] <= entry_in;
      end else if (pop && index + 1 < Depth) begin
        reference[index] <= reference[index+1];
      end
    end
  end

  olv_usrx_fifo_reference_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) == reference_count);

  olv_usrx_fifo_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> head == reference[0]);
`endif

endmodule
