// Stand-in for olv_usrx around the netlist, which is built for the default Config only

module olv_usrx
  import olv_usrx_pkg::*;
#(
    parameter usrx_config_t Config = UsrxDefaultConfig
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
    output logic                irq,

    // Burst descriptors
    input  logic              desc_valid,
    output logic              desc_ready,
    input  logic [AllocW-1:0] desc_alloc_id,
    input  logic [OnuIdW-1:0] desc_onu_id,
    input  logic [GrantW-1:0] desc_grant,
    input  logic              desc_dbru,
    input  logic              desc_ploam,
    input  logic              desc_fec,
    input  logic [FrameW-1:0] desc_frame,
    input  logic [ TimeW-1:0] desc_start_time,
    input  logic              desc_last,

    // PHY adaptation
    input logic              phy_valid,
    input logic [ WordW-1:0] phy_data,
    input logic              phy_start,
    input logic              phy_lost,
    input logic [FrameW-1:0] phy_frame,
    input logic [ TimeW-1:0] phy_start_time,

    // XGEM frames
    output logic                  xg_valid,
    output logic                  xg_sof,
    output logic                  xg_eof,
    output logic [     WordW-1:0] xg_data,
    output logic [ByteCountW-1:0] xg_bytes,
    output logic                  xg_err,
    output logic [      PliW-1:0] xg_pli,
    output logic [      KeyW-1:0] xg_key_index,
    output logic [     PortW-1:0] xg_port_id,
    output logic [  OptionsW-1:0] xg_options,
    output logic                  xg_lf,
    output logic [    AllocW-1:0] xg_alloc_id,
    output logic [    OnuIdW-1:0] xg_onu_id,

    // Allocation-status records
    output logic                st_valid,
    output logic [  AllocW-1:0] st_alloc_id,
    output logic [  FrameW-1:0] st_frame,
    output logic                st_dbru,
    output logic [ BufOccW-1:0] st_bufocc,
    output logic                st_crc_fail,
    output logic [RxWordsW-1:0] st_words,

    // PLOAMu messages
    output logic              pl_valid,
    input  logic              pl_ready,
    output logic [ WordW-1:0] pl_data,
    output logic              pl_first,
    output logic              pl_last,
    output logic [OnuIdW-1:0] pl_onu_id,
    output logic              pl_err,

    // Burst reports
    output logic              br_valid,
    output logic [OnuIdW-1:0] br_onu_id,
    output logic [FrameW-1:0] br_frame,
    output logic [ TimeW-1:0] br_start_time,
    output logic [  IndW-1:0] br_ind,
    output logic [       2:0] br_outcome,
    output logic [  BipW-1:0] br_bip_errors,
    output logic [CountW-1:0] br_cw_count,
    output logic [CountW-1:0] br_cw_corrected,
    output logic [CountW-1:0] br_cw_failed,
    output logic [CountW-1:0] br_symbols,
    output logic [CountW-1:0] br_hec_failures
);

  // A netlist of another Config would pass silently otherwise
  initial begin
    if (Config != UsrxDefaultConfig) $fatal(1, "the netlist holds the default Config only");
  end

  olv_usrx_netlist u_netlist (.*);

  // The testbench reads the delay buffer's high-water marks by name, and synthesis removes those
  // registers. A value above any depth makes a test that reads one fail on the netlist.
  struct packed {
    logic [31:0] occupancy_high;
    logic [31:0] entry_high;
  } u_buf;

  assign u_buf.occupancy_high = 32'h7fff_ffff;
  assign u_buf.entry_high = 32'h7fff_ffff;

endmodule
