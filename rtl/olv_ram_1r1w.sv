// One-read one-write RAM wrapper; rdata is valid only in the second cycle after re
//
// Arrays of up to 4,096 bits are kept in flip-flops, larger ones go onto fakeregfile_128x64
// macros. Words of up to 32 bits are folded two to a 64-bit row with the write mask, and wider
// words take as many macros side by side as they need. Either way a read and a write of the same
// row in one cycle is not allowed (the same word, or for Width <= 32 the pair 2k and 2k+1): the
// read data is then undefined. The macros take each access one cycle late from registers here.

module olv_ram_1r1w #(
    parameter  int unsigned Depth,
    parameter  int unsigned Width,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [Width-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MacroRows = 128;
  localparam int unsigned MacroAddrW = 7;
  localparam int unsigned MacroW = 64;
  localparam int unsigned LaneW = MacroW / 2;

  // Two narrow words share a row
  localparam bit Folded = (Width <= LaneW);
  localparam int unsigned FoldShift = Folded ? 1 : 0;

  if (Depth * Width <= FlopBits) begin : g_flops

    logic [Width-1:0] mem        [Depth];
    logic [Width-1:0] word;
    logic             read_stage;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_stage <= 1'b0;
      end else begin
        read_stage <= re;
      end
    end

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        word <= mem[raddr];
      end
    end

    always_ff @(posedge clk) begin
      if (read_stage) begin
        rdata <= word;
      end
    end

  end else begin : g_macros

    localparam int unsigned RowAddrW = AddrW - FoldShift;
    localparam int unsigned Rows = (Depth + (1 << FoldShift) - 1) >> FoldShift;
    localparam int unsigned Banks = (Rows + MacroRows - 1) / MacroRows;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned Columns = Folded ? 1 : (Width + MacroW - 1) / MacroW;
    localparam int unsigned RowW = Columns * MacroW;
    localparam int unsigned LowW = (RowAddrW < MacroAddrW) ? RowAddrW : MacroAddrW;

    logic                  we_q;
    logic                  re_q;
    logic [     AddrW-1:0] waddr_q;
    logic [     AddrW-1:0] raddr_q;
    logic [     Width-1:0] wdata_q;
    logic [  RowAddrW-1:0] write_row;
    logic [  RowAddrW-1:0] read_row;
    logic [MacroAddrW-1:0] write_tile_addr;
    logic [MacroAddrW-1:0] read_tile_addr;
    logic [     BankW-1:0] write_bank;
    logic [     BankW-1:0] read_bank;
    logic [     BankW-1:0] out_bank;
    logic                  out_lane;
    logic [      RowW-1:0] row_wdata;
    logic [      RowW-1:0] row_wmask;
    logic [      RowW-1:0] bank_rdata      [Banks];
    logic [      RowW-1:0] row_rdata;

    // Access registers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        we_q <= 1'b0;
        re_q <= 1'b0;
      end else begin
        we_q <= we;
        re_q <= re;
      end
    end

    always_ff @(posedge clk) begin
      waddr_q <= waddr;
      raddr_q <= raddr;
      wdata_q <= wdata;
    end

    assign write_row       = waddr_q[AddrW-1:FoldShift];
    assign read_row        = raddr_q[AddrW-1:FoldShift];
    assign write_tile_addr = MacroAddrW'(write_row[LowW-1:0]);
    assign read_tile_addr  = MacroAddrW'(read_row[LowW-1:0]);

    if (Banks > 1) begin : g_bank_select
      assign write_bank = BankW'(write_row >> MacroAddrW);
      assign read_bank  = BankW'(read_row >> MacroAddrW);
    end else begin : g_single_bank
      assign write_bank = '0;
      assign read_bank  = '0;
    end

    // Row data and mask
    if (Folded) begin : g_fold
      assign row_wdata = {LaneW'(wdata_q), LaneW'(wdata_q)};
      assign row_wmask = waddr_q[0] ? {LaneW'({Width{1'b1}}), LaneW'(0)} :
          {LaneW'(0), LaneW'({Width{1'b1}})};
    end else begin : g_wide
      assign row_wdata = RowW'(wdata_q);
      assign row_wmask = RowW'({Width{1'b1}});
    end

    // The macros drive rdata_out only in the cycle after a read, so remember its bank and lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_bank <= '0;
        out_lane <= 1'b0;
      end else if (re_q) begin
        out_bank <= read_bank;
        out_lane <= Folded && raddr_q[0];
      end
    end

    assign row_rdata = bank_rdata[out_bank];

    if (Folded) begin : g_unfold
      assign rdata = out_lane ? row_rdata[LaneW+:Width] : row_rdata[0+:Width];
    end else begin : g_direct
      assign rdata = row_rdata[Width-1:0];
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic write_select;
      logic read_select;

      assign write_select = we_q && (write_bank == BankW'(bank));
      assign read_select  = re_q && (read_bank == BankW'(bank));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_select),
            .raddr_in (read_tile_addr),
            .rdata_out(bank_rdata[bank][column*MacroW+:MacroW]),
            .wclk     (clk),
            .wen_in   (write_select),
            .waddr_in (write_tile_addr),
            .wdata_in (row_wdata[column*MacroW+:MacroW]),
            .wmask_in (row_wmask[column*MacroW+:MacroW])
        );
      end
    end

  end

  // Assertions
`ifndef SYNTHESIS
  logic [Depth-1:0] written;
  logic             read_of_written;

  // Words written since reset, so that a read of one must come back known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (we && 32'(waddr) < Depth) begin
      written[waddr] <= 1'b1;
    end
  end

  assign read_of_written = re && 32'(raddr) < Depth && written[raddr];

  olv_ram_1r1w_write_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> 32'(waddr) < Depth);

  olv_ram_1r1w_read_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> 32'(raddr) < Depth);

  olv_ram_1r1w_enables_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({we, re}));

  olv_ram_1r1w_write_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> !$isunknown(waddr));

  olv_ram_1r1w_read_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> !$isunknown(raddr));

  olv_ram_1r1w_same_row_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   we && re |-> (waddr >> FoldShift) != (raddr >> FoldShift));

  olv_ram_1r1w_read_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_of_written |-> ##2 !$isunknown(rdata));
`endif

endmodule
