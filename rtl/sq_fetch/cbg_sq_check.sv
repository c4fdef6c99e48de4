// Command checks and field decode of one fetched I/O SQE, as plain logic that
// the caller registers. With Sgl set, PSDT 01b and 10b are taken for Read,
// Write and Dataset Management, and SGL1 in DPTR is checked here, so that a
// command with a bad SGL1 completes at once and never reaches the DMA unit.
module cbg_sq_check
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 32,
    parameter int unsigned CostWidth = 17,
    parameter int unsigned Sgl = 0
) (
    // Only the command dwords that are checked are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sqe_t                       sqe,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       admin,
    input  ns_cfg_t                    ns_cfg   [NumNs],
    input  logic       [          3:0] mdts_log2,
    output status_t                    status,
    output logic                       slot_anon,
    output ns_t                        ns,
    output task_kind_e                 kind,
    output logic       [CostWidth-1:0] cost,
    output logic                       sgl
);

  localparam logic [31:0] AllNamespaces = 32'hFFFF_FFFF;
  localparam int unsigned LimitWidth = 19;
  localparam int unsigned XferWidth = 32;
  localparam logic [1:0] PsdtPrp = 2'b00;
  localparam logic [1:0] PsdtReserved = 2'b11;
  /* verilator lint_off UNUSEDSIGNAL */
  ns_cfg_t                    cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       opcode_ok;
  logic                       ns_known;
  logic                       ns_ok;
  logic                       ns_ready;
  logic                       fields_ok;
  logic                       range_ok;
  logic                       mdts_ok;
  logic                       has_range;
  logic                       has_data;
  logic                       broadcast;
  logic      [          63:0] slba;
  logic      [          15:0] nlb;
  logic      [          64:0] lba_end;
  logic      [          16:0] blocks;
  logic      [           4:0] limit_log2;
  logic      [LimitWidth-1:0] limit;
  logic                       uses_sgl;
  // The reserved bytes of SGL1 are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  sgl_desc_t                  sgl1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       sgl1_type_ok;
  logic                       sgl1_is_data;
  logic                       sgl1_is_bucket;
  logic                       sgl1_is_segment;
  logic                       sgl1_shape_ok;
  status_t                    sgl1_shape_status;
  logic      [ XferWidth-1:0] xfer_512;
  logic      [ XferWidth-1:0] xfer_4k;
  logic      [ XferWidth-1:0] xfer_dsm;
  logic                       covers_512;
  logic                       covers_4k;
  logic                       covers_dsm;
  logic                       sgl1_length_ok;

  assign slba = {sqe.cdw11, sqe.cdw10};
  assign nlb = sqe.cdw12[15:0];
  assign blocks = {1'b0, nlb} + 17'd1;

  // Opcode
  always_comb begin
    opcode_ok = 1'b1;
    kind = KindFlush;
    case (sqe.opcode)
      OpcFlush: kind = KindFlush;
      OpcWrite: kind = KindWrite;
      OpcRead: kind = KindRead;
      OpcWriteZeroes: kind = KindZeroes;
      OpcDsm: kind = KindDealloc;
      default: opcode_ok = 1'b0;
    endcase
  end

  assign has_data = (sqe.opcode == OpcWrite) || (sqe.opcode == OpcRead);
  assign has_range = has_data || (sqe.opcode == OpcWriteZeroes);

  // Namespace. A Flush to every namespace is served as a Flush of the first.
  assign broadcast = (sqe.opcode == OpcFlush) && (sqe.nsid == AllNamespaces);
  assign ns_known = broadcast || ((sqe.nsid != '0) && (sqe.nsid <= NumNs));
  assign ns = broadcast ? '0 : ns_t'(sqe.nsid - 1'b1);
  assign cfg = ns_cfg[ns];
  assign ns_ok = ns_known && cfg.enabled;

  // A namespace with neither slot floor nor shared cap can never hold a
  // command, so its SQEs complete at once on a slot of the shared pool
  assign ns_ready = (cfg.slot_floor != '0) || (cfg.slot_cap != '0);
  assign slot_anon = !ns_known || !ns_ready;

  // PSDT 11b is reserved. Without SGL support every PSDT but 00b fails here.
  if (Sgl != 0) begin : g_psdt_sgl
    assign fields_ok = (sqe.psdt != PsdtReserved) && (sqe.fuse == '0);
  end else begin : g_psdt_prp
    assign fields_ok = (sqe.psdt == PsdtPrp) && (sqe.fuse == '0);
  end

  // LBA range
  assign lba_end = {1'b0, slba} + 65'(blocks);
  assign range_ok = lba_end <= 65'(cfg.size_lbas);

  // Transfer size against MDTS, counted in LBAs
  assign limit_log2 = 5'(mdts_log2) + ((cfg.lba_fmt == LbaFmt512) ? 5'd3 : 5'd0);
  assign limit = LimitWidth'(1) << limit_log2;
  assign mdts_ok = (mdts_log2 == '0) || (LimitWidth'(blocks) <= limit);

  // SGL1 descriptor. Flush and Write Zeroes carry no data and ignore DPTR.
  assign uses_sgl = (Sgl != 0) && (has_data || (sqe.opcode == OpcDsm))
      && (sqe.psdt != PsdtPrp) && (sqe.psdt != PsdtReserved);
  assign sgl = uses_sgl;
  assign sgl1 = sgl_desc_t'({sqe.prp2, sqe.prp1});

  assign sgl1_is_data = sgl1.sgl_type == SglDataBlock;
  assign sgl1_is_bucket = sgl1.sgl_type == SglBitBucket;
  assign sgl1_is_segment = (sgl1.sgl_type == SglSegment) || (sgl1.sgl_type == SglLastSegment);
  assign sgl1_type_ok = (sgl1.subtype == SglSubAddress)
      && (sgl1_is_data || sgl1_is_segment || (sgl1_is_bucket && (sqe.opcode == OpcRead)));

  always_comb begin
    if (sgl1_is_segment) begin
      sgl1_shape_ok = (sgl1.addr[2:0] == '0) && (sgl1.length[3:0] == '0) && (sgl1.length != '0);
      sgl1_shape_status = StsInvalidSglSegment;
    end else if (sgl1_is_bucket) begin
      sgl1_shape_ok = sgl1.length[1:0] == '0;
      sgl1_shape_status = StsSglGranularity;
    end else begin
      sgl1_shape_ok = (sgl1.addr[1:0] == '0) && (sgl1.length[1:0] == '0);
      sgl1_shape_status = StsSglGranularity;
    end
  end

  // A Data Block or Bit Bucket in SGL1 must hold the whole transfer. Both LBA
  // formats are compared in parallel and picked by the format last, to keep
  // the namespace table read off the compare path.
  assign xfer_512 = XferWidth'(blocks) << 9;
  assign xfer_4k = XferWidth'(blocks) << 12;
  assign xfer_dsm = XferWidth'({1'b0, sqe.cdw10[7:0]} + 9'd1) << 4;
  assign covers_512 = sgl1.length >= xfer_512;
  assign covers_4k = sgl1.length >= xfer_4k;
  assign covers_dsm = sgl1.length >= xfer_dsm;

  always_comb begin
    if (sgl1_is_segment) sgl1_length_ok = 1'b1;
    else if (!has_data) sgl1_length_ok = covers_dsm;
    else if (cfg.lba_fmt == LbaFmt4k) sgl1_length_ok = covers_4k;
    else sgl1_length_ok = covers_512;
  end

  // Status in check order
  always_comb begin
    status = StsSuccess;
    if (admin) status = StsSuccess;
    else if (!opcode_ok) status = StsInvalidOpcode;
    else if (!ns_ok) status = StsInvalidNamespace;
    else if (!ns_ready) status = StsNamespaceNotReady;
    else if (!fields_ok) status = StsInvalidField;
    else if (has_range && !range_ok) status = StsLbaOutOfRange;
    else if (has_data && !mdts_ok) status = StsInvalidField;
    else if (uses_sgl && !sgl1_type_ok) status = StsSglTypeInvalid;
    else if (uses_sgl && !sgl1_shape_ok) status = sgl1_shape_status;
    else if (uses_sgl && !sgl1_length_ok) status = StsDataSglLength;
  end

  // Dispatch cost in 4 KiB units
  always_comb begin
    cost = CostWidth'(1);
    if (has_data) begin
      if (cfg.lba_fmt == LbaFmt4k) cost = blocks;
      else cost = (blocks + 17'd7) >> 3;
    end
  end

endmodule
