// One host command with its PRP or SGL layout and data

// A run of transfer bytes in host memory, or in a Bit Bucket
class cbg_sgl_extent;
  longint unsigned addr;
  longint unsigned length;
  bit bucket;
endclass

// A host memory range that the command owns
class cbg_host_range;
  longint unsigned addr;
  longint unsigned length;

  static function cbg_host_range of(longint unsigned addr, longint unsigned length);
    cbg_host_range range = new();
    range.addr   = addr;
    range.length = length;
    return range;
  endfunction
endclass

class cbg_host_cmd;
  static int unsigned next_serial;
  int unsigned serial;
  int unsigned sqid;
  int unsigned cid;
  logic [7:0] opcode = 0;
  int unsigned nsid;
  longint unsigned slba;
  int unsigned nlb;
  bit fua;
  logic [1:0] psdt = 0;
  logic [1:0] fuse = 0;
  int unsigned lba_bytes = 4096;
  content_t content[$];

  // PRP layout
  longint unsigned bytes;
  int unsigned offset;
  longint unsigned prp1;
  longint unsigned prp2;
  longint unsigned pages[$];
  longint unsigned list_pages[$];

  // SGL layout: the transfer along its Data Blocks and Bit Buckets, the
  // segments and blocks written for it, and the guard bytes around them
  logic [127:0] sgl1;
  cbg_sgl_extent extents[$];
  longint unsigned extent_start[$];
  cbg_host_range segments[$];
  cbg_host_range blocks[$];
  cbg_host_range guards[$];
  cbg_host_range spans[$];
  cbg_host_range spares[$];
  logic [63:0] guard_pattern;
  string sgl_shape;
  string sgl_summary;

  // Planned list: block lengths (0 for a zero-length Data Block), which of
  // them are Bit Buckets, and descriptors per segment (0 puts a lone
  // descriptor in SGL1)
  longint unsigned plan_lengths[$];
  bit plan_buckets[$];
  int unsigned plan_per_segment;

  // The list is changed while the command is in flight, so its data and
  // status are left open
  bit list_rewritten;

  // Admin commands carry their dwords here
  logic [31:0] cdw10 = 0;
  logic [31:0] cdw11 = 0;
  logic [31:0] cdw12 = 0;
  bit admin;

  longint unsigned submit_cycle;
  longint unsigned complete_cycle;
  longint unsigned cqe_issued;
  bit done;
  cbg_pkg::status_t status;
  logic [31:0] dw0 = 0;
  cbg_pkg::status_t expected[$];

  function new();
    serial = next_serial++;
  endfunction

  function bit is_write();
    return opcode == cbg_pkg::OpcWrite;
  endfunction

  function bit is_read();
    return opcode == cbg_pkg::OpcRead;
  endfunction

  function bit moves_data();
    return !admin && (opcode == cbg_pkg::OpcWrite || opcode == cbg_pkg::OpcRead);
  endfunction

  function bit is_sgl();
    return !admin && psdt inside {2'd1, 2'd2} && opcode inside {cbg_pkg::OpcWrite, cbg_pkg::OpcRead,
        cbg_pkg::OpcDsm};
  endfunction

  function bit has_sgl_layout();
    return extents.size() > 0;
  endfunction

  function void add_extent(longint unsigned addr, longint unsigned length, bit bucket);
    cbg_sgl_extent extent = new();
    extent.addr   = addr;
    extent.length = length;
    extent.bucket = bucket;
    extent_start.push_back(extents.size() == 0 ? 0 : extent_start[$] + extents[$].length);
    extents.push_back(extent);
  endfunction

  // Extent that holds transfer byte `position` (binary search)
  function int extent_at(longint unsigned position);
    int low = 0;
    int high = extents.size() - 1;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (extent_start[middle] <= position) low = middle;
      else high = middle - 1;
    end
    return low;
  endfunction

  function bit in_bucket(longint unsigned position);
    if (!has_sgl_layout()) return 0;
    return extents[extent_at(position)].bucket;
  endfunction

  function int unsigned chunks();
    return int'((bytes + 4095) / 4096);
  endfunction

  // Host address of byte `position` of the transfer, and the bytes left in
  // its page
  function longint unsigned host_addr(longint unsigned position);
    longint unsigned linear = offset + position;
    if (has_sgl_layout()) begin
      int index = extent_at(position);
      return extents[index].addr + position - extent_start[index];
    end
    return pages[linear/4096] + linear % 4096;
  endfunction

  function int unsigned page_room(longint unsigned position);
    if (has_sgl_layout()) begin
      int index = extent_at(position);
      longint unsigned room = extent_start[index] + extents[index].length - position;
      return room > 4096 ? 4096 : int'(room);
    end
    return 4096 - int'((offset + position) % 4096);
  endfunction

  function cbg_pkg::sqe_t sqe();
    cbg_pkg::sqe_t entry = '0;
    entry.opcode = opcode;
    entry.fuse = fuse;
    entry.psdt = psdt;
    entry.cid = cid[15:0];
    entry.nsid = nsid;
    entry.prp1 = prp1;
    entry.prp2 = prp2;
    if (admin || opcode == cbg_pkg::OpcDsm) begin
      entry.cdw10 = cdw10;
      entry.cdw11 = cdw11;
      entry.cdw12 = cdw12;
    end else begin
      entry.cdw10 = slba[31:0];
      entry.cdw11 = slba[63:32];
      entry.cdw12 = {1'b0, fua, 14'd0, nlb[15:0]};
    end
    return entry;
  endfunction

  function string describe();
    return $sformatf(
        "cmd#%0d sq%0d cid %0d opc %02h ns %0d slba %0d nlb %0d%s",
        serial,
        sqid,
        cid,
        opcode,
        nsid,
        slba,
        nlb,
        is_sgl() ? $sformatf(
            " psdt %0d sgl1 %032h %s", psdt, sgl1, sgl_summary
        ) : ""
    );
  endfunction
endclass
