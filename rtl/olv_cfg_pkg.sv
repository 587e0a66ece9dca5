// Configuration command codes and the queued command

package olv_cfg_pkg;
  import olv_pkg::*;

  localparam int unsigned OpW = 4;
  localparam int unsigned NumArgs = 4;
  localparam int unsigned Arg0W = 27;
  localparam int unsigned RdWords = 10;
  localparam int unsigned ExecW = 8;

  typedef enum logic [OpW-1:0] {
    OpNone       = 4'd0,
    OpTcontSet   = 4'd1,
    OpTcontDel   = 4'd2,
    OpOnuSet     = 4'd3,
    OpProfileSet = 4'd4,
    OpParamSet   = 4'd5,
    OpCommit     = 4'd6,
    OpReadTcont  = 4'd7,
    OpReadOnu    = 4'd8
  } op_e;

  typedef enum logic [1:0] {
    ResultOk       = 2'd0,
    ResultSlotBusy = 2'd1,
    ResultNotFound = 2'd2,
    ResultBadArg   = 2'd3
  } result_e;

  typedef struct packed {
    op_e                 op;
    logic [Arg0W-1:0]    arg0;
    logic [ApbDataW-1:0] arg1;
    logic [RateW-1:0]    arg2;
    logic [RateW-1:0]    arg3;
  } cmd_t;

endpackage
