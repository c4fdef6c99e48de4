// Unit testbench of cbg_sgl_walk
module tb_sgl_walk;
  import cbg_pkg::*;
  import cbg_sgl_pkg::*;

  function automatic cbg_cfg_t unit_config();
    cbg_cfg_t c;
    c = CbgCfgFull;
    c.Sgl = 1;
    return c;
  endfunction

  localparam cbg_cfg_t Cfg = unit_config();
  localparam int unsigned Ns = Cfg.NumNs;
  localparam int unsigned Watchdog = 2000000;
  localparam longint unsigned RegionBits = 40;
  localparam int unsigned ChunkBytes = 4096;

  typedef enum int {
    ErrType,
    ErrBucket,
    ErrGranularity,
    ErrSegmentShape,
    ErrSegmentNotLast,
    ErrSegmentInLast,
    ErrShort,
    ErrAxi,
    ErrKinds
  } error_kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic start_valid;
  logic start_ready;
  sgl_walk_start_t start;
  logic [Ns-1:0] entry_avail;
  logic entry_rd_en;
  ns_t entry_rd_ns;
  sgl_walk_entry_t entry_rd_data;
  logic entry_pop;
  ns_t entry_pop_ns;
  logic prefetch_valid;
  logic prefetch_ready;
  sgl_prefetch_t prefetch;
  logic [Ns-1:0] prefetch_ok;
  logic ar_valid;
  logic ar_ready;
  haxi_ar_t ar;
  logic r_valid;
  haxi_r_t r;
  logic idle;

  cbg_sgl_walk #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_ready   (start_ready),
      .start         (start),
      .entry_avail   (entry_avail),
      .entry_rd_en   (entry_rd_en),
      .entry_rd_ns   (entry_rd_ns),
      .entry_rd_data (entry_rd_data),
      .entry_pop     (entry_pop),
      .entry_pop_ns  (entry_pop_ns),
      .prefetch_valid(prefetch_valid),
      .prefetch_ready(prefetch_ready),
      .prefetch      (prefetch),
      .prefetch_ok   (prefetch_ok),
      .ar_valid      (ar_valid),
      .ar_ready      (ar_ready),
      .ar            (ar),
      .r_valid       (r_valid),
      .r             (r),
      .idle          (idle)
  );

  // One walk: its start, its list in host memory and what the walker must give
  class Walk;
    int unsigned ns;
    sgl_walk_start_t start;
    byte unsigned image[longint unsigned];
    bit error_beat[longint unsigned];
    longint unsigned seg_base[$];
    longint unsigned seg_bytes[$];
    sgl_walk_entry_t expected[$];
    int unsigned taken;
    int unsigned cursors;
    status_t end_status;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    int kind;
    // Prefetch bookkeeping: list written to host memory, prefetch taken,
    // list held in one beat, reads in flight and reads made while walking
    bit launched;
    bit prefetched;
    bit one_beat;
    int unsigned latency;
    int unsigned reads_out;
    int unsigned reads_during;
    longint unsigned last_return;
  endclass

  string test_name;
  int unsigned seed;
  int errors;
  longint unsigned cycle;

  // Host memory, bytes as the host wrote them, and beats that answer with an error
  byte unsigned mem[longint unsigned];
  bit error_beats[Ns][longint unsigned];

  // Host read channel behaviour
  int unsigned ar_ready_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int slow_ns;
  int unsigned slow_latency;
  bit slow_set[Ns];
  longint unsigned slow_first_return;
  int unsigned slow_reads;

  // Walks waiting, started and finished per namespace, and walks that left
  // their queue without a walk
  Walk pending[Ns][$];
  Walk current[Ns];
  Walk finished[$];
  Walk abandoned[$];
  Walk driving;
  bit hold_start[Ns];

  // Queue slots of the walks: window and tag given at creation
  int unsigned walk_seq[Ns];
  int unsigned next_tag;
  longint unsigned list_offset;
  bit spread_lists;

  // Prefetch offers
  bit prefetch_on;
  bit second_offer;
  Walk offered;
  int unsigned prefetch_offers;
  int unsigned prefetch_taken;

  // Cursor queue reader
  int unsigned pop_gap_max;
  int unsigned read_percent;
  longint unsigned ns_block_until[Ns];

  // Reads in flight
  typedef struct {
    haxi_id_t        id;
    longint unsigned addr;
    longint unsigned due;
    int unsigned     ns;
  } host_read_t;
  host_read_t host_reads[$];
  Walk read_owner[$];
  int unsigned outstanding[Ns];
  longint unsigned reads_total;
  longint unsigned slow_issue[haxi_id_t];
  longint unsigned slow_issued[$];
  longint unsigned slow_returned[$];
  bit early_mode;

  // Region of a namespace's lists
  function automatic longint unsigned region(int unsigned ns);
    return (longint'(ns) + 1) << RegionBits;
  endfunction

  function automatic int unsigned region_ns(longint unsigned addr);
    return int'(addr >> RegionBits) - 1;
  endfunction

  function automatic sgl_desc_t make_desc(logic [3:0] sgl_type, longint unsigned addr,
                                          longint unsigned length);
    sgl_desc_t desc;
    desc.sgl_type = sgl_type;
    desc.subtype = SglSubAddress;
    desc.reserved = 24'($urandom);
    desc.length = 32'(length);
    desc.addr = addr;
    return desc;
  endfunction

  function automatic void put_desc(Walk walk, longint unsigned addr, sgl_desc_t desc);
    for (int b = 0; b < 16; b++) walk.image[addr+longint'(b)] = desc[8*b+:8];
  endfunction

  function automatic byte unsigned mem_rd(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic sgl_desc_t read_desc(longint unsigned addr);
    sgl_desc_t desc;
    for (int b = 0; b < 16; b++) desc[8*b+:8] = mem_rd(addr + longint'(b));
    return desc;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference walk, from the descriptor rules
  // ---------------------------------------------------------------------------

  function automatic void reference_walk(Walk walk);
    longint unsigned bound;
    longint unsigned xfer;
    longint unsigned position;
    longint unsigned boundary;
    longint unsigned next;
    longint unsigned left;
    bit last_segment;
    bit from_sgl1;
    status_t status;
    sgl_desc_t desc;
    sgl_walk_entry_t entry;

    xfer = longint'(walk.start.xfer_bytes);
    bound = xfer / 2 + 16;
    position = 0;
    boundary = longint'(walk.start.first_len);
    from_sgl1 = 1;
    next = 0;
    left = 0;
    last_segment = 0;
    status = StsSuccess;
    walk.taken = 0;
    walk.expected.delete();

    forever begin
      longint unsigned desc_next;
      longint unsigned desc_left;
      bit is_data;
      bit is_segment;
      if (from_sgl1) begin
        desc = walk.start.sgl1;
        desc_next = 0;
        desc_left = 0;
      end else begin
        if (left == 0) begin
          status = StsDataSglLength;
          break;
        end
        if (longint'(walk.taken) == bound) begin
          status = StsInvalidSglCount;
          break;
        end
        walk.taken++;
        if (error_beats[walk.ns].exists(
                next >> 6
            ) || error_beats[walk.ns].exists(
                (next + 15) >> 6
            )) begin
          status = StsDataTransferError;
          break;
        end
        desc = read_desc(next);
        next += 16;
        left--;
        desc_next = next;
        desc_left = left;
      end

      is_data = desc.sgl_type inside {SglDataBlock, SglBitBucket};
      is_segment = desc.sgl_type inside {SglSegment, SglLastSegment};
      if (desc.subtype != SglSubAddress || !(is_data || is_segment)) begin
        status = StsSglTypeInvalid;
        break;
      end
      if (desc.sgl_type == SglBitBucket && walk.start.no_bucket) begin
        status = StsSglTypeInvalid;
        break;
      end
      if (is_data && (desc.length % 4 != 0 ||
                      (desc.sgl_type == SglDataBlock && desc.addr % 4 != 0))) begin
        status = StsSglGranularity;
        break;
      end

      if (is_segment) begin
        if (desc.addr % 8 != 0 || desc.length == 0 || desc.length % 16 != 0) begin
          status = StsInvalidSglSegment;
          break;
        end
        if (!from_sgl1 && (desc_left != 0 || last_segment)) begin
          status = StsInvalidSglSegment;
          break;
        end
        next = desc.addr;
        left = longint'(desc.length) / 16;
        last_segment = desc.sgl_type == SglLastSegment;
        from_sgl1 = 0;
        continue;
      end

      // Task boundaries in this descriptor's bytes
      while (boundary < position + longint'(desc.length) && boundary < xfer) begin
        entry = '0;
        entry.cursor.desc = desc;
        entry.cursor.offset = 32'(boundary - position);
        entry.cursor.next = from_sgl1 ? '0 : desc_next;
        entry.cursor.seg_left = from_sgl1 ? '0 : SegLeftW'(desc_left);
        entry.cursor.seg_last = from_sgl1 ? 1'b1 : last_segment;
        walk.expected.push_back(entry);
        boundary += longint'(ChunkBytes);
      end
      position += longint'(desc.length);
      if (position >= xfer) break;
      if (from_sgl1) begin
        from_sgl1 = 0;
        left = 0;
      end
    end

    walk.cursors = walk.expected.size();
    walk.end_status = status;
    entry = '0;
    entry.walk_end = 1'b1;
    entry.status = status;
    walk.expected.push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // List generation
  // ---------------------------------------------------------------------------

  // Data Block or Bit Bucket of a random length in one of a few size classes
  function automatic sgl_desc_t random_data(bit allow_bucket, int unsigned size_class);
    longint unsigned length;
    logic [3:0] sgl_type;
    longint unsigned addr;
    case (size_class)
      0: length = 4 * $urandom_range(1, 16);
      1: length = 4 * $urandom_range(1, 256);
      2: length = 4 * $urandom_range(1, 2048);
      default: length = 4 * $urandom_range(1, 8192);
    endcase
    if ($urandom_range(0, 11) == 0) length = 0;
    sgl_type = (allow_bucket && $urandom_range(0, 4) == 0) ? SglBitBucket : SglDataBlock;
    addr = {$urandom, $urandom};
    // A Bit Bucket's address is not checked
    if (sgl_type == SglDataBlock) addr[1:0] = 2'b00;
    return make_desc(sgl_type, addr, length);
  endfunction

  // Data descriptors in list order, covering at least xfer bytes (or short)
  function automatic void random_data_list(ref sgl_desc_t data[$], input longint unsigned xfer,
                                           input bit allow_bucket, input int unsigned size_class,
                                           input bit short);
    longint unsigned covered;
    covered = 0;
    data.delete();
    while (covered < xfer) begin
      sgl_desc_t desc;
      desc = random_data(allow_bucket, (size_class > 3) ? $urandom_range(0, 3) : size_class);
      if (short && covered + longint'(desc.length) >= xfer) begin
        if (covered == 0) continue;
        break;
      end
      data.push_back(desc);
      covered += longint'(desc.length);
    end
  endfunction

  // Packs data descriptors into segments of up to seg_max descriptors at 8- or
  // 16-byte aligned places and links them. With last_form the last segment is
  // reached by a Last Segment descriptor, else the list ends at the last
  // descriptor of a plain segment. Returns the address of every descriptor in
  // list order (pointers included) and which are pointers.
  function automatic void build_list(Walk walk, sgl_desc_t data[$], int unsigned seg_max,
                                     bit fixed_size, bit last_form, bit sgl1_data_ok,
                                     ref longint unsigned addrs[$], ref bit pointer[$],
                                     ref int unsigned segment_of[$]);
    int unsigned counts[$];
    longint unsigned bases[$];
    longint unsigned addr;
    int unsigned index;

    addrs.delete();
    pointer.delete();
    segment_of.delete();
    walk.seg_base.delete();
    walk.seg_bytes.delete();
    if (data.size() == 1 && sgl1_data_ok && longint'(data[0].length) >= longint'(walk.start.xfer_bytes)
        && $urandom_range(
            0, 1
        ) == 0) begin
      walk.start.sgl1 = data[0];
      return;
    end

    index = 0;
    while (index < data.size()) begin
      int unsigned count;
      count = fixed_size ? seg_max : $urandom_range(1, seg_max);
      if (index + count > data.size()) count = data.size() - index;
      counts.push_back(count);
      index += count;
    end

    addr = region(walk.ns) + list_place() + 64 * longint'($urandom_range(0, 1023)) +
        8 * longint'($urandom_range(0, 7));
    foreach (counts[segment]) begin
      int unsigned descs;
      descs = counts[segment] + ((segment + 1 < counts.size()) ? 1 : 0);
      bases.push_back(addr);
      walk.seg_base.push_back(addr);
      walk.seg_bytes.push_back(16 * longint'(descs));
      addr += 16 * longint'(descs) + 8 * longint'($urandom_range(0, 20));
    end

    index = 0;
    foreach (counts[segment]) begin
      longint unsigned place;
      place = bases[segment];
      for (int k = 0; k < int'(counts[segment]); k++) begin
        put_desc(walk, place, data[index]);
        addrs.push_back(place);
        pointer.push_back(0);
        segment_of.push_back(segment);
        place += 16;
        index++;
      end
      if (segment + 1 < counts.size()) begin
        int unsigned following;
        following = counts[segment+1] + ((segment + 2 < counts.size()) ? 1 : 0);
        put_desc(walk, place, make_desc(
                 (segment + 2 == counts.size() && last_form) ? SglLastSegment : SglSegment,
                 bases[segment+1],
                 16 * longint'(following)
                 ));
        addrs.push_back(place);
        pointer.push_back(1);
        segment_of.push_back(segment);
      end
    end

    walk.start.sgl1 = make_desc(
        (counts.size() == 1 && last_form) ? SglLastSegment : SglSegment,
        bases[0],
        16 * (longint'(counts[0]) + ((counts.size() > 1) ? 1 : 0))
    );
  endfunction

  // With spread_lists every list gets a region of its own, so lists of walks
  // that are prefetched while another walk runs never overlap
  function automatic longint unsigned list_place();
    if (!spread_lists) return 0;
    list_offset += 64'h100_0000;
    return list_offset;
  endfunction

  // Window and tag of the next walk of a namespace, as the splitter gives
  // them from the command's queue slot
  function automatic void assign_slot(Walk walk);
    walk.start.frame = sgl_frame_t'(walk_seq[walk.ns]);
    walk.start.tag   = slot_t'(next_tag);
    walk_seq[walk.ns]++;
    next_tag++;
  endfunction

  function automatic Walk new_walk(int unsigned ns, longint unsigned max_chunks);
    Walk walk;
    longint unsigned chunks;
    walk = new();
    walk.ns = ns;
    walk.kind = -1;
    walk.start = '0;
    walk.start.ns = ns_t'(ns);
    if (prefetch_on) assign_slot(walk);
    walk.start.first_len = 13'(512 * $urandom_range(1, 8));
    chunks = longint'($urandom_range(1, int'(max_chunks)));
    walk.start.xfer_bytes =
        32'(longint'(walk.start.first_len) + 512 * longint'($urandom_range(1, int'(8 * chunks))));
    walk.start.no_bucket = 1'($urandom_range(0, 1));
    return walk;
  endfunction

  // Random list of any shape. Extra descriptors past the transfer, some of them
  // invalid, must never be read as part of the walk.
  function automatic Walk random_walk(int unsigned ns);
    Walk walk;
    sgl_desc_t data[$];
    longint unsigned addrs[$];
    bit pointer[$];
    int unsigned segment_of[$];
    int unsigned size_class;
    size_class = $urandom_range(0, 4);
    walk = new_walk(ns, (size_class == 0) ? 1 : (size_class == 1) ? 4 : 16);
    random_data_list(data, longint'(walk.start.xfer_bytes), !walk.start.no_bucket, size_class, 0);
    if ($urandom_range(0, 2) == 0) begin
      data.push_back(random_data(!walk.start.no_bucket, 1));
      data.push_back(make_desc(4'hF, 0, 16));
    end
    build_list(walk, data, ($urandom_range(0, 1) == 1) ? 3 : 40, 0, 1'($urandom_range(0, 1)), 1,
               addrs, pointer, segment_of);
    return walk;
  endfunction

  // List with one fault of the given kind on a descriptor the walk needs
  function automatic Walk error_walk(int unsigned ns, int kind);
    Walk walk;
    sgl_desc_t data[$];
    longint unsigned addrs[$];
    bit pointer[$];
    int unsigned segment_of[$];
    int unsigned victim;
    int unsigned data_count;
    sgl_desc_t desc;
    bit last_form;

    walk = new_walk(ns, 6);
    walk.kind = kind;
    if (kind == ErrBucket) walk.start.no_bucket = 1'b1;
    random_data_list(data, longint'(walk.start.xfer_bytes), !walk.start.no_bucket, $urandom_range(
                     1, 2), kind == ErrShort);
    while (data.size() < 4) data.push_front(make_desc(SglDataBlock, 64'h1000, 0));
    data_count = data.size();
    last_form = (kind == ErrSegmentInLast) ? 1'b1 : 1'($urandom_range(0, 1));
    victim = $urandom_range(0, data_count - 1);

    case (kind)
      ErrType: begin
        if ($urandom_range(0, 1) == 0) data[victim].sgl_type = 4'($urandom_range(4, 15));
        else data[victim].subtype = 4'($urandom_range(1, 15));
      end
      ErrBucket: data[victim].sgl_type = SglBitBucket;
      ErrGranularity: begin
        data[victim].sgl_type = SglDataBlock;
        if ($urandom_range(0, 1) == 0) data[victim].addr[1:0] = 2'($urandom_range(1, 3));
        else data[victim].length = (data[victim].length & ~32'd3) + 32'($urandom_range(1, 3));
      end
      default:   ;
    endcase

    build_list(walk, data, (kind == ErrSegmentShape) ? 2 : $urandom_range(2, 6), 0, last_form, 0,
               addrs, pointer, segment_of);

    case (kind)
      ErrSegmentShape: begin
        // A pointer of the list with a bad address or length
        int unsigned pointers[$];
        foreach (pointer[i]) if (pointer[i]) pointers.push_back(i);
        victim = pointers[$urandom_range(0, pointers.size()-1)];
        desc   = read_image(walk, addrs[victim]);
        case ($urandom_range(
            0, 2
        ))
          0: desc.addr[2:0] = 3'(4 * $urandom_range(0, 1) + $urandom_range(1, 3));
          1: desc.length = 0;
          default: desc.length = desc.length + 32'(4 * $urandom_range(1, 3));
        endcase
        put_desc(walk, addrs[victim], desc);
      end
      ErrSegmentNotLast: begin
        // A Segment descriptor in place of a Data Block that is not the last
        // of its segment
        int unsigned places[$];
        foreach (pointer[i])
        if (!pointer[i] && i + 1 < addrs.size() && segment_of[i+1] == segment_of[i])
          places.push_back(i);
        if (places.size() == 0) return error_walk(ns, kind);
        victim = places[$urandom_range(0, places.size()-1)];
        put_desc(walk, addrs[victim], make_desc(
                 ($urandom_range(0, 1) == 1) ? SglSegment : SglLastSegment, region(ns), 32));
      end
      ErrSegmentInLast: begin
        // A Segment or Last Segment descriptor inside the last segment
        int unsigned places[$];
        int unsigned last;
        last = segment_of[segment_of.size()-1];
        foreach (pointer[i]) if (segment_of[i] == last) places.push_back(i);
        victim = places[$urandom_range(0, places.size()-1)];
        put_desc(walk, addrs[victim], make_desc(
                 ($urandom_range(0, 1) == 1) ? SglSegment : SglLastSegment, region(ns), 32));
      end
      ErrAxi: begin
        victim = $urandom_range(0, addrs.size() - 1);
        walk.error_beat[(addrs[victim]+8*$urandom_range(0, 1))>>6] = 1;
      end
      default: ;
    endcase
    return walk;
  endfunction

  function automatic sgl_desc_t read_image(Walk walk, longint unsigned addr);
    sgl_desc_t desc;
    for (int b = 0; b < 16; b++) desc[8*b+:8] = walk.image[addr+longint'(b)];
    return desc;
  endfunction

  // Segment at base holding a zero-length Data Block and a Segment back to
  // itself, reached after a few real Data Blocks
  function automatic Walk loop_walk(int unsigned ns);
    Walk walk;
    longint unsigned base;
    longint unsigned loop;
    int unsigned leading;
    walk = new_walk(ns, 3);
    walk.start.xfer_bytes =
        32'(longint'(walk.start.first_len) + 512 * longint'($urandom_range(4, 24)));
    base = region(ns) + 8 * longint'($urandom_range(0, 64));
    leading = $urandom_range(0, 3);
    for (int k = 0; k < int'(leading); k++)
    put_desc(walk, base + 16 * longint'(k), make_desc(SglDataBlock, 64'h2000, 512));
    loop = base + 16 * (longint'(leading) + 1) + 8 * longint'($urandom_range(0, 9));
    put_desc(walk, base + 16 * longint'(leading), make_desc(SglSegment, loop, 32));
    put_desc(walk, loop, make_desc(SglDataBlock, 64'h3000, 0));
    put_desc(walk, loop + 16, make_desc(SglSegment, loop, 32));
    walk.seg_base.push_back(base);
    walk.seg_bytes.push_back(16 * (longint'(leading) + 1));
    walk.seg_base.push_back(loop);
    walk.seg_bytes.push_back(32);
    walk.start.sgl1 = make_desc(SglSegment, base, 16 * (longint'(leading) + 1));
    return walk;
  endfunction

  // Long chain of zero-length blocks in segments of a fixed size, then one
  // block with the bytes, taking exactly bound + slack descriptors
  function automatic Walk empty_walk(int unsigned ns, int slack);
    Walk walk;
    sgl_desc_t data[$];
    longint unsigned addrs[$];
    bit pointer[$];
    int unsigned segment_of[$];
    int unsigned target;
    int unsigned blocks;
    int unsigned seg_size;
    walk = new_walk(ns, 2);
    target = int'(longint'(walk.start.xfer_bytes) / 2 + 16) + slack;
    // Blocks plus one pointer per segment after the first
    blocks = 0;
    seg_size = $urandom_range(8, 200);
    forever begin
      for (blocks = 1; blocks + (blocks + seg_size - 1) / seg_size - 1 < target; blocks++);
      if (blocks + (blocks + seg_size - 1) / seg_size - 1 == target) break;
      seg_size++;
    end
    for (int k = 0; k + 1 < int'(blocks); k++) data.push_back(make_desc(SglDataBlock, 64'h5000, 0));
    data.push_back(make_desc(SglDataBlock, 64'h4000, longint'(walk.start.xfer_bytes)));
    build_list(walk, data, seg_size, 1, 1'($urandom_range(0, 1)), 0, addrs, pointer, segment_of);
    return walk;
  endfunction

  // SGL1 a Last Segment whose descriptors all lie in one beat. With a parity
  // of 0 or 1, bit 6 of the list address is set to it.
  function automatic Walk one_beat_walk(int unsigned ns, int parity = -1);
    Walk walk;
    longint unsigned base;
    longint unsigned left;
    int unsigned place;
    int unsigned count;
    walk = new_walk(ns, 8);
    walk.one_beat = 1;
    place = $urandom_range(0, 3);
    count = $urandom_range(1, 4 - place);
    base = region(ns) + list_place() + 64 * longint'($urandom_range(0, 1023)) +
        16 * longint'(place);
    if (parity >= 0) base[6] = 1'(parity);
    left = longint'(walk.start.xfer_bytes);
    for (int k = 0; k < int'(count); k++) begin
      longint unsigned length;
      longint unsigned addr;
      if (k + 1 == int'(count)) length = left + 4 * longint'($urandom_range(0, 16));
      else length = 4 * longint'($urandom_range(1, int'(left / 8) + 1));
      if (length >= left && k + 1 < int'(count)) length = 4;
      left = (length >= left) ? 0 : left - length;
      addr = {$urandom, $urandom};
      addr[1:0] = 2'b00;
      put_desc(walk, base + 16 * longint'(k), make_desc(SglDataBlock, addr, length));
    end
    walk.seg_base.push_back(base);
    walk.seg_bytes.push_back(16 * longint'(count));
    walk.start.sgl1 = make_desc(SglLastSegment, base, 16 * longint'(count));
    return walk;
  endfunction

  // ---------------------------------------------------------------------------
  // Host memory model: random latency, completion in any order across IDs
  // ---------------------------------------------------------------------------

  function automatic bit in_segment(Walk walk, longint unsigned addr);
    foreach (walk.seg_base[i]) begin
      if (addr < walk.seg_base[i] + walk.seg_bytes[i] && walk.seg_base[i] < addr + 64) return 1;
    end
    return 0;
  endfunction

  // Walk whose list holds a list read: the running walk or a queued or
  // abandoned one whose list is in host memory
  function automatic Walk find_owner(int unsigned ns, longint unsigned addr);
    if (ns >= Ns) return null;
    if (current[ns] != null && in_segment(current[ns], addr)) return current[ns];
    if (driving != null && driving.ns == ns && driving.launched && in_segment(driving, addr))
      return driving;
    foreach (pending[ns][i])
    if (pending[ns][i].launched && in_segment(pending[ns][i], addr)) return pending[ns][i];
    foreach (abandoned[i])
    if (abandoned[i].ns == ns && in_segment(abandoned[i], addr)) return abandoned[i];
    return null;
  endfunction

  // Reads of a slow namespace, and in early_mode every beat but the first of
  // the walk's first segment, take slow_latency cycles. A walk may have a
  // latency of its own.
  function automatic int unsigned read_latency(int unsigned ns, longint unsigned addr, Walk owner);
    if (owner != null && owner.latency != 0) return owner.latency;
    if (int'(ns) == slow_ns || (ns < Ns && slow_set[ns])) return slow_latency;
    if (early_mode && ns < Ns && current[ns] != null && current[ns].seg_base.size() != 0 &&
        (addr >> 6) != (current[ns].seg_base[0] >> 6))
      return slow_latency;
    return $urandom_range(latency_min, latency_max);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      r        <= '0;
      host_reads.delete();
      read_owner.delete();
      for (int ns = 0; ns < int'(Ns); ns++) outstanding[ns] = 0;
    end else begin
      // End entries only after every read of the walk returned
      if (u_dut.push_valid && u_dut.push_entry.walk_end) begin
        int unsigned ns;
        Walk walk;
        ns   = int'(u_dut.step_ns);
        walk = current[ns];
        if (walk != null && (walk.reads_out != 0 || (ar_valid && find_owner(
                ns, ar.addr
            ) == walk))) begin
          $error("%0d: end entry of namespace %0d pushed with %0d list reads out", cycle, ns,
                 walk.reads_out);
          errors++;
        end
      end

      // List reads of the running walk itself, as opposed to prefetches
      if (u_dut.u_fetch.walk_load) begin
        Walk walk;
        walk = current[int'(u_dut.u_fetch.fetch_ns)];
        if (walk != null) walk.reads_during++;
      end

      // A read of a walk that left its queue keeps the walker busy
      foreach (abandoned[i]) begin
        if (abandoned[i].reads_out != 0 && idle) begin
          $error("%0d: idle high with a list read of an abandoned walk out", cycle);
          errors++;
        end
      end

      // Returned beat
      if (r_valid) begin
        int unsigned ns;
        ns = region_ns(host_reads[0].addr);
        outstanding[ns]--;
        if (read_owner[0] != null) begin
          read_owner[0].reads_out--;
          read_owner[0].last_return = cycle;
        end
        read_owner.delete(0);
        if (int'(ns) == slow_ns) begin
          slow_issued.push_back(slow_issue[host_reads[0].id]);
          slow_returned.push_back(cycle);
        end
        if (ns < Ns && slow_set[ns] && slow_first_return == 0) slow_first_return = cycle;
        host_reads.delete(0);
      end

      // New read
      if (ar_valid && ar_ready) begin
        host_read_t  read;
        int unsigned ns;
        Walk         owner;
        ns = region_ns(ar.addr);
        owner = find_owner(ns, ar.addr);
        read.id = ar.id;
        read.addr = ar.addr;
        read.ns = ns;
        read.due = cycle + longint'(read_latency(ns, ar.addr, owner));
        if (ns < Ns && outstanding[ns] == 1 && host_reads.size() > int'(SglWalkIds) - 4) begin
          $error("second list read of namespace %0d with only %0d IDs free", ns,
                 int'(SglWalkIds) - host_reads.size());
          errors++;
        end
        if (ar.id < SglWalkFirstId || ar.id >= SglWalkFirstId + 8'(SglWalkIds)) begin
          $error("list read on ID %0d", ar.id);
          errors++;
        end
        foreach (host_reads[i]) begin
          if (host_reads[i].id == ar.id) begin
            $error("list read on ID %0d, which has a read in flight", ar.id);
            errors++;
          end
        end
        if (ar.len != 0 || ar.addr[5:0] != 0) begin
          $error("list read of %0d beats at %h", ar.len + 1, ar.addr);
          errors++;
        end
        if (owner == null) begin
          $error("list read at %h outside the segments of every walk of namespace %0d", ar.addr,
                 ns);
          errors++;
        end else begin
          owner.reads_out++;
        end
        outstanding[ns]++;
        if (outstanding[ns] > 2) begin
          $error("namespace %0d has %0d list reads out", ns, outstanding[ns]);
          errors++;
        end
        if (int'(ns) == slow_ns) slow_issue[ar.id] = cycle;
        if (ns < Ns && slow_set[ns]) slow_reads++;
        host_reads.push_back(read);
        read_owner.push_back(owner);
        reads_total++;
      end

      // Answer one due read, picked at random, in slot 0 of the list
      r_valid <= 1'b0;
      begin
        int due[$];
        due.delete();
        foreach (host_reads[i]) if (host_reads[i].due <= cycle) due.push_back(i);
        if (due.size() != 0) begin
          int pick;
          host_read_t read;
          haxi_r_t beat;
          pick = due[$urandom_range(0, due.size()-1)];
          read = host_reads[pick];
          host_reads.delete(pick);
          host_reads.push_front(read);
          begin
            Walk owner;
            owner = read_owner[pick];
            read_owner.delete(pick);
            read_owner.push_front(owner);
          end
          beat = '0;
          beat.id = read.id;
          beat.last = 1'b1;
          for (int b = 0; b < 64; b++) beat.data[8*b+:8] = mem_rd(read.addr + longint'(b));
          beat.resp = error_beats[read.ns].exists(read.addr >> 6) ? 2'b10 : 2'b00;
          r_valid <= 1'b1;
          r <= beat;
        end
      end
      ar_ready <= $urandom_range(1, 100) <= ar_ready_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Start driver and cursor queue reader
  // ---------------------------------------------------------------------------

  // Writes the walk's list into host memory and works out what it must give
  function automatic void launch(Walk walk);
    walk.launched = 1;
    foreach (walk.image[addr]) mem[addr] = walk.image[addr];
    error_beats[walk.ns].delete();
    foreach (walk.error_beat[beat]) error_beats[walk.ns][beat] = 1;
    reference_walk(walk);
  endfunction

  bit driver_on;
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      start_valid <= 1'b0;
    end else begin
      if (start_valid && start_ready) begin
        current[driving.ns] = driving;
        driving.start_cycle = cycle;
        driving = null;
        start_valid <= 1'b0;
      end
      if (driving == null && driver_on) begin
        int candidates[$];
        candidates.delete();
        for (int ns = 0; ns < int'(Ns); ns++)
        if (pending[ns].size() != 0 && current[ns] == null && !hold_start[ns])
          candidates.push_back(ns);
        if (candidates.size() != 0 && $urandom_range(0, 2) != 0) begin
          driving = pending[candidates[$urandom_range(0, candidates.size()-1)]].pop_front();
          if (!driving.launched) launch(driving);
          start_valid <= 1'b1;
          start <= driving.start;
        end
      end
    end
  end

  bit reading;
  int unsigned reading_ns;
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_rd_en <= 1'b0;
      entry_rd_ns <= '0;
      entry_pop <= 1'b0;
      entry_pop_ns <= '0;
      reading = 0;
      for (int ns = 0; ns < int'(Ns); ns++) ns_block_until[ns] = 0;
    end else begin
      entry_pop <= 1'b0;
      // Entry read in the cycle before
      if (entry_pop) begin
        Walk walk;
        sgl_walk_entry_t expected;
        walk = current[entry_pop_ns];
        if (walk == null || walk.expected.size() == 0) begin
          $error("%0d: entry of namespace %0d with no walk", cycle, entry_pop_ns);
          errors++;
        end else begin
          expected = walk.expected.pop_front();
          if (entry_rd_data !== expected) begin
            $error(
                "%0d: namespace %0d entry %0d: got end %0d status %h desc %h offset %0d next %h left %0d last %0d, expected end %0d status %h desc %h offset %0d next %h left %0d last %0d",
                cycle, entry_pop_ns, walk.cursors + 1 - walk.expected.size() - 1,
                entry_rd_data.walk_end, entry_rd_data.status, entry_rd_data.cursor.desc,
                entry_rd_data.cursor.offset, entry_rd_data.cursor.next,
                entry_rd_data.cursor.seg_left, entry_rd_data.cursor.seg_last, expected.walk_end,
                expected.status, expected.cursor.desc, expected.cursor.offset,
                expected.cursor.next, expected.cursor.seg_left, expected.cursor.seg_last);
            errors++;
          end
          if (expected.walk_end) begin
            walk.end_cycle = cycle;
            finished.push_back(walk);
            current[entry_pop_ns] = null;
          end
        end
      end
      if (reading) begin
        entry_pop <= 1'b1;
        entry_pop_ns <= ns_t'(reading_ns);
        ns_block_until[reading_ns] = cycle + 2 + longint'($urandom_range(0, pop_gap_max));
        reading = 0;
      end
      entry_rd_en <= 1'b0;
      if ($urandom_range(1, 100) <= read_percent) begin
        int candidates[$];
        candidates.delete();
        for (int ns = 0; ns < int'(Ns); ns++)
        if (entry_avail[ns] && ns_block_until[ns] < cycle) candidates.push_back(ns);
        if (candidates.size() != 0) begin
          reading_ns = candidates[$urandom_range(0, candidates.size()-1)];
          reading = 1;
          entry_rd_en <= 1'b1;
          entry_rd_ns <= ns_t'(reading_ns);
        end
      end
    end
  end

  // Prefetch offers for walks at queue positions 1 to 3, one at a time as the
  // splitter makes them, each dropped if the walker does not take it
  function automatic bit list_sgl1(sgl_desc_t desc);
    return desc.subtype == SglSubAddress && desc.sgl_type inside {SglSegment, SglLastSegment} &&
        desc.addr[2:0] == 3'd0 && desc.length != 0 && desc.length[3:0] == 4'd0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      prefetch_valid <= 1'b0;
      offered = null;
    end else begin
      second_offer = 0;
      if (prefetch_valid && prefetch_ready) begin
        offered.prefetched = 1;
        prefetch_taken++;
        if (!prefetch_ok[prefetch.ns]) begin
          $error("prefetch taken for namespace %0d without prefetch_ok", prefetch.ns);
          errors++;
        end
        // The beat after the first, where the first segment reaches into it,
        // is offered once right after
        if (prefetch.addr[5:0] == 0 && prefetch.addr == {offered.start.sgl1.addr[63:6], 6'd0} &&
            longint'(offered.start.sgl1.addr[5:0]) + longint'(offered.start.sgl1.length) > 64) begin
          second_offer = 1;
          prefetch.addr <= prefetch.addr + 64;
        end
      end
      prefetch_valid <= second_offer;
      if (prefetch_on && !prefetch_valid && !second_offer && $urandom_range(0, 1) == 0) begin
        Walk candidates[$];
        candidates.delete();
        for (int ns = 0; ns < int'(Ns); ns++) begin
          int first;
          first = (current[ns] != null || (driving != null && driving.ns == ns)) ? 0 : 1;
          for (
              int position = first;
              position < first + 3 && position < pending[ns].size();
              position++
          ) begin
            if (!pending[ns][position].prefetched && list_sgl1(
                    pending[ns][position].start.sgl1
                )) begin
              candidates.push_back(pending[ns][position]);
              break;
            end
          end
        end
        if (candidates.size() != 0) begin
          offered = candidates[$urandom_range(0, candidates.size()-1)];
          if (!offered.launched) launch(offered);
          prefetch_valid <= 1'b1;
          prefetch.ns <= ns_t'(offered.ns);
          prefetch.frame <= offered.start.frame;
          prefetch.tag <= offered.start.tag;
          prefetch.addr <= {offered.start.sgl1.addr[63:6], 6'd0};
          prefetch_offers++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  function automatic bit all_done();
    if (driving != null) return 0;
    for (int ns = 0; ns < int'(Ns); ns++)
    if (pending[ns].size() != 0 || current[ns] != null) return 0;
    return 1;
  endfunction

  task automatic run_walks();
    driver_on = 1;
    while (!all_done()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!idle) begin
      $error("idle low after every walk ended");
      errors++;
    end
    if (entry_avail != '0) begin
      $error("cursor entries left after every walk ended");
      errors++;
    end
  endtask

  task automatic default_host();
    ar_ready_percent = 70;
    latency_min = 1;
    latency_max = 40;
    slow_ns = -1;
    slow_latency = 0;
    pop_gap_max = 6;
    read_percent = 70;
  endtask

  function automatic int count_status(status_t status);
    int count;
    count = 0;
    foreach (finished[i]) if (finished[i].end_status == status) count++;
    return count;
  endfunction

  task automatic test_shapes();
    for (int k = 0; k < 400; k++) begin
      int unsigned ns;
      ns = $urandom_range(0, 7);
      pending[ns].push_back(random_walk(ns));
    end
    // Fixed corner: SGL1 as one Data Block, and a list of 4-byte blocks
    // straddling beats in segments of one to three
    begin
      Walk walk;
      walk = new_walk(9, 4);
      walk.start.sgl1 = make_desc(SglDataBlock, 64'h10_0004, longint'(walk.start.xfer_bytes));
      pending[9].push_back(walk);
    end
    run_walks();
    if (count_status(StsSuccess) < 300) begin
      $error("only %0d of %0d walks succeeded", count_status(StsSuccess), finished.size());
      errors++;
    end
  endtask

  task automatic test_errors();
    int hits[ErrKinds];
    int walks[ErrKinds];
    status_t wanted[ErrKinds];
    wanted[ErrType] = StsSglTypeInvalid;
    wanted[ErrBucket] = StsSglTypeInvalid;
    wanted[ErrGranularity] = StsSglGranularity;
    wanted[ErrSegmentShape] = StsInvalidSglSegment;
    wanted[ErrSegmentNotLast] = StsInvalidSglSegment;
    wanted[ErrSegmentInLast] = StsInvalidSglSegment;
    wanted[ErrShort] = StsDataSglLength;
    wanted[ErrAxi] = StsDataTransferError;
    for (int k = 0; k < 320; k++) begin
      int unsigned ns;
      ns = $urandom_range(0, 11);
      pending[ns].push_back(error_walk(ns, k % int'(ErrKinds)));
    end
    // SGL1 a Data Block shorter than the transfer (fetch refuses these, the
    // walk must still end them)
    for (int k = 0; k < 8; k++) begin
      Walk walk;
      walk = new_walk(12, 4);
      walk.kind = ErrShort;
      walk.start.sgl1 = make_desc(
          SglDataBlock,
          64'h20_0000,
          longint'(walk.start.xfer_bytes) - 4 * longint'($urandom_range(
              1, walk.start.xfer_bytes / 8))
      );
      pending[12].push_back(walk);
    end
    run_walks();
    foreach (hits[kind]) begin
      hits[kind]  = 0;
      walks[kind] = 0;
    end
    foreach (finished[i]) begin
      walks[finished[i].kind]++;
      if (finished[i].end_status == wanted[finished[i].kind]) hits[finished[i].kind]++;
    end
    foreach (hits[kind]) begin
      $display("error kind %0d: %0d of %0d walks ended with status %h", kind, hits[kind],
               walks[kind], wanted[kind]);
      if (hits[kind] < 20) begin
        $error("error kind %0d reached its status only %0d times", kind, hits[kind]);
        errors++;
      end
    end
  endtask

  task automatic test_bound();
    for (int k = 0; k < 12; k++) begin
      int unsigned ns;
      ns = $urandom_range(0, 5);
      pending[ns].push_back(loop_walk(ns));
      ns = $urandom_range(0, 5);
      // One below, at and over the bound
      pending[ns].push_back(empty_walk(ns, (k % 3) - 1));
    end
    run_walks();
    foreach (finished[i]) begin
      $display("bound walk ns %0d: %0d descriptors, status %h", finished[i].ns, finished[i].taken,
               finished[i].end_status);
    end
    if (count_status(StsInvalidSglCount) < 16 || count_status(StsSuccess) < 4) begin
      $error("bound walks: %0d over the bound, %0d passed", count_status(StsInvalidSglCount),
             count_status(StsSuccess));
      errors++;
    end
  endtask

  // Every namespace at once, and one namespace whose reads take thousands of
  // cycles, during which walks of the others must run to their end
  task automatic test_many_ns(bit slow);
    // Slow readers fill cursor queues, so walks also stop for room
    pop_gap_max = 30;
    if (slow) begin
      slow_ns = 5;
      slow_latency = 4000;
    end
    for (int k = 0; k < 256; k++) begin
      int unsigned ns;
      ns = $urandom_range(0, Ns - 1);
      if (slow && ns == 5 && pending[5].size() >= 2) continue;
      if ($urandom_range(0, 3) == 0) pending[ns].push_back(error_walk(ns, $urandom_range(0, 7)));
      else pending[ns].push_back(random_walk(ns));
    end
    run_walks();
    if (slow) begin
      int overtaken;
      overtaken = 0;
      foreach (finished[i]) begin
        foreach (slow_issued[k]) begin
          if (finished[i].ns != 5 && finished[i].start_cycle > slow_issued[k] &&
              finished[i].end_cycle < slow_returned[k]) begin
            overtaken++;
            break;
          end
        end
      end
      $display("%0d walks of other namespaces ran from start to end while a slow read was out",
               overtaken);
      if (overtaken == 0 || slow_issued.size() == 0) begin
        $error("no walk of another namespace ended while the slow namespace waited");
        errors++;
      end
    end
  endtask

  // Four namespaces whose list reads are held for thousands of cycles start
  // first and ask for two reads each. Walks of the other namespaces must still
  // get read IDs and end before the first held read returns.
  task automatic test_slow_four(bit with_prefetch);
    longint unsigned others_end;
    longint unsigned begin_cycle;
    int others;
    slow_latency = 20000;
    begin_cycle  = cycle;
    if (with_prefetch) begin
      spread_lists = 1;
      prefetch_on  = 1;
    end
    for (int ns = 0; ns < 4; ns++) begin
      Walk walk;
      sgl_desc_t data[$];
      longint unsigned addrs[$];
      bit pointer[$];
      int unsigned segment_of[$];
      slow_set[ns] = 1;
      walk = new_walk(ns, 2);
      for (int d = 0; d < 12; d++) data.push_back(make_desc(SglDataBlock, 64'h6000, 4096));
      build_list(walk, data, 12, 1, 1, 0, addrs, pointer, segment_of);
      pending[ns].push_back(walk);
      // Queued walks whose prefetches compete for the same IDs
      if (with_prefetch) repeat (3) pending[ns].push_back(one_beat_walk(ns));
    end
    driver_on = 1;
    repeat (200) @(posedge clk);
    for (int k = 0; k < 48; k++) begin
      int unsigned ns;
      ns = $urandom_range(4, Ns - 1);
      pending[ns].push_back(random_walk(ns));
    end
    others = 48;
    while (others != 0 && cycle - begin_cycle < 2 * slow_latency) begin
      @(posedge clk);
      others = 0;
      for (int ns = 4; ns < int'(Ns); ns++) begin
        others += pending[ns].size();
        if (current[ns] != null) others++;
      end
      if (driving != null && driving.ns >= 4) others++;
    end
    others_end = 0;
    foreach (finished[i]) begin
      if (finished[i].ns >= 4 && finished[i].end_cycle > others_end)
        others_end = finished[i].end_cycle;
    end
    $display(
        "slow_four: %0d held reads, other walks ended by cycle %0d, first held read returned at %0d",
        slow_reads, others_end, slow_first_return);
    if (others != 0 || slow_reads < 4 || (slow_first_return != 0 && others_end >= slow_first_return)
        || others_end - begin_cycle >= slow_latency) begin
      $error("walks of other namespaces waited for the held list reads");
      errors++;
    end
    for (int ns = 0; ns < 4; ns++) slow_set[ns] = 0;
    run_walks();
  endtask

  // A fault on the first descriptor while the later beats of the segment are
  // held by the host: the end entry must wait for them
  task automatic test_early_end();
    int waited;
    ar_ready_percent = 100;
    latency_min = 3;
    latency_max = 5;
    slow_latency = 600;
    early_mode = 1;
    for (int k = 0; k < 40; k++) begin
      Walk walk;
      sgl_desc_t data[$];
      longint unsigned addrs[$];
      bit pointer[$];
      int unsigned segment_of[$];
      int unsigned ns;
      ns   = k % 4;
      walk = new_walk(ns, 2);
      for (int d = 0; d < 12; d++) data.push_back(make_desc(SglDataBlock, 64'h6000, 4096));
      data[0].sgl_type = 4'h7;
      build_list(walk, data, 12, 1, 1, 0, addrs, pointer, segment_of);
      pending[ns].push_back(walk);
    end
    run_walks();
    waited = 0;
    foreach (finished[i]) if (finished[i].end_cycle - finished[i].start_cycle >= 600) waited++;
    $display("early faults: %0d of %0d end entries waited for a held beat", waited,
             finished.size());
    if (count_status(StsSglTypeInvalid) != 40 || waited != 40) begin
      $error("early faults: %0d of 40 ended with the type status, %0d waited", count_status(
             StsSglTypeInvalid), waited);
      errors++;
    end
  endtask

  // Walks of several namespaces with the commands behind each walk offered for
  // prefetch. A walk whose prefetch was taken and whose list lies in one beat
  // must read nothing while it runs.
  task automatic test_prefetch();
    int prefetched_walks;
    int one_beat_walks;
    int clean;
    latency_min  = 20;
    latency_max  = 120;
    spread_lists = 1;
    prefetch_on  = 1;
    for (int k = 0; k < 400; k++) begin
      int unsigned ns;
      ns = $urandom_range(0, 5);
      pending[ns].push_back(($urandom_range(0, 1) == 0) ? one_beat_walk(ns) : random_walk(ns));
    end
    run_walks();
    prefetched_walks = 0;
    one_beat_walks = 0;
    clean = 0;
    foreach (finished[i]) begin
      if (!finished[i].prefetched) continue;
      prefetched_walks++;
      if (!finished[i].one_beat) continue;
      one_beat_walks++;
      if (finished[i].reads_during == 0) begin
        clean++;
      end else begin
        $error("prefetched one-beat walk of namespace %0d read %0d beats while it ran",
               finished[i].ns, finished[i].reads_during);
        errors++;
      end
    end
    $display(
        "prefetch: %0d offers, %0d taken, %0d of %0d walks prefetched, %0d one-beat walks read nothing",
        prefetch_offers, prefetch_taken, prefetched_walks, finished.size(), clean);
    if (prefetched_walks < 100 || one_beat_walks < 50) begin
      $error("too few walks prefetched: %0d, %0d of them in one beat", prefetched_walks,
             one_beat_walks);
      errors++;
    end
  endtask

  // Starts a long walk on a namespace and holds further starts there, so that
  // the walks queued behind it get their prefetch first
  task automatic hold_behind(int unsigned ns);
    Walk head_walk;
    head_walk = one_beat_walk(ns);
    head_walk.latency = 200;
    pending[ns].push_back(head_walk);
    while (current[ns] != head_walk) @(posedge clk);
    hold_start[ns] = 1;
  endtask

  task automatic wait_prefetched(Walk walk, bit still_out);
    int budget;
    budget = 4000;
    while (!(walk.prefetched && (still_out ? walk.reads_out != 0 :
                                 walk.reads_out == 0 && walk.last_return != 0)) && budget != 0) begin
      @(posedge clk);
      budget--;
    end
    if (budget == 0) begin
      $error("prefetch of namespace %0d not taken or not in the expected state", walk.ns);
      errors++;
    end
  endtask

  // Commands that end with their prefetch out. A walk that leaves its queue
  // before it starts (its window then goes to another walk with another tag)
  // must have its beat dropped, whether it arrived or is still out, and keep
  // the walker busy until it returned. A walk that fails on its first
  // descriptor while its prefetched beat is out must end after the beat.
  task automatic test_prefetch_end();
    int out_at_switch;
    int waited;
    int own_walks;
    latency_min = 5;
    latency_max = 30;
    spread_lists = 1;
    prefetch_on = 1;
    driver_on = 1;
    out_at_switch = 0;
    waited = 0;
    own_walks = 0;
    for (int round = 0; round < 36; round++) begin
      int unsigned ns;
      Walk early;
      ns = round % 6;
      hold_behind(ns);
      early = one_beat_walk(ns);
      if (round % 3 == 2) begin
        // The walk's own first descriptor is invalid, its beat held
        sgl_desc_t desc;
        desc = read_image(early, early.seg_base[0]);
        desc.sgl_type = 4'h7;
        put_desc(early, early.seg_base[0], desc);
        early.kind = ErrType;
        early.latency = 700;
        pending[ns].push_back(early);
        wait_prefetched(early, 1);
        own_walks++;
        hold_start[ns] = 0;
      end else begin
        Walk other;
        early.latency = (round % 3 == 0) ? 1500 : 3;
        pending[ns].push_back(early);
        wait_prefetched(early, round % 3 == 0);
        if (early.reads_out != 0) out_at_switch++;
        // The walk leaves its queue, and the next one takes its window with
        // its first beat in the same window half
        pending[ns].delete(0);
        abandoned.push_back(early);
        walk_seq[ns]--;
        other = one_beat_walk(ns, int'(early.start.sgl1.addr[6]));
        other.start.frame = early.start.frame;
        pending[ns].push_front(other);
        hold_start[ns] = 0;
      end
    end
    run_walks();
    foreach (abandoned[i]) while (abandoned[i].reads_out != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!idle) begin
      $error("idle low after the dropped beats returned");
      errors++;
    end
    foreach (finished[i]) begin
      if (finished[i].kind == ErrType && finished[i].one_beat) begin
        if (finished[i].end_cycle > finished[i].last_return && finished[i].last_return != 0)
          waited++;
      end
    end
    $display(
        "prefetch_end: %0d walks left their queue with the beat out, %0d of %0d failing walks ended after their prefetched beat",
        out_at_switch, waited, own_walks);
    if (out_at_switch < 10 || waited != own_walks || own_walks == 0 || count_status(
            StsSglTypeInvalid
        ) != own_walks) begin
      $error("prefetch_end: %0d dropped while out, %0d of %0d waited, %0d type errors",
             out_at_switch, waited, own_walks, count_status(StsSglTypeInvalid));
      errors++;
    end
  endtask

  // Reset with walks in flight, then a start in the first cycle after reset
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      Walk walk;
      longint unsigned release_cycle;
      for (int k = 0; k < 24; k++) begin
        int unsigned ns;
        ns = $urandom_range(0, 15);
        pending[ns].push_back(random_walk(ns));
      end
      driver_on = 1;
      repeat ($urandom_range(30, 1500)) @(posedge clk);
      $display("reset at cycle %0d with %0d reads out", cycle, host_reads.size());
      rst_n <= 1'b0;
      @(posedge clk);
      driver_on = 0;
      driving   = null;
      for (int ns = 0; ns < int'(Ns); ns++) begin
        pending[ns].delete();
        current[ns] = null;
      end
      repeat (3) begin
        @(posedge clk);
        start.ns = ns_t'($urandom_range(0, Ns - 1));
        #0;
        if (idle !== 1'b1 || entry_avail !== '0 || ar_valid !== 1'b0 || start_ready !== 1'b0) begin
          $error("outputs not at rest in reset");
          errors++;
        end
      end

      walk = random_walk($urandom_range(0, 15));
      launch(walk);
      @(negedge clk);
      release_cycle = cycle;
      driving = walk;
      rst_n = 1'b1;
      start_valid = 1'b1;
      start = walk.start;
      // The port opens at the first edge after reset, so the start is taken at
      // the second
      #0;
      if (start_ready !== 1'b0) begin
        $error("start ready before the first clock edge after reset");
        errors++;
      end
      @(posedge clk);
      @(posedge clk);
      @(posedge clk);
      if (walk.start_cycle != release_cycle + 2) begin
        $error("start after reset taken at cycle %0d, expected in the second cycle %0d",
               walk.start_cycle, release_cycle + 2);
        errors++;
      end
      run_walks();
      if (finished[finished.size()-1] != walk) begin
        $error("walk started after reset did not end");
        errors++;
      end
    end
  endtask

  // Descriptor rate with a fast host, and the cost of a dependent list beat
  task automatic test_throughput();
    longint unsigned descriptors;
    longint unsigned cycles;
    ar_ready_percent = 100;
    latency_min = 2;
    latency_max = 2;
    pop_gap_max = 0;
    read_percent = 100;

    for (int active_ns = 1; active_ns <= 4; active_ns *= 2) begin
      longint unsigned first;
      longint unsigned last;
      finished.delete();
      for (int ns = 0; ns < active_ns; ns++) begin
        Walk walk;
        sgl_desc_t data[$];
        longint unsigned addrs[$];
        bit pointer[$];
        int unsigned segment_of[$];
        walk = new_walk(ns, 1);
        walk.start.first_len = 13'd4096;
        walk.start.xfer_bytes = 32'd65536;
        for (int d = 0; d < 1024; d++) data.push_back(make_desc(SglDataBlock, 64'h8000, 64));
        build_list(walk, data, 255, 0, 1, 0, addrs, pointer, segment_of);
        pending[ns].push_back(walk);
      end
      run_walks();
      first = finished[0].start_cycle;
      last = 0;
      descriptors = 0;
      foreach (finished[i]) begin
        if (finished[i].start_cycle < first) first = finished[i].start_cycle;
        if (finished[i].end_cycle > last) last = finished[i].end_cycle;
        descriptors += longint'(finished[i].taken);
      end
      cycles = last - first;
      $display("throughput: %0d namespaces, %0d descriptors in %0d cycles, %0d.%02d per cycle",
               active_ns, descriptors, cycles, descriptors / cycles,
               (100 * descriptors / cycles) % 100);
      // One namespace is held to its two-beat window per host round trip
      if ((active_ns == 1 && 2 * descriptors < cycles) ||
          (active_ns > 1 && 10 * descriptors < 9 * cycles)) begin
        $error("descriptor rate below the floor");
        errors++;
      end
    end

    // Chain of segments that each hold only the pointer to the next
    finished.delete();
    begin
      Walk walk;
      longint unsigned base;
      int unsigned hops;
      hops = 64;
      walk = new_walk(0, 1);
      base = region(0);
      for (int h = 0; h < int'(hops); h++) begin
        put_desc(
            walk, base + 64 * longint'(h), make_desc(
            (h + 1 == int'(hops)) ? SglLastSegment : SglSegment, base + 64 * (longint'(h) + 1), 16
            ));
        walk.seg_base.push_back(base + 64 * longint'(h));
        walk.seg_bytes.push_back(16);
      end
      put_desc(walk, base + 64 * longint'(hops), make_desc(SglDataBlock, 64'h9000, 65536));
      walk.seg_base.push_back(base + 64 * longint'(hops));
      walk.seg_bytes.push_back(16);
      walk.start.sgl1 = make_desc(SglSegment, base, 16);
      pending[0].push_back(walk);
      run_walks();
      cycles = walk.end_cycle - walk.start_cycle;
      $display("dependent beats: %0d in %0d cycles, %0d cycles each with a host latency of %0d",
               hops + 1, cycles, cycles / (longint'(hops) + 1), latency_min);
      if (cycles > (longint'(hops) + 1) * 12) begin
        $error("dependent list beats take over 12 cycles each");
        errors++;
      end
    end
  endtask

  // Trace of the list reads with +trace
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && ar_valid && ar_ready) $display("%0d AR id %0d addr %h", cycle, ar.id, ar.addr);
    if (trace && r_valid) $display("%0d R id %0d resp %0d", cycle, r.id, r.resp);
    if (trace && start_valid && start_ready)
      $display(
          "%0d start ns %0d window %0d tag %0d sgl1 %h xfer %0d first %0d",
          cycle,
          start.ns,
          start.frame,
          start.tag,
          start.sgl1,
          start.xfer_bytes,
          start.first_len
      );
    if (trace && prefetch_valid)
      $display(
          "%0d prefetch ns %0d window %0d tag %0d addr %h taken %0d",
          cycle,
          prefetch.ns,
          prefetch.frame,
          prefetch.tag,
          prefetch.addr,
          prefetch_ready
      );
  end

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = Watchdog;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test did not end after %0d cycles", limit);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "shapes";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    reads_total = 0;
    driver_on = 0;
    driving = null;
    early_mode = 0;
    start_valid = 1'b0;
    prefetch_valid = 1'b0;
    prefetch = '0;
    start = '0;
    default_host();
    slow_first_return = 0;
    slow_reads = 0;
    prefetch_on = 0;
    spread_lists = 0;
    list_offset = 0;
    next_tag = 0;
    prefetch_offers = 0;
    prefetch_taken = 0;
    for (int ns = 0; ns < int'(Ns); ns++) begin
      current[ns]    = null;
      slow_set[ns]   = 0;
      hold_start[ns] = 0;
      walk_seq[ns]   = 0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "shapes": test_shapes();
      "errors": test_errors();
      "bound": test_bound();
      "many_ns": test_many_ns(0);
      "slow_ns": test_many_ns(1);
      "early_end": test_early_end();
      "slow_four": test_slow_four(0);
      "prefetch": test_prefetch();
      "prefetch_end": test_prefetch_end();
      "prefetch_ids": test_slow_four(1);
      "reset": test_reset();
      "throughput": test_throughput();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    $display("%s: %0d walks, %0d list reads, %0d cycles", test_name, finished.size(), reads_total,
             cycle);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
