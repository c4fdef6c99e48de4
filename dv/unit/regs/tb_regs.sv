// Every offset of cbg_regs_pkg against the firmware header, through DPI-C
module tb_regs;
  import cbg_regs_pkg::*;

  import "DPI-C" function int cbg_regs_compare(
    input string  name,
    input longint value
  );
  import "DPI-C" function int cbg_regs_finish(
    input string package_path,
    input string header_path
  );
  import "DPI-C" function void cbg_regs_build_decode(
    input  int unsigned value,
    output int unsigned sgl,
    output int unsigned compress,
    output int unsigned engines,
    output int unsigned tags,
    output int unsigned other
  );

  string test_name;
  string package_path;
  string header_path;
  int errors;

  function automatic void check(string name, longint value);
    int result = cbg_regs_compare(name, value);
    if (result == 1) begin
      $error("%s is missing from the header", name);
      errors++;
    end else if (result == 2) begin
      $error("%s differs between the package and the header", name);
      errors++;
    end
  endfunction

  // The RTL's BUILD value of a configuration, taken apart with the header's macros
  function automatic void check_build(string name, cbg_pkg::cbg_cfg_t cfg);
    int unsigned sgl, compress, engines, tags, other;
    logic [31:0] value = build_value(
        cfg.Sgl != 0, BuildEnginesW'(cfg.NumEngines), BuildTagsW'(cfg.NumTags)
    );
    cbg_regs_build_decode(value, sgl, compress, engines, tags, other);
    if (sgl != cfg.Sgl || compress != 0 || engines != cfg.NumEngines || tags != cfg.NumTags ||
        other != 0) begin
      $error("%s BUILD %h decodes to sgl %0d, compress %0d, engines %0d, tags %0d, other %h", name,
             value, sgl, compress, engines, tags, other);
      errors++;
    end
  endfunction

  initial begin
    #1000;
    $fatal(1, "watchdog: the comparison did not finish");
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "offsets";
    if (!$value$plusargs("package=%s", package_path)) package_path = "rtl/cbg_regs_pkg.sv";
    if (!$value$plusargs("header=%s", header_path)) header_path = "sw/cbg_regs.h";

    check("BarCapLo", 64'(BarCapLo));
    check("BarCapHi", 64'(BarCapHi));
    check("BarVs", 64'(BarVs));
    check("BarIntms", 64'(BarIntms));
    check("BarIntmc", 64'(BarIntmc));
    check("BarCc", 64'(BarCc));
    check("BarCsts", 64'(BarCsts));
    check("BarAqa", 64'(BarAqa));
    check("BarAsqLo", 64'(BarAsqLo));
    check("BarAsqHi", 64'(BarAsqHi));
    check("BarAcqLo", 64'(BarAcqLo));
    check("BarAcqHi", 64'(BarAcqHi));
    check("BarDoorbell", 64'(BarDoorbell));
    check("BarDoorbellStride", 64'(BarDoorbellStride));
    check("BarCapLoValue", 64'(BarCapLoValue));
    check("BarCapHiValue", 64'(BarCapHiValue));
    check("BarVsValue", 64'(BarVsValue));
    check("IdCtrlSglsValue", 64'(IdCtrlSglsValue));
    check("CsrId", 64'(CsrId));
    check("CsrVersion", 64'(CsrVersion));
    check("CsrSizes0", 64'(CsrSizes0));
    check("CsrSizes1", 64'(CsrSizes1));
    check("CsrGlbCtrl", 64'(CsrGlbCtrl));
    check("CsrGlbWrr", 64'(CsrGlbWrr));
    check("CsrIndexBaseLo", 64'(CsrIndexBaseLo));
    check("CsrIndexBaseHi", 64'(CsrIndexBaseHi));
    check("CsrIndexBuckets", 64'(CsrIndexBuckets));
    check("CsrBlkTableLo", 64'(CsrBlkTableLo));
    check("CsrBlkTableHi", 64'(CsrBlkTableHi));
    check("CsrBlkCountLo", 64'(CsrBlkCountLo));
    check("CsrBlkCountHi", 64'(CsrBlkCountHi));
    check("CsrRingBaseLo", 64'(CsrRingBaseLo));
    check("CsrRingBaseHi", 64'(CsrRingBaseHi));
    check("CsrRingEntriesLo", 64'(CsrRingEntriesLo));
    check("CsrRingEntriesHi", 64'(CsrRingEntriesHi));
    check("CsrSlotPool", 64'(CsrSlotPool));
    check("CsrSharedPool", 64'(CsrSharedPool));
    check("CsrBuild", 64'(CsrBuild));
    check("CsrIdValue", 64'(CsrIdValue));
    check("CsrVersionValue", 64'(CsrVersionValue));
    check("BuildSgl", 64'(BuildSgl));
    check("BuildCompress", 64'(BuildCompress));
    check("BuildEnginesLsb", 64'(BuildEnginesLsb));
    check("BuildEnginesW", 64'(BuildEnginesW));
    check("BuildTagsLsb", 64'(BuildTagsLsb));
    check("BuildTagsW", 64'(BuildTagsW));
    check("CsrStatus", 64'(CsrStatus));
    check("CsrSqCountQid", 64'(CsrSqCountQid));
    check("CsrSqCount", 64'(CsrSqCount));
    check("CsrClean", 64'(CsrClean));
    check("CsrRingHeadLo", 64'(CsrRingHeadLo));
    check("CsrRingHeadHi", 64'(CsrRingHeadHi));
    check("CsrRingTailLo", 64'(CsrRingTailLo));
    check("CsrRingTailHi", 64'(CsrRingTailHi));
    check("CsrRingLoadHeadLo", 64'(CsrRingLoadHeadLo));
    check("CsrRingLoadHeadHi", 64'(CsrRingLoadHeadHi));
    check("CsrRingLoadTailLo", 64'(CsrRingLoadTailLo));
    check("CsrRingLoadTailHi", 64'(CsrRingLoadTailHi));
    check("CsrRingLoad", 64'(CsrRingLoad));
    check("CsrEvents", 64'(CsrEvents));
    check("CsrEventEnable", 64'(CsrEventEnable));
    check("CsrCc", 64'(CsrCc));
    check("CsrCsts", 64'(CsrCsts));
    check("CsrAqa", 64'(CsrAqa));
    check("CsrAsqLo", 64'(CsrAsqLo));
    check("CsrAsqHi", 64'(CsrAsqHi));
    check("CsrAcqLo", 64'(CsrAcqLo));
    check("CsrAcqHi", 64'(CsrAcqHi));
    check("EvtBadCqDoorbell", 64'(EvtBadCqDoorbell));
    check("EvtBadSqDoorbell", 64'(EvtBadSqDoorbell));
    check("EvtTableFull", 64'(EvtTableFull));
    check("EvtDramError", 64'(EvtDramError));
    check("EvtCqeError", 64'(EvtCqeError));
    check("EvtFetchError", 64'(EvtFetchError));
    check("EvtCcWritten", 64'(EvtCcWritten));
    check("EvtDmaDone", 64'(EvtDmaDone));
    check("EvtSqePending", 64'(EvtSqePending));
    check("EvtCtEarly", 64'(EvtCtEarly));
    check("EventBits", 64'(EventBits));
    check("CsrMboxStatus", 64'(CsrMboxStatus));
    check("CsrSqeSlot", 64'(CsrSqeSlot));
    check("CsrSqePop", 64'(CsrSqePop));
    check("CsrCplSlot", 64'(CsrCplSlot));
    check("CsrCplDw0", 64'(CsrCplDw0));
    check("CsrCplStatus", 64'(CsrCplStatus));
    check("CsrCplDiscard", 64'(CsrCplDiscard));
    check("CsrCplPush", 64'(CsrCplPush));
    check("CsrLineWrite", 64'(CsrLineWrite));
    check("CsrLineRead", 64'(CsrLineRead));
    check("CsrDmaPrp1Lo", 64'(CsrDmaPrp1Lo));
    check("CsrDmaPrp1Hi", 64'(CsrDmaPrp1Hi));
    check("CsrDmaPrp2Lo", 64'(CsrDmaPrp2Lo));
    check("CsrDmaPrp2Hi", 64'(CsrDmaPrp2Hi));
    check("CsrDmaCtrl", 64'(CsrDmaCtrl));
    check("CsrDmaStart", 64'(CsrDmaStart));
    check("CsrDmaStatus", 64'(CsrDmaStatus));
    check("CsrSqeDword", 64'(CsrSqeDword));
    check("CsrLineDword", 64'(CsrLineDword));
    check("CsrStat", 64'(CsrStat));
    check("StatStride", 64'(StatStride));
    check("StatChunkHeld", 64'(StatChunkHeld));
    check("StatMsixSent", 64'(StatMsixSent));
    check("StatBlockFreed", 64'(StatBlockFreed));
    check("StatPinFailed", 64'(StatPinFailed));
    check("StatCapacityExceeded", 64'(StatCapacityExceeded));
    check("StatMediaError", 64'(StatMediaError));
    check("StatMediaRetry", 64'(StatMediaRetry));
    check("StatVerifyMismatch", 64'(StatVerifyMismatch));
    check("StatChunkZero", 64'(StatChunkZero));
    check("StatChunkDuplicate", 64'(StatChunkDuplicate));
    check("StatChunkUnique", 64'(StatChunkUnique));
    check("StatCmdError", 64'(StatCmdError));
    check("StatCmdDone", 64'(StatCmdDone));
    check("StatHeldCycles", 64'(StatHeldCycles));
    check("StatCtEarly", 64'(StatCtEarly));
    check("CsrDom", 64'(CsrDom));
    check("DomStride", 64'(DomStride));
    check("DomWeight", 64'(DomWeight));
    check("DomMshr", 64'(DomMshr));
    check("DomCtUnique", 64'(DomCtUnique));
    check("DomCtDup", 64'(DomCtDup));
    check("DomCtWaited", 64'(DomCtWaited));
    check("DomCtShare", 64'(DomCtShare));
    check("DomCtEarly", 64'(DomCtEarly));
    check("CsrMidstate", 64'(CsrMidstate));
    check("MidstateStride", 64'(MidstateStride));
    check("CsrNs", 64'(CsrNs));
    check("NsStride", 64'(NsStride));
    check("NsCtrl", 64'(NsCtrl));
    check("NsSizeLo", 64'(NsSizeLo));
    check("NsSizeHi", 64'(NsSizeHi));
    check("NsL2pLo", 64'(NsL2pLo));
    check("NsL2pHi", 64'(NsL2pHi));
    check("NsSlots", 64'(NsSlots));
    check("NsFloors", 64'(NsFloors));
    check("NsWeights", 64'(NsWeights));
    check("NsByteRate", 64'(NsByteRate));
    check("NsByteBurst", 64'(NsByteBurst));
    check("NsCmdRate", 64'(NsCmdRate));
    check("NsCmdBurst", 64'(NsCmdBurst));
    check("NsByteTokens", 64'(NsByteTokens));
    check("NsCmdTokens", 64'(NsCmdTokens));
    check("CsrSqTable", 64'(CsrSqTable));
    check("CsrCqTable", 64'(CsrCqTable));
    check("QueueStride", 64'(QueueStride));

    check_build("full", cbg_pkg::CbgCfgFull);
    check_build("layout", cbg_pkg::CbgCfgLayout);

    // Names on either side that the list above did not cover
    errors += cbg_regs_finish(package_path, header_path);

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d register offsets disagree", errors);
    $finish;
  end

endmodule
