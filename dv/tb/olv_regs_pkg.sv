// Register offsets and fields of Olivet-DBA, the values of the C register header

package olv_regs_pkg;

  // Offsets
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegStatus = 'h004;
  localparam int unsigned RegIrqStatus = 'h008;
  localparam int unsigned RegIrqEnable = 'h00C;
  localparam int unsigned RegCmdArg0 = 'h010;
  localparam int unsigned RegCmdArg1 = 'h014;
  localparam int unsigned RegCmdArg2 = 'h018;
  localparam int unsigned RegCmdArg3 = 'h01C;
  localparam int unsigned RegCmdOp = 'h020;
  localparam int unsigned RegCmdResult = 'h024;
  localparam int unsigned RegQuietReq = 'h028;
  localparam int unsigned RegQuietResult = 'h02C;
  localparam int unsigned RegPloamReq = 'h030;
  localparam int unsigned RegFrame = 'h034;
  localparam int unsigned RegRdData0 = 'h040;
  localparam int unsigned RegResume = 'h068;
  localparam int unsigned RegLevel = 'h06C;
  localparam int unsigned RegMapCycles = 'h070;
  localparam int unsigned RegQuantum = 'h074;
  localparam int unsigned RegLiveParam = 'h078;
  localparam int unsigned RegLiveDeadline = 'h07C;
  localparam int unsigned RegLiveOverhead0 = 'h080;
  localparam int unsigned RegCounter0 = 'h100;

  localparam int unsigned NumCmdArgs = 4;
  localparam int unsigned NumRdData = 10;
  localparam int unsigned NumCounters = 12;

  // ID
  localparam int unsigned IdValue = 'h4F4C_5600;
  localparam int unsigned IdCoBit = 0;

  // STATUS bits
  localparam int unsigned StatusInitDone = 0;
  localparam int unsigned StatusCommitQueued = 1;
  localparam int unsigned StatusQueueLsb = 2;
  localparam int unsigned StatusQueueW = 3;
  localparam int unsigned StatusReadDone = 5;
  localparam int unsigned StatusReadFound = 6;
  localparam int unsigned StatusQuietBusy = 7;

  // Command ops
  localparam int unsigned OpTcontSet = 1;
  localparam int unsigned OpTcontDel = 2;
  localparam int unsigned OpOnuSet = 3;
  localparam int unsigned OpProfileSet = 4;
  localparam int unsigned OpParamSet = 5;
  localparam int unsigned OpCommit = 6;
  localparam int unsigned OpReadTcont = 7;
  localparam int unsigned OpReadOnu = 8;

  // Command results
  localparam int unsigned ResultOk = 0;
  localparam int unsigned ResultSlotBusy = 1;
  localparam int unsigned ResultNotFound = 2;
  localparam int unsigned ResultBadArg = 3;

  // TCONT_SET sources
  localparam int unsigned SourceFixed = 0;
  localparam int unsigned SourceReport = 1;
  localparam int unsigned SourceMonitor = 2;

  // PARAM_SET parameters
  localparam int unsigned ParamMinGrant = 0;
  localparam int unsigned ParamPollInterval = 1;
  localparam int unsigned ParamDeadline = 2;

  // Reset values of the parameters
  localparam int unsigned MinGrantReset = 16;
  localparam int unsigned PollIntervalReset = 8;
  localparam int unsigned DeadlineReset = 34000;
  localparam int unsigned DeadlineLimit = 35000;

  // Quiet-window answers
  localparam int unsigned QuietAccepted = 0;
  localparam int unsigned QuietTooLate = 1;
  localparam int unsigned QuietTableFull = 2;
  localparam int unsigned QuietMalformed = 3;

  // Event counters, in IRQ bit order
  localparam int unsigned CntDropCrc = 0;
  localparam int unsigned CntDropUnprov = 1;
  localparam int unsigned CntDropNotReport = 2;
  localparam int unsigned CntDropLate = 3;
  localparam int unsigned CntHintReject = 4;
  localparam int unsigned CntHintDrop = 5;
  localparam int unsigned CntQuietReject = 6;
  localparam int unsigned CntShortfall = 7;
  localparam int unsigned CntDeadlineMiss = 8;
  localparam int unsigned CntFallback = 9;
  localparam int unsigned CntMapLost = 10;
  localparam int unsigned CntCmdRefused = 11;

  // Every listed register, for address decoding checks
  function automatic bit is_listed(int unsigned addr);
    if (addr[1:0] != 0) return 0;
    if (addr <= RegFrame) return 1;
    if (addr >= RegRdData0 && addr <= RegLevel) return 1;
    if (addr >= RegMapCycles && addr <= RegLiveOverhead0 + 'hC) return 1;
    if (addr >= RegCounter0 && addr < RegCounter0 + 4 * NumCounters) return 1;
    return 0;
  endfunction

  // Registers whose every bit ignores writes
  function automatic bit is_read_only(int unsigned addr);
    if (addr == RegId || addr == RegStatus || addr == RegCmdResult) return 1;
    if (addr == RegQuietResult || addr == RegFrame) return 1;
    if (addr >= RegRdData0 && addr <= RegLevel) return 1;
    if (addr >= RegQuantum && addr <= RegLiveOverhead0 + 'hC) return 1;
    return 0;
  endfunction

endpackage
