// Reference walk of a command's SGL in host memory: statuses and task outcomes

// A descriptor taken from the list, in walk order
class cbg_sgl_step;
  int unsigned count;
  longint unsigned addr;
  logic [127:0] raw;
  longint unsigned bytes_before;
  bit read_error;
endclass

class cbg_sgl_expect;
  cbg_pkg::status_t fetch_status;

  // Transfer layout as the list describes it
  cbg_sgl_extent extents[$];
  longint unsigned extent_start[$];
  int unsigned holder[$];

  // First fault in walk order, and the list bytes before it. A fault index
  // of 0 means none was found within the walked span.
  int unsigned fault_index;
  cbg_pkg::status_t fault_status;
  longint unsigned fault_bytes;
  bit endless;

  // Steps of the walk at data time, whose beats may fail for that walk only
  cbg_sgl_step steps[$];

  int unsigned tasks;
  int unsigned tasks_created;
  cbg_pkg::status_t creation_status;
  cbg_pkg::status_t task_status[$];

  // Tasks whose outcome is left open (a list read error next to them)
  bit task_open[$];
  int unsigned descriptors;
endclass

class cbg_sgl_ref;
  cbg_host_mem mem;
  cbg_host_axi axi;

  localparam int unsigned TaskBound = 2064;

  function new(cbg_host_mem mem, cbg_host_axi axi);
    this.mem = mem;
    this.axi = axi;
  endfunction

  static function logic [3:0] type_of(logic [127:0] raw);
    return raw[127:124];
  endfunction

  static function logic [3:0] subtype_of(logic [127:0] raw);
    return raw[123:120];
  endfunction

  static function longint unsigned length_of(logic [127:0] raw);
    return raw[95:64];
  endfunction

  static function longint unsigned addr_of(logic [127:0] raw);
    return raw[63:0];
  endfunction

  static function logic [127:0] make(logic [3:0] kind, longint unsigned addr,
                                     longint unsigned length);
    return {kind, cbg_pkg::SglSubAddress, 24'd0, length[31:0], addr[63:0]};
  endfunction

  function logic [127:0] read_desc(longint unsigned addr);
    return {mem.read_qword(addr + 8), mem.read_qword(addr)};
  endfunction

  // A list beat that answers with an error, for both walks or for the
  // resolver only
  function bit beat_fails(longint unsigned addr, bit resolver);
    if (axi == null) return 0;
    if (axi.hits_error(addr & ~64'd63, 0)) return 1;
    return resolver && axi.hits_id_error(addr & ~64'd63);
  endfunction

  // Fetch checks of SGL1, made with the command's other checks
  static function cbg_pkg::status_t sgl1_status(logic [127:0] sgl1, longint unsigned xfer,
                                                bit no_bucket);
    logic [3:0] kind = type_of(sgl1);
    longint unsigned addr = addr_of(sgl1);
    longint unsigned length = length_of(sgl1);
    if (subtype_of(sgl1) != cbg_pkg::SglSubAddress || kind > cbg_pkg::SglLastSegment)
      return cbg_pkg::StsSglTypeInvalid;
    if (kind == cbg_pkg::SglBitBucket && no_bucket) return cbg_pkg::StsSglTypeInvalid;
    if (kind inside {cbg_pkg::SglSegment, cbg_pkg::SglLastSegment}) begin
      if (addr % 8 != 0 || length == 0 || length % 16 != 0) return cbg_pkg::StsInvalidSglSegment;
      return cbg_pkg::StsSuccess;
    end
    if ((kind == cbg_pkg::SglDataBlock && addr % 4 != 0) || length % 4 != 0)
      return cbg_pkg::StsSglGranularity;
    if (length < xfer) return cbg_pkg::StsDataSglLength;
    return cbg_pkg::StsSuccess;
  endfunction

  // Walk one command. `first_len` is the bytes of task 0, `xfer` the
  // transfer, `resolver` selects the walk at data time for read errors.
  function void walk(logic [127:0] sgl1, longint unsigned xfer, longint unsigned first_len,
                     bit no_bucket, bit resolver, cbg_sgl_expect result, ref cbg_sgl_step steps[$]);
    longint unsigned bytes = 0;
    longint unsigned seg_addr;
    longint unsigned seg_count;
    bit seg_last;
    int unsigned limit = int'(xfer / 2) + 16 + TaskBound * int'((xfer + 4095) / 4096 + 1) + 64;
    steps.delete();
    result.fault_index = 0;
    result.fault_status = cbg_pkg::StsSuccess;
    result.endless = 0;
    result.extents.delete();
    result.extent_start.delete();
    result.holder.delete();

    if (type_of(sgl1) inside {cbg_pkg::SglDataBlock, cbg_pkg::SglBitBucket}) begin
      add_extent(result, addr_of(sgl1), xfer, type_of(sgl1) == cbg_pkg::SglBitBucket, 0);
      return;
    end
    seg_addr  = addr_of(sgl1);
    seg_count = length_of(sgl1) / 16;
    seg_last  = type_of(sgl1) == cbg_pkg::SglLastSegment;

    forever begin
      for (longint unsigned i = 0; i < seg_count; i++) begin
        cbg_sgl_step step = new();
        logic [127:0] raw;
        logic [3:0] kind;
        longint unsigned length;
        cbg_pkg::status_t status = cbg_pkg::StsSuccess;
        if (steps.size() > limit) begin
          result.endless = 1;
          result.fault_index = steps.size() + 1;
          result.fault_status = cbg_pkg::StsInvalidSglCount;
          result.fault_bytes = bytes;
          return;
        end
        step.count = steps.size() + 1;
        step.addr = seg_addr + 16 * i;
        step.bytes_before = bytes;
        raw = read_desc(step.addr);
        step.raw = raw;
        steps.push_back(step);
        kind = type_of(raw);
        length = length_of(raw);

        // The walk at data time starts at each task's cursor, so a failed
        // beat only fails the tasks that read it
        step.read_error = beat_fails(step.addr, resolver) || beat_fails(step.addr + 15, resolver);
        if (step.read_error && !resolver) status = cbg_pkg::StsDataTransferError;
        else if (subtype_of(raw) != cbg_pkg::SglSubAddress || kind > cbg_pkg::SglLastSegment)
          status = cbg_pkg::StsSglTypeInvalid;
        else if (kind == cbg_pkg::SglBitBucket && no_bucket) status = cbg_pkg::StsSglTypeInvalid;
        else if (kind == cbg_pkg::SglDataBlock && (addr_of(raw) % 4 != 0 || length % 4 != 0))
          status = cbg_pkg::StsSglGranularity;
        else if (kind == cbg_pkg::SglBitBucket && length % 4 != 0)
          status = cbg_pkg::StsSglGranularity;
        else if (kind inside {cbg_pkg::SglSegment, cbg_pkg::SglLastSegment} &&
                 (seg_last || i != seg_count - 1 || addr_of(
                raw
            ) % 8 != 0 || length == 0 || length % 16 != 0))
          status = cbg_pkg::StsInvalidSglSegment;
        if (status != cbg_pkg::StsSuccess) begin
          result.fault_index  = step.count;
          result.fault_status = status;
          result.fault_bytes  = bytes;
          return;
        end

        if (kind inside {cbg_pkg::SglDataBlock, cbg_pkg::SglBitBucket}) begin
          if (length > 0) begin
            longint unsigned used = bytes + length > xfer ? xfer - bytes : length;
            add_extent(result, addr_of(raw), used, kind == cbg_pkg::SglBitBucket, step.count);
            bytes += used;
            if (bytes >= xfer) return;
          end
        end else begin
          seg_addr  = addr_of(raw);
          seg_count = length / 16;
          seg_last  = kind == cbg_pkg::SglLastSegment;
          break;
        end

        // The segment ends with data: the list ends here
        if (i == seg_count - 1) begin
          result.fault_index  = step.count + 1;
          result.fault_status = cbg_pkg::StsDataSglLength;
          result.fault_bytes  = bytes;
          return;
        end
      end
    end
  endfunction

  // Extents carry the step that holds them in `holder`
  function void add_extent(cbg_sgl_expect result, longint unsigned addr, longint unsigned length,
                           bit bucket, int unsigned step);
    cbg_sgl_extent extent = new();
    extent.addr   = addr;
    extent.length = length;
    extent.bucket = bucket;
    result.extent_start.push_back(
        result.extents.size() == 0 ? 0 : result.extent_start[$] + result.extents[$].length);
    result.extents.push_back(extent);
    result.holder.push_back(step);
  endfunction

  // Step that holds transfer byte `position`, or 0 past the described bytes
  function int unsigned holder_of(cbg_sgl_expect result, longint unsigned position);
    foreach (result.extents[i]) begin
      if (position >= result.extent_start[i] &&
          position < result.extent_start[i] + result.extents[i].length)
        return result.holder[i];
    end
    return 0;
  endfunction

  // Status of one task's walk at data time: from the step after its cursor
  // through the holder of its last byte
  function cbg_pkg::status_t task_walk(cbg_sgl_expect result, int unsigned start,
                                       longint unsigned last_byte);
    int unsigned stop = holder_of(result, last_byte);
    int unsigned end_step = stop;
    if (result.fault_index != 0 && (stop == 0 || result.fault_index <= stop))
      end_step = result.fault_index;
    for (
        int unsigned step = start + 1; step <= end_step && step <= result.steps.size(); step++
    ) begin
      if (result.steps[step-1].read_error) begin
        if (step - start > TaskBound) return cbg_pkg::StsInvalidSglCount;
        return cbg_pkg::StsDataTransferError;
      end
    end
    if (result.fault_index != 0 && (stop == 0 || result.fault_index <= stop)) begin
      if (result.fault_index - start > TaskBound || result.endless)
        return cbg_pkg::StsInvalidSglCount;
      return result.fault_status;
    end
    if (stop - start > TaskBound) return cbg_pkg::StsInvalidSglCount;
    return cbg_pkg::StsSuccess;
  endfunction

  // Expected outcome of an SGL command whose fetch checks passed or not
  function cbg_sgl_expect predict(logic [127:0] sgl1, longint unsigned xfer,
                                  longint unsigned first_len, bit no_bucket);
    cbg_sgl_expect result = new();
    cbg_sgl_expect data_time = new();
    cbg_sgl_step steps[$];
    longint unsigned bound = xfer / 2 + 16;
    result.fetch_status = sgl1_status(sgl1, xfer, no_bucket);
    result.tasks = first_len >= xfer ? 1 : 1 + int'((xfer - first_len + 4095) / 4096);
    result.creation_status = cbg_pkg::StsSuccess;
    if (result.fetch_status != cbg_pkg::StsSuccess) return result;

    // Walk at task creation
    walk(sgl1, xfer, first_len, no_bucket, 0, result, steps);
    result.descriptors   = steps.size();
    result.tasks_created = 1;
    for (int unsigned k = 1; k < result.tasks; k++) begin
      longint unsigned position = first_len + 64'(k - 1) * 4096;
      int unsigned needed = holder_of(result, position);
      int unsigned stop = needed;
      if (result.fault_index != 0 && (needed == 0 || result.fault_index <= needed))
        stop = result.fault_index;
      if (stop > bound) begin
        result.creation_status = cbg_pkg::StsInvalidSglCount;
        break;
      end
      if (stop != needed) begin
        result.creation_status = result.endless ? cbg_pkg::StsInvalidSglCount : result.fault_status;
        break;
      end
      result.tasks_created++;
    end

    // Walks at data time see the resolver's own read errors too
    walk(sgl1, xfer, first_len, no_bucket, 1, data_time, steps);
    data_time.steps = steps;
    for (int unsigned k = 0; k < result.tasks_created; k++) begin
      longint unsigned first = k == 0 ? 0 : first_len + 64'(k - 1) * 4096;
      longint unsigned last = k == 0 ? first_len : first + 4096;
      int unsigned start;
      if (last > xfer) last = xfer;
      start = k == 0 ? 0 : holder_of(result, first);
      result.task_status.push_back(task_walk(data_time, start, last - 1));
      result.task_open.push_back(0);
    end

    // A list read error may also be met by the walk of the task before, as
    // its window reads ahead
    for (int unsigned k = 1; k < result.tasks_created; k++) begin
      if (result.task_status[k] == cbg_pkg::StsDataTransferError) result.task_open[k-1] = 1;
    end
    return result;
  endfunction
endclass
