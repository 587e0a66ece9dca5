// Stand-in for olv_dba around the netlist, which is built for the default Config only

module olv_dba
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    // Frame start
    input logic              fs_strobe,
    input logic [FrameW-1:0] fs_frame,

    // Allocation status
    input logic               st_valid,
    input logic [ AllocW-1:0] st_alloc_id,
    input logic [ FrameW-1:0] st_frame,
    input logic               st_dbru,
    input logic [BufOccW-1:0] st_bufocc,
    input logic               st_crc_fail,
    input logic [  WordW-1:0] st_words,

    // Records
    output logic                rec_valid,
    input  logic                rec_ready,
    output logic [  AllocW-1:0] rec_alloc_id,
    output logic [   WordW-1:0] rec_start,
    output logic [   WordW-1:0] rec_grant,
    output logic                rec_dbru,
    output logic                rec_ploam,
    output logic [ProfileW-1:0] rec_profile,
    output logic                map_done,
    output logic [         1:0] map_status,
    output logic [  CountW-1:0] map_count,
    output logic                map_abort,

    // Quiet windows
    input  logic             qw_valid,
    output logic             qw_ready,
    input  logic [      3:0] qw_offset,
    input  logic [WordW-1:0] qw_words,
    output logic             qw_rsp_valid,
    output logic [      1:0] qw_rsp_status,

    // Hints
    input  logic              hint_valid,
    output logic              hint_ready,
    input  logic [AllocW-1:0] hint_alloc_id,
    input  logic [       2:0] hint_offset,
    input  logic [ WordW-1:0] hint_words,

    output logic irq
);

  // A netlist of another Config would pass silently otherwise
  initial begin
    if (Config != DefaultConfig) $fatal(1, "the netlist holds the default Config only");
  end

  olv_dba_netlist u_netlist (.*);

endmodule
