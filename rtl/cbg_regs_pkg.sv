// Byte offsets of the BAR0 controller registers and the management CSR

package cbg_regs_pkg;

  // The map is complete for firmware's sake, so the RTL leaves some names unused.
  /* verilator lint_off UNUSEDPARAM */

  typedef logic [15:0] reg_addr_t;

  // BAR0 controller registers
  localparam reg_addr_t BarCapLo = 16'h0000;
  localparam reg_addr_t BarCapHi = 16'h0004;
  localparam reg_addr_t BarVs = 16'h0008;
  localparam reg_addr_t BarIntms = 16'h000C;
  localparam reg_addr_t BarIntmc = 16'h0010;
  localparam reg_addr_t BarCc = 16'h0014;
  localparam reg_addr_t BarCsts = 16'h001C;
  localparam reg_addr_t BarAqa = 16'h0024;
  localparam reg_addr_t BarAsqLo = 16'h0028;
  localparam reg_addr_t BarAsqHi = 16'h002C;
  localparam reg_addr_t BarAcqLo = 16'h0030;
  localparam reg_addr_t BarAcqHi = 16'h0034;
  localparam reg_addr_t BarDoorbell = 16'h1000;
  localparam int unsigned BarDoorbellStride = 8;

  // Fixed BAR0 values
  localparam logic [31:0] BarCapLoValue = 32'h1401_FFFF;
  localparam logic [31:0] BarCapHiValue = 32'h0000_0020;
  localparam logic [31:0] BarVsValue = 32'h0002_0000;
  localparam logic [31:0] IdCtrlSglsValue = 32'h0005_0002;

  // Identification and global configuration
  localparam reg_addr_t CsrId = 16'h0000;
  localparam reg_addr_t CsrVersion = 16'h0004;
  localparam reg_addr_t CsrSizes0 = 16'h0008;
  localparam reg_addr_t CsrSizes1 = 16'h000C;
  localparam reg_addr_t CsrGlbCtrl = 16'h0010;
  localparam reg_addr_t CsrGlbWrr = 16'h0014;
  localparam reg_addr_t CsrIndexBaseLo = 16'h0018;
  localparam reg_addr_t CsrIndexBaseHi = 16'h001C;
  localparam reg_addr_t CsrIndexBuckets = 16'h0020;
  localparam reg_addr_t CsrBlkTableLo = 16'h0024;
  localparam reg_addr_t CsrBlkTableHi = 16'h0028;
  localparam reg_addr_t CsrBlkCountLo = 16'h002C;
  localparam reg_addr_t CsrBlkCountHi = 16'h0030;
  localparam reg_addr_t CsrRingBaseLo = 16'h0034;
  localparam reg_addr_t CsrRingBaseHi = 16'h0038;
  localparam reg_addr_t CsrRingEntriesLo = 16'h003C;
  localparam reg_addr_t CsrRingEntriesHi = 16'h0040;
  localparam reg_addr_t CsrSlotPool = 16'h0044;
  localparam reg_addr_t CsrSharedPool = 16'h0048;
  localparam reg_addr_t CsrBuild = 16'h004C;

  localparam logic [31:0] CsrIdValue = 32'h0043_4247;
  localparam logic [31:0] CsrVersionValue = 32'h0001_0000;

  // BUILD fields, bit positions and widths
  localparam int unsigned BuildSgl = 0;
  localparam int unsigned BuildCompress = 1;
  localparam int unsigned BuildEnginesLsb = 8;
  localparam int unsigned BuildEnginesW = 8;
  localparam int unsigned BuildTagsLsb = 16;
  localparam int unsigned BuildTagsW = 16;

  // Status and control
  localparam reg_addr_t CsrStatus = 16'h0080;
  localparam reg_addr_t CsrSqCountQid = 16'h0084;
  localparam reg_addr_t CsrSqCount = 16'h0088;
  localparam reg_addr_t CsrClean = 16'h008C;
  localparam reg_addr_t CsrRingHeadLo = 16'h0090;
  localparam reg_addr_t CsrRingHeadHi = 16'h0094;
  localparam reg_addr_t CsrRingTailLo = 16'h0098;
  localparam reg_addr_t CsrRingTailHi = 16'h009C;
  localparam reg_addr_t CsrRingLoadHeadLo = 16'h00A0;
  localparam reg_addr_t CsrRingLoadHeadHi = 16'h00A4;
  localparam reg_addr_t CsrRingLoadTailLo = 16'h00A8;
  localparam reg_addr_t CsrRingLoadTailHi = 16'h00AC;
  localparam reg_addr_t CsrRingLoad = 16'h00B0;
  localparam reg_addr_t CsrEvents = 16'h00C0;
  localparam reg_addr_t CsrEventEnable = 16'h00C4;
  localparam reg_addr_t CsrCc = 16'h00C8;
  localparam reg_addr_t CsrCsts = 16'h00CC;
  localparam reg_addr_t CsrAqa = 16'h00D0;
  localparam reg_addr_t CsrAsqLo = 16'h00D4;
  localparam reg_addr_t CsrAsqHi = 16'h00D8;
  localparam reg_addr_t CsrAcqLo = 16'h00DC;
  localparam reg_addr_t CsrAcqHi = 16'h00E0;

  // Event bits, the low six in event_t order
  localparam int unsigned EvtBadCqDoorbell = 0;
  localparam int unsigned EvtBadSqDoorbell = 1;
  localparam int unsigned EvtTableFull = 2;
  localparam int unsigned EvtDramError = 3;
  localparam int unsigned EvtCqeError = 4;
  localparam int unsigned EvtFetchError = 5;
  localparam int unsigned EvtCcWritten = 6;
  localparam int unsigned EvtDmaDone = 7;
  localparam int unsigned EvtSqePending = 8;
  localparam int unsigned EvtCtEarly = 9;
  localparam int unsigned EventBits = 10;

  // Mailbox
  localparam reg_addr_t CsrMboxStatus = 16'h0100;
  localparam reg_addr_t CsrSqeSlot = 16'h0104;
  localparam reg_addr_t CsrSqePop = 16'h0108;
  localparam reg_addr_t CsrCplSlot = 16'h0110;
  localparam reg_addr_t CsrCplDw0 = 16'h0114;
  localparam reg_addr_t CsrCplStatus = 16'h0118;
  localparam reg_addr_t CsrCplDiscard = 16'h011C;
  localparam reg_addr_t CsrCplPush = 16'h0120;
  localparam reg_addr_t CsrLineWrite = 16'h0130;
  localparam reg_addr_t CsrLineRead = 16'h0134;
  localparam reg_addr_t CsrDmaPrp1Lo = 16'h0140;
  localparam reg_addr_t CsrDmaPrp1Hi = 16'h0144;
  localparam reg_addr_t CsrDmaPrp2Lo = 16'h0148;
  localparam reg_addr_t CsrDmaPrp2Hi = 16'h014C;
  localparam reg_addr_t CsrDmaCtrl = 16'h0150;
  localparam reg_addr_t CsrDmaStart = 16'h0154;
  localparam reg_addr_t CsrDmaStatus = 16'h0158;
  localparam reg_addr_t CsrSqeDword = 16'h0180;
  localparam reg_addr_t CsrLineDword = 16'h01C0;

  // Statistics, counter i at CsrStat + 8i, low word first
  localparam reg_addr_t CsrStat = 16'h0200;
  localparam int unsigned StatStride = 8;
  localparam int unsigned StatChunkHeld = 0;
  localparam int unsigned StatMsixSent = 1;
  localparam int unsigned StatBlockFreed = 2;
  localparam int unsigned StatPinFailed = 3;
  localparam int unsigned StatCapacityExceeded = 4;
  localparam int unsigned StatMediaError = 5;
  localparam int unsigned StatMediaRetry = 6;
  localparam int unsigned StatVerifyMismatch = 7;
  localparam int unsigned StatChunkZero = 8;
  localparam int unsigned StatChunkDuplicate = 9;
  localparam int unsigned StatChunkUnique = 10;
  localparam int unsigned StatCmdError = 11;
  localparam int unsigned StatCmdDone = 12;
  localparam int unsigned StatHeldCycles = 13;
  localparam int unsigned StatCtEarly = 14;

  // Per-domain table
  localparam reg_addr_t CsrDom = 16'h0400;
  localparam int unsigned DomStride = 32'h20;
  localparam reg_addr_t DomWeight = 16'h0000;
  localparam reg_addr_t DomMshr = 16'h0004;
  localparam reg_addr_t DomCtUnique = 16'h0008;
  localparam reg_addr_t DomCtDup = 16'h000C;
  localparam reg_addr_t DomCtWaited = 16'h0010;
  localparam reg_addr_t DomCtShare = 16'h0014;
  localparam reg_addr_t DomCtEarly = 16'h0018;

  // Salted midstates, word w of domain d
  localparam reg_addr_t CsrMidstate = 16'h0600;
  localparam int unsigned MidstateStride = 32'h20;

  // Per-namespace table
  localparam reg_addr_t CsrNs = 16'h0800;
  localparam int unsigned NsStride = 32'h40;
  localparam reg_addr_t NsCtrl = 16'h0000;
  localparam reg_addr_t NsSizeLo = 16'h0004;
  localparam reg_addr_t NsSizeHi = 16'h0008;
  localparam reg_addr_t NsL2pLo = 16'h000C;
  localparam reg_addr_t NsL2pHi = 16'h0010;
  localparam reg_addr_t NsSlots = 16'h0014;
  localparam reg_addr_t NsFloors = 16'h0018;
  localparam reg_addr_t NsWeights = 16'h001C;
  localparam reg_addr_t NsByteRate = 16'h0020;
  localparam reg_addr_t NsByteBurst = 16'h0024;
  localparam reg_addr_t NsCmdRate = 16'h0028;
  localparam reg_addr_t NsCmdBurst = 16'h002C;
  localparam reg_addr_t NsByteTokens = 16'h0030;
  localparam reg_addr_t NsCmdTokens = 16'h0034;

  // Queue tables, word w of queue q at base + 16q + 4w
  localparam reg_addr_t CsrSqTable = 16'h1000;
  localparam reg_addr_t CsrCqTable = 16'h2000;
  localparam int unsigned QueueStride = 16;

  /* verilator lint_on UNUSEDPARAM */

  // Compression is not built, so its bit stays 0
  function automatic logic [31:0] build_value(logic sgl, logic [BuildEnginesW-1:0] engines,
                                              logic [BuildTagsW-1:0] tags);
    logic [31:0] value;
    value = '0;
    value[BuildSgl] = sgl;
    value[BuildEnginesLsb+:BuildEnginesW] = engines;
    value[BuildTagsLsb+:BuildTagsW] = tags;
    return value;
  endfunction

endpackage
