// Ports of the upstream burst receiver, as driven and seen by the testbench
interface olv_usrx_if
  import olv_usrx_pkg::*;
(
    input logic clk
);
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic desc_valid;
  logic desc_ready;
  usrx_desc_t desc;

  logic phy_valid;
  logic [WordW-1:0] phy_data;
  logic phy_start;
  logic phy_lost;
  logic [FrameW-1:0] phy_frame;
  logic [TimeW-1:0] phy_start_time;

  logic xg_valid;
  usrx_frame_t xg;

  logic st_valid;
  usrx_status_t st;

  logic pl_valid;
  logic pl_ready;
  usrx_ploam_t pl;

  logic br_valid;
  usrx_report_t br;
endinterface
