// =============================================================================
// crw_ras_pkg.sv : Register block offsets, fields and types
// =============================================================================

// The layout build of one slice reads this package without the register
// block, so none of its parameters is used there.
/* verilator lint_off UNUSEDPARAM */
package crw_ras_pkg;

  import crw_pkg::*;

  localparam int unsigned RegWidth = crw_pkg::ApbDataWidth;
  localparam int unsigned CountWidth = 16;

  typedef logic [RegWidth-1:0] reg_data_t;
  typedef logic [CountWidth-1:0] count_t;

  // ===========================================================================
  // Offsets
  // ===========================================================================

  localparam logic [15:0] OffHnId = 16'h0000;
  localparam logic [15:0] OffHnCfg = 16'h0004;
  localparam logic [15:0] OffIrqStatus = 16'h0010;
  localparam logic [15:0] OffIrqEnable = 16'h0014;
  localparam logic [15:0] OffSnpDisable = 16'h0020;
  localparam logic [15:0] OffPartCfg = 16'h0100;
  localparam logic [15:0] OffIoPart = 16'h0120;
  localparam logic [15:0] OffScrubCtrl = 16'h0140;
  localparam logic [15:0] OffScrubInterval = 16'h0144;
  localparam logic [15:0] OffMntStartLo = 16'h0200;
  localparam logic [15:0] OffMntStartHi = 16'h0204;
  localparam logic [15:0] OffMntEndLo = 16'h0208;
  localparam logic [15:0] OffMntEndHi = 16'h020C;
  localparam logic [15:0] OffMntSetWay = 16'h0210;
  localparam logic [15:0] OffMntCmd = 16'h0214;
  localparam logic [15:0] OffMntStatus = 16'h0218;
  localparam logic [15:0] OffCeThresh = 16'h0300;
  localparam logic [15:0] OffErrBlock = 16'h1000;

  // Offsets inside the block of one slice
  localparam logic [7:0] OffErrStatus = 8'h00;
  localparam logic [7:0] OffErrAddrLo = 8'h04;
  localparam logic [7:0] OffErrAddrHi = 8'h08;
  localparam logic [7:0] OffErrLoc = 8'h0C;
  localparam logic [7:0] OffErrSynd = 8'h10;
  localparam logic [7:0] OffErrCount = 8'h20;

  // ===========================================================================
  // Registers
  // ===========================================================================

  typedef enum logic [4:0] {
    RegNone,
    RegHnId,
    RegHnCfg,
    RegIrqStatus,
    RegIrqEnable,
    RegSnpDisable,
    RegPartCfg,
    RegIoPart,
    RegScrubCtrl,
    RegScrubInterval,
    RegMntStartLo,
    RegMntStartHi,
    RegMntEndLo,
    RegMntEndHi,
    RegMntSetWay,
    RegMntCmd,
    RegMntStatus,
    RegCeThresh,
    RegErr
  } glob_reg_e;

  typedef enum logic [3:0] {
    ErrRegStatus = 4'd0,
    ErrRegAddrLo = 4'd1,
    ErrRegAddrHi = 4'd2,
    ErrRegLoc    = 4'd3,
    ErrRegSynd   = 4'd4,
    ErrRegCount0 = 4'd5,
    ErrRegNone   = 4'd15
  } err_reg_e;

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam logic [31:0] HnIdValue = 32'h484E_0100;

  localparam int unsigned IrqCeLsb = 0;
  localparam int unsigned IrqUncorrLsb = 8;
  localparam int unsigned IrqUncontLsb = 16;
  localparam int unsigned IrqMntDoneBit = 24;
  localparam int unsigned IrqWidth = 25;
  localparam logic [IrqWidth-1:0] IrqEnableReset = 25'h0FF_FF00;

  localparam int unsigned PartWayMaskLsb = 0;
  localparam int unsigned PartAllocLsb = 16;
  localparam int unsigned IoPartStride = 8;

  localparam int unsigned ScrubMinCycles = 16;
  localparam logic [ScrubIntervalWidth-1:0] ScrubIntervalReset = 24'h00_4000;

  localparam int unsigned MntAddrLoLsb = 6;
  localparam int unsigned MntAddrHiWidth = 16;
  localparam int unsigned MntSetWaySetLsb = 0;
  localparam int unsigned MntSetWayWayLsb = 16;
  localparam int unsigned MntSetWaySliceLsb = 24;
  localparam int unsigned MntOpWidth = 4;
  localparam int unsigned MntOpLast = 7;

  localparam int unsigned MntStatusBusyBit = 0;
  localparam int unsigned MntStatusDoneBit = 1;
  localparam int unsigned MntStatusInitDoneBit = 2;
  localparam int unsigned MntStatusSliceLsb = 8;

  localparam int unsigned ErrStatusValidBit = 0;
  localparam int unsigned ErrStatusOverflowBit = 1;
  localparam int unsigned ErrStatusSevLsb = 2;
  localparam int unsigned ErrStatusSrcLsb = 4;
  localparam int unsigned ErrStatusAddrValidBit = 7;
  localparam int unsigned ErrLocWayLsb = 16;

endpackage
/* verilator lint_on UNUSEDPARAM */
