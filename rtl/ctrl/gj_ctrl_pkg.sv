// Control unit register map

package gj_ctrl_pkg;

  // Global addresses
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrSemFlags = 16'h0004;
  localparam logic [15:0] AddrPerfCtrl = 16'h0010;
  localparam logic [15:0] AddrCycleLo = 16'h0014;
  localparam logic [15:0] AddrCycleHi = 16'h0018;
  localparam logic [15:0] AddrDmaBeats = 16'h001c;
  localparam logic [15:0] AddrIssueStall = 16'h0020;
  localparam logic [15:0] AddrReplays = 16'h0024;
  localparam logic [15:0] AddrWaitShort = 16'h0028;
  localparam logic [15:0] AddrWaitMid = 16'h002c;
  localparam logic [15:0] AddrWaitLong = 16'h0030;
  localparam logic [15:0] AddrWaitMax = 16'h0034;
  localparam logic [15:0] AddrConflicts = 16'h0038;
  localparam logic [15:0] AddrSemBase = 16'h0100;
  localparam logic [15:0] AddrThreadBase = 16'h1000;
  localparam int unsigned ThreadStride = 'h400;
  localparam logic [15:0] AddrDmaBase = 16'h8000;

  // Offsets in a thread block
  localparam logic [9:0] OffStartPc = 10'h000;
  localparam logic [9:0] OffRunCtrl = 10'h004;
  localparam logic [9:0] OffStatus = 10'h008;
  localparam logic [9:0] OffFaultPc = 10'h00c;
  localparam logic [9:0] OffPc = 10'h010;
  localparam logic [9:0] OffIrqEnable = 10'h014;
  localparam logic [9:0] OffIrqPending = 10'h018;
  localparam logic [9:0] OffVectorBase = 10'h01c;
  localparam logic [9:0] OffEventCause = 10'h020;
  localparam logic [9:0] OffEventEnable = 10'h024;
  localparam logic [9:0] OffSysCause = 10'h028;
  localparam logic [9:0] OffSysEnable = 10'h02c;
  localparam logic [9:0] OffShare = 10'h030;
  localparam logic [9:0] OffWaitBound = 10'h034;
  localparam logic [9:0] OffPerfBundles = 10'h040;
  localparam logic [9:0] OffPerfOps = 10'h044;
  localparam logic [9:0] OffPerfSbStall = 10'h048;
  localparam logic [9:0] OffPerfCreditStall = 10'h04c;
  localparam logic [9:0] OffDbgAddr = 10'h060;
  localparam logic [9:0] OffDbgData = 10'h064;
  localparam logic [9:0] OffDbgCtrl = 10'h068;
  localparam logic [9:0] OffRegionBase = 10'h080;
  localparam logic [9:0] OffBreakBase = 10'h100;

  // Register classes of DBG_ADDR
  localparam logic [2:0] DbgScalar = 3'd0;
  localparam logic [2:0] DbgPred = 3'd1;
  localparam logic [2:0] DbgAddr = 3'd2;
  localparam logic [2:0] DbgMod = 3'd3;
  localparam logic [2:0] DbgVector = 3'd4;
  localparam logic [2:0] DbgAcc = 3'd5;
  localparam logic [2:0] DbgCtrl = 3'd6;

  localparam logic [1:0] StateHalted = 2'd0;

  // Run control bits
  localparam int unsigned RunStart = 0;
  localparam int unsigned RunHalt = 1;
  localparam int unsigned RunResume = 2;
  localparam int unsigned RunStep = 3;
  localparam int unsigned RunReset = 4;
  localparam int unsigned RunBits = 5;

endpackage
