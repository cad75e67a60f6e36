// Register map of the register file.
package tul_regfile_pkg;

  import tul_pkg::*;

  // GLOBAL WORDS (paddr[7:2])
  localparam logic [5:0] WordId = 6'h00;
  localparam logic [5:0] WordCtrl = 6'h01;
  localparam logic [5:0] WordStatus = 6'h02;
  localparam logic [5:0] WordIrqStatus = 6'h03;
  localparam logic [5:0] WordIrqEnable = 6'h04;
  localparam logic [5:0] WordErrorAddr = 6'h05;
  localparam logic [5:0] WordMaxFrame = 6'h06;
  localparam logic [5:0] WordAddFragSize = 6'h07;
  localparam logic [5:0] WordCqfPair = 6'h08;
  localparam logic [5:0] WordFreeCells = 6'h09;
  localparam logic [5:0] WordHoldAdvance = 6'h0A;
  localparam logic [5:0] WordReleaseAdvance = 6'h0B;
  localparam logic [5:0] WordOrphanWords = 6'h0C;
  localparam logic [5:0] WordGateCtrl = 6'h10;
  localparam logic [5:0] WordAdminGateStates = 6'h11;
  localparam logic [5:0] WordAdminListLen = 6'h12;
  localparam logic [5:0] WordAdminCycleTime = 6'h13;
  localparam logic [5:0] WordAdminCycleExt = 6'h14;
  localparam logic [5:0] WordAdminBaseNsec = 6'h15;
  localparam logic [5:0] WordAdminBaseSecLo = 6'h16;
  localparam logic [5:0] WordAdminBaseSecHi = 6'h17;
  localparam logic [5:0] WordOperGateStates = 6'h18;
  localparam logic [5:0] WordOperListLen = 6'h19;
  localparam logic [5:0] WordOperCycleTime = 6'h1A;
  localparam logic [5:0] WordOperCycleExt = 6'h1B;
  localparam logic [5:0] WordOperBaseNsec = 6'h1C;
  localparam logic [5:0] WordOperBaseSecLo = 6'h1D;
  localparam logic [5:0] WordOperBaseSecHi = 6'h1E;
  localparam logic [5:0] WordChangeTimeLo = 6'h1F;
  localparam logic [5:0] WordChangeTimeHi = 6'h20;
  localparam logic [5:0] WordChangeErrors = 6'h21;

  // CLASS WORDS (paddr[5:2] of the block at 0x100 + 0x40 * class)
  localparam logic [3:0] ClassMode = 4'h0;
  localparam logic [3:0] ClassIdleSlope = 4'h1;
  localparam logic [3:0] ClassCellLimits = 4'h2;
  localparam logic [3:0] ClassCellsHeld = 4'h3;
  localparam logic [3:0] ClassCreditLo = 4'h4;
  localparam logic [3:0] ClassCreditHi = 4'h5;
  localparam logic [3:0] ClassTxFrames = 4'h6;
  localparam logic [3:0] ClassCqfOverrun = 4'hC;
  localparam logic [3:0] ClassDropNoWindow = 4'hD;
  localparam logic [3:0] ClassDropRemainder = 4'hE;

  // COUNTER KINDS
  // A class counter sits at kind x Classes + class of the counter RAM, in the order of its class
  // words, and ORPHAN_WORDS follows the last kind.
  localparam int unsigned CounterKinds = 4 + NumFabricDropReasons;
  localparam int unsigned KindTxFrames = 0;
  localparam int unsigned KindDropFirst = 1;
  localparam int unsigned KindOverrun = KindDropFirst + NumFabricDropReasons;
  localparam int unsigned KindNoWindow = KindOverrun + 1;
  localparam int unsigned KindRemainder = KindOverrun + 2;

  function automatic int unsigned counter_entries(int unsigned classes);
    return CounterKinds * classes + 1;
  endfunction

endpackage
