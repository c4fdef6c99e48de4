// Command checks and field decode of one fetched I/O SQE, as plain logic that
// the caller registers.
module cbg_sq_check
  import cbg_pkg::*;
#(
    parameter int unsigned NumNs = 32,
    parameter int unsigned CostWidth = 17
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
    output logic       [CostWidth-1:0] cost
);

  localparam logic [31:0] AllNamespaces = 32'hFFFF_FFFF;
  localparam int unsigned LimitWidth = 19;
  /* verilator lint_off UNUSEDSIGNAL */
  ns_cfg_t                  cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     opcode_ok;
  logic                     ns_known;
  logic                     ns_ok;
  logic                     ns_ready;
  logic                     fields_ok;
  logic                     range_ok;
  logic                     mdts_ok;
  logic                     has_range;
  logic                     has_data;
  logic                     broadcast;
  logic    [          63:0] slba;
  logic    [          15:0] nlb;
  logic    [          64:0] lba_end;
  logic    [          16:0] blocks;
  logic    [           4:0] limit_log2;
  logic    [LimitWidth-1:0] limit;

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

  assign fields_ok = (sqe.psdt == '0) && (sqe.fuse == '0);

  // LBA range
  assign lba_end = {1'b0, slba} + 65'(blocks);
  assign range_ok = lba_end <= 65'(cfg.size_lbas);

  // Transfer size against MDTS, counted in LBAs
  assign limit_log2 = 5'(mdts_log2) + ((cfg.lba_fmt == LbaFmt512) ? 5'd3 : 5'd0);
  assign limit = LimitWidth'(1) << limit_log2;
  assign mdts_ok = (mdts_log2 == '0) || (LimitWidth'(blocks) <= limit);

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
