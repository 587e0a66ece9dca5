// Single-port RAM wrapper
//
// Arrays of up to 4,096 bits are kept in flip-flops. Larger ones are tiled onto fakeram macros
// 256 words deep: the upper address bits select a bank, and each bank is a row of macros whose
// widths are the cheapest cover of Width. Either way rdata is valid ReadLatency cycles after the
// access. The flip-flop form registers the word it reads and then registers it once more, and
// holds it until the next read. The macros take each access one cycle late from registers here,
// and their own output register gives the read data, which is valid in that one cycle only.

module olv_ram_sp #(
    parameter  int unsigned Depth,
    parameter  int unsigned Width,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             req,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned TileDepth = 256;
  localparam int unsigned TileAddrW = 8;

  // Macro widths on offer, widest first
  localparam int unsigned NumShapes = 4;
  localparam int unsigned ShapeWidth[NumShapes] = '{128, 64, 34, 32};

  typedef int unsigned shape_count_t[NumShapes];

  // Fewest bits that cover the width, then fewest macros
  function automatic shape_count_t tiling(input int unsigned width);
    shape_count_t best;
    int unsigned  best_bits;
    int unsigned  best_macros;
    int unsigned  base;
    base = width / ShapeWidth[0];
    best = '{default: 0};
    best[0] = base + 1;
    best_bits = (base + 1) * ShapeWidth[0];
    best_macros = base + 1;
    for (int unsigned n64 = 0; n64 < 2; n64++) begin
      for (int unsigned n34 = 0; n34 < 4; n34++) begin
        for (int unsigned n32 = 0; n32 < 4; n32++) begin
          int unsigned bits;
          int unsigned macros;
          bits = base * ShapeWidth[0] + n64 * ShapeWidth[1] + n34 * ShapeWidth[2] +
              n32 * ShapeWidth[3];
          macros = base + n64 + n34 + n32;
          if (bits >= width && (bits < best_bits || (bits == best_bits && macros < best_macros)))
          begin
            best = '{base, n64, n34, n32};
            best_bits = bits;
            best_macros = macros;
          end
        end
      end
    end
    return best;
  endfunction

  function automatic int unsigned num_columns(input int unsigned width);
    shape_count_t count;
    int unsigned  columns;
    count   = tiling(width);
    columns = 0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      columns += count[shape];
    end
    return columns;
  endfunction

  function automatic int unsigned column_width(input int unsigned width, input int unsigned column);
    shape_count_t count;
    int unsigned  first;
    int unsigned  result;
    count  = tiling(width);
    first  = 0;
    result = 0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      if (column >= first && column < first + count[shape]) begin
        result = ShapeWidth[shape];
      end
      first += count[shape];
    end
    return result;
  endfunction

  function automatic int unsigned column_offset(input int unsigned width,
                                                input int unsigned column);
    int unsigned offset;
    offset = 0;
    for (int unsigned index = 0; index < column; index++) begin
      offset += column_width(width, index);
    end
    return offset;
  endfunction

  if (Depth * Width <= FlopBits) begin : g_flops

    logic [Width-1:0] mem         [Depth];
    logic [Width-1:0] word;
    logic             read_stage;
    logic             read_access;

    assign read_access = req && !we;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_stage <= 1'b0;
      end else begin
        read_stage <= read_access;
      end
    end

    always_ff @(posedge clk) begin
      if (req && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (read_access) begin
        word <= mem[addr];
      end
    end

    always_ff @(posedge clk) begin
      if (read_stage) begin
        rdata <= word;
      end
    end

  end else begin : g_macros

    localparam int unsigned Banks = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned Columns = num_columns(Width);
    localparam int unsigned TiledW = column_offset(Width, Columns);
    localparam int unsigned LowW = (AddrW < TileAddrW) ? AddrW : TileAddrW;

    logic                 req_q;
    logic                 we_q;
    logic [    AddrW-1:0] addr_q;
    logic [    Width-1:0] wdata_q;
    logic [TileAddrW-1:0] tile_addr;
    logic [    BankW-1:0] bank;
    logic [   TiledW-1:0] tiled_wdata;
    logic [   TiledW-1:0] bank_rdata  [Banks];

    // Access register; its address and data fan out to every macro of the lane, which is too
    // much load to put behind the arbiter in the same cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_q <= 1'b0;
        we_q  <= 1'b0;
      end else begin
        req_q <= req;
        we_q  <= we;
      end
    end

    always_ff @(posedge clk) begin
      addr_q  <= addr;
      wdata_q <= wdata;
    end

    assign tile_addr   = TileAddrW'(addr_q[LowW-1:0]);
    assign tiled_wdata = TiledW'(wdata_q);

    if (Banks > 1) begin : g_bank_select
      logic [BankW-1:0] read_bank;

      assign bank = addr_q[AddrW-1:TileAddrW];

      // The macro drives rd_out only in the cycle after a read, so remember which bank it was
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_bank <= '0;
        end else if (req_q && !we_q) begin
          read_bank <= bank;
        end
      end

      assign rdata = bank_rdata[read_bank][Width-1:0];
    end else begin : g_single_bank
      assign bank  = '0;
      assign rdata = bank_rdata[0][Width-1:0];
    end

    for (genvar row = 0; row < Banks; row++) begin : g_bank
      logic select;

      assign select = req_q && (bank == BankW'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        localparam int unsigned ColumnW = column_width(Width, column);
        localparam int unsigned Offset = column_offset(Width, column);

        if (ColumnW == 128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we_q),
              .addr_in(tile_addr),
              .wd_in  (tiled_wdata[Offset+:ColumnW]),
              .rd_out (bank_rdata[row][Offset+:ColumnW])
          );
        end else if (ColumnW == 64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we_q),
              .addr_in(tile_addr),
              .wd_in  (tiled_wdata[Offset+:ColumnW]),
              .rd_out (bank_rdata[row][Offset+:ColumnW])
          );
        end else if (ColumnW == 34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we_q),
              .addr_in(tile_addr),
              .wd_in  (tiled_wdata[Offset+:ColumnW]),
              .rd_out (bank_rdata[row][Offset+:ColumnW])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we_q),
              .addr_in(tile_addr),
              .wd_in  (tiled_wdata[Offset+:ColumnW]),
              .rd_out (bank_rdata[row][Offset+:ColumnW])
          );
        end
      end
    end

  end

  // Assertions
`ifndef SYNTHESIS
  olv_ram_sp_addr_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> 32'(addr) < Depth);

  olv_ram_sp_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> !$isunknown({we, addr}));
`endif

endmodule
