// Step logic of the sequencer. From the event and the task's context as read
// from the context RAM, it decides the task's next step and builds the new
// context, all within one cycle. A DRAM error answer from the index or the map
// ends the task's normal path in whatever phase it comes, and the task then
// leaves its hazard chain, releases what it holds and reports once.
module cbg_inflight_step
  import cbg_pkg::*;
  import cbg_inflight_pkg::*;
#(
    parameter cbg_cfg_t Cfg = CbgCfgFull,
    localparam int unsigned BufIndexW = $clog2(Cfg.NumBufs)
) (
    // The tag only addresses the RAMs
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_event_t                   event_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  context_t                     stored_context,
    input  digest_t                      digest_rdata,
    input  logic       [      SpanW-1:0] now,
    input  logic       [Cfg.NumBufs-1:0] buf_nonzero,
    output phase_e                       current_phase,
    output context_t                     updated,
    output step_t                        step
);

  context_t current;
  logic [DigestKeyW-1:0] own_key;
  logic partial;
  logic meta_error;

  // Step flags, resolved after the main case
  logic to_after_data;
  logic to_commit;
  logic to_fail;
  logic to_free_start;
  logic to_after_free;
  logic to_finish;
  logic release_buf;
  logic release_digest;

  assign current_phase = current.phase;
  assign own_key = digest_key(current.info.domain, digest_rdata);
  assign partial = current.info.sectors != '1;
  assign meta_error = ((event_step.source == SrcIdx) && (event_step.result == 3'(IdxError))) ||
      ((event_step.source == SrcMap) && (event_step.result == 3'(MapError)));

  // Request builders
  function automatic step_t dma_request(input step_t base, input dma_op_e op);
    step_t request = base;
    request.dma_push = 1'b1;
    request.dma_op   = op;
    return request;
  endfunction

  function automatic step_t idx_request(input step_t base, input idx_op_e op);
    step_t request = base;
    request.idx_push = 1'b1;
    request.idx_op   = op;
    return request;
  endfunction

  function automatic step_t map_request(input step_t base, input map_op_e op);
    step_t request = base;
    request.map_push = 1'b1;
    request.map_op   = op;
    return request;
  endfunction

  function automatic step_t be_request(input step_t base, input be_op_e op);
    step_t request = base;
    request.be_push = 1'b1;
    request.be_op   = op;
    return request;
  endfunction

  function automatic step_t digest_request(input step_t base, input logic [DigestKeyW-1:0] key);
    step_t request = base;
    request.digest_we  = 1'b1;
    request.digest_op  = 1'b1;
    request.digest_key = key;
    return request;
  endfunction

  function automatic step_t hazard_request(input step_t base, input logic [1:0] kind);
    step_t request = base;
    request.hazard_op   = 1'b1;
    request.hazard_kind = kind;
    return request;
  endfunction

  function automatic step_t hazard_insert(input step_t base, input logic write, input logic waits);
    step_t request = hazard_request(base, HazInsert);
    request.hazard_write = write;
    request.hazard_wait  = waits;
    return request;
  endfunction

  always_comb begin
    current = stored_context;
    if (event_step.source == SrcNew) begin
      current              = '0;
      current.info         = event_step.info;
      current.phase        = PhDmaIn;
      current.status       = StsSuccess;
      current.buf_held     = event_step.info.has_buf;
      current.ct_class     = CtNone;
      current.commit_state = MapUnmapped;
      current.after_free   = AfterFinish;
    end
  end

  always_comb begin
    updated = current;
    step = '0;
    step.dma_op = DmaToBuffer;
    step.idx_op = IdxLookup;
    step.map_op = MapL2pLookup;
    step.be_op = BeWrite;
    step.be_sectors = current.info.sectors;
    step.digest_key = own_key;
    step.hazard_kind = HazWait;
    to_after_data = 1'b0;
    to_commit = 1'b0;
    to_fail = 1'b0;
    to_free_start = 1'b0;
    to_after_free = 1'b0;
    to_finish = 1'b0;
    release_buf = 1'b0;
    release_digest = 1'b0;

    if (meta_error) begin
      // DRAM error: use none of the answer and end the normal path. The first
      // failure of a task is the one it reports.
      if (current.status == StsSuccess) updated.status = StsInternalError;
      release_buf = 1'b1;
      release_digest = current.owner;
      case (current.phase)
        PhLookup, PhPin, PhAlloc, PhUpsert, PhSetLoc, PhMergeLookup: to_fail = 1'b1;
        PhL2pUpdate, PhReadLookup: begin
          step = hazard_request(step, HazLeave);
          to_finish = 1'b1;
        end
        PhL2pSync, PhSyncAll: to_finish = 1'b1;
        PhDecrement, PhFreeRead, PhFreeDelete, PhFreePush: begin
          // After commit the chain is already left
          if (current.after_free == AfterFinish) to_finish = 1'b1;
          else to_fail = 1'b1;
        end
        default: step.unexpected = 1'b1;
      endcase
    end else begin
      // Steps by response and phase
      case (event_step.source)
        SrcNew: begin
          case (current.info.kind)
            KindWrite: begin
              step = hazard_insert(step, 1'b1, 1'b0);
              step = dma_request(step, DmaToBuffer);
              updated.phase = PhDmaIn;
            end
            KindRead: begin
              step = hazard_insert(step, 1'b0, 1'b1);
              updated.phase = PhReadWait;
            end
            KindZeroes, KindDealloc: begin
              if (!partial) begin
                step = hazard_insert(step, 1'b1, 1'b1);
                updated.commit_state = (current.info.kind == KindZeroes) ? MapZero : MapUnmapped;
                updated.phase = PhCommitWait;
              end else if (current.info.kind == KindDealloc) begin
                // A deallocate leaves a partial chunk unchanged
                to_finish = 1'b1;
              end else if (current.info.has_buf) begin
                // A partial Write Zeroes is a partial write of a zero-filled buffer
                step = hazard_insert(step, 1'b1, 1'b0);
                step = be_request(step, BeZeroFill);
                updated.phase = PhZeroFill;
              end else begin
                // Without a buffer there is nothing to merge in
                updated.status = StsInternalError;
                to_finish = 1'b1;
              end
            end
            default: begin
              // Flush: L2P lines to DRAM first, then the back end
              step = map_request(step, MapSyncAll);
              updated.phase = PhSyncAll;
            end
          endcase
        end

        SrcDma: begin
          case (current.phase)
            PhDmaIn: begin
              if (event_step.status != StsSuccess) begin
                updated.status = event_step.status;
                to_fail = 1'b1;
              end else if (partial) begin
                step = hazard_request(step, HazWait);
                updated.phase = PhMergeWait;
              end else begin
                to_after_data = 1'b1;
              end
            end
            PhReadDma: begin
              if (event_step.status != StsSuccess) updated.status = event_step.status;
              release_buf = 1'b1;
              to_finish   = 1'b1;
            end
            default: step.unexpected = 1'b1;
          endcase
        end

        SrcSha: begin
          if (current.phase == PhSha) begin
            step = digest_request(step, digest_key(current.info.domain, event_step.digest));
            updated.span_start = now;
            updated.phase = PhDigest;
          end else begin
            step.unexpected = 1'b1;
          end
        end

        SrcDigest: begin
          case (current.phase)
            PhDigest: begin
              updated.owner = 1'b1;
              updated.waited = event_step.waited;
              step = idx_request(step, IdxLookup);
              updated.phase = PhLookup;
            end
            PhFreeDigest: begin
              updated.owner = 1'b1;
              step = idx_request(step, IdxDelete);
              updated.phase = PhFreeDelete;
            end
            default: step.unexpected = 1'b1;
          endcase
        end

        SrcIdx: begin
          case (current.phase)
            PhLookup: begin
              if (event_step.result == 3'(IdxHit)) begin
                updated.block = event_step.block;
                step = map_request(step, MapPin);
                updated.phase = PhPin;
              end else begin
                updated.indexed = 1'b1;
                step = map_request(step, MapAlloc);
                updated.phase = PhAlloc;
              end
            end
            PhUpsert: begin
              if (event_step.result == 3'(IdxDone)) begin
                updated.loc = event_step.loc;
                step = map_request(step, MapSetLoc);
                updated.phase = PhSetLoc;
              end else begin
                release_digest = 1'b1;
                to_commit = 1'b1;
              end
            end
            PhFreeRead: begin
              // Only an entry that still names the block is deleted
              if ((event_step.result == 3'(IdxDone)) &&
                  (event_step.block == current.free_block)) begin
                step = digest_request(step, digest_key(current.info.domain, event_step.digest));
                updated.phase = PhFreeDigest;
              end else begin
                step = map_request(step, MapPush);
                updated.phase = PhFreePush;
              end
            end
            PhFreeDelete: begin
              release_digest = 1'b1;
              step = map_request(step, MapPush);
              updated.phase = PhFreePush;
            end
            default: step.unexpected = 1'b1;
          endcase
        end

        SrcMap: begin
          case (current.phase)
            PhPin: begin
              if (event_step.result == 3'(MapOk)) begin
                release_digest = 1'b1;
                updated.ct_class = current.waited ? CtDupWaited : CtDuplicate;
                updated.commit_state = MapBlock;
                if (current.info.verify) begin
                  step = be_request(step, BeVerify);
                  updated.phase = PhVerify;
                end else begin
                  release_buf = 1'b1;
                  if (current.info.fua) begin
                    step = be_request(step, BeFlush);
                    updated.phase = PhFuaFlush;
                  end else begin
                    to_commit = 1'b1;
                  end
                end
              end else begin
                step.stats.pin_failed = 1'b1;
                updated.indexed = 1'b1;
                step = map_request(step, MapAlloc);
                updated.phase = PhAlloc;
              end
            end
            PhAlloc: begin
              if (event_step.result == 3'(MapOk)) begin
                updated.block = event_step.block;
                updated.commit_state = MapBlock;
                updated.ct_class = current.info.dedup ? CtUnique : CtNone;
                step = be_request(step, BeWrite);
                updated.phase = PhBeWrite;
              end else begin
                step.stats.capacity_exceeded = 1'b1;
                updated.status = StsCapacityExceeded;
                to_fail = 1'b1;
              end
            end
            PhSetLoc: begin
              release_digest = 1'b1;
              to_commit = 1'b1;
            end
            PhL2pUpdate: begin
              // Leave the chain now, so that younger tasks of the chunk never
              // wait for the sync or the decrement
              step = hazard_request(step, HazLeave);
              updated.commit_time = now;
              if (current.info.kind == KindWrite) begin
                step.stats.chunk_zero = current.commit_state == MapZero;
                step.stats.chunk_duplicate = (current.commit_state == MapBlock) &&
                    ((current.ct_class == CtDuplicate) || (current.ct_class == CtDupWaited));
                step.stats.chunk_unique = (current.commit_state == MapBlock) &&
                    ((current.ct_class == CtUnique) || (current.ct_class == CtNone));
              end
              updated.free_block = event_step.entry.block;
              updated.drop_old   = event_step.entry.state == MapBlock;
              updated.after_free = AfterFinish;
              if (current.info.fua) begin
                step = map_request(step, MapL2pSync);
                updated.phase = PhL2pSync;
              end else if (event_step.entry.state == MapBlock) begin
                step = map_request(step, MapDecrement);
                updated.phase = PhDecrement;
              end else begin
                to_finish = 1'b1;
              end
            end
            PhL2pSync: begin
              if (current.drop_old) begin
                step = map_request(step, MapDecrement);
                updated.phase = PhDecrement;
              end else begin
                to_finish = 1'b1;
              end
            end
            PhSyncAll: begin
              step = be_request(step, BeFlush);
              updated.phase = PhFlush;
            end
            PhDecrement: begin
              if (event_step.result == 3'(MapReachedZero)) begin
                updated.loc   = event_step.loc;
                to_free_start = 1'b1;
              end else begin
                to_after_free = 1'b1;
              end
            end
            PhFreePush: begin
              step.stats.block_freed = 1'b1;
              to_after_free = 1'b1;
            end
            PhReadLookup: begin
              if (event_step.entry.state == MapBlock) begin
                updated.block = event_step.entry.block;
                step = be_request(step, BeRead);
                step.be_sectors = '1;
                updated.phase = PhReadBe;
              end else begin
                step = hazard_request(step, HazLeave);
                release_buf = 1'b1;
                step = dma_request(step, DmaZeroHost);
                updated.phase = PhReadDma;
              end
            end
            PhMergeLookup: begin
              if (event_step.entry.state == MapBlock) begin
                updated.block = event_step.entry.block;
                step = be_request(step, BeRead);
              end else begin
                step = be_request(step, BeZeroFill);
              end
              step.be_sectors = ~current.info.sectors;
              updated.phase   = PhMerge;
            end
            default: step.unexpected = 1'b1;
          endcase
        end

        SrcBe: begin
          case (current.phase)
            PhVerify: begin
              if (event_step.result == 3'(BeOk)) begin
                release_buf = 1'b1;
                if (current.info.fua) begin
                  step = be_request(step, BeFlush);
                  updated.phase = PhFuaFlush;
                end else begin
                  to_commit = 1'b1;
                end
              end else begin
                // Drop the pin and store the chunk as a new block with no index entry
                step.stats.verify_mismatch = 1'b1;
                updated.ct_class = CtUnique;
                updated.indexed = 1'b0;
                updated.free_block = current.block;
                updated.after_free = AfterAlloc;
                step = map_request(step, MapDecrement);
                updated.phase = PhDecrement;
              end
            end
            PhFuaFlush: begin
              if (event_step.result != 3'(BeOk)) updated.status = StsWriteFault;
              to_commit = 1'b1;
            end
            PhBeWrite: begin
              release_buf = 1'b1;
              if (event_step.result != 3'(BeOk)) begin
                // The new block goes back to the ring through its decrement to zero
                updated.status = StsWriteFault;
                release_digest = current.owner;
                updated.free_block = current.block;
                updated.after_free = AfterFail;
                step = map_request(step, MapDecrement);
                updated.phase = PhDecrement;
              end else if (current.indexed) begin
                step = idx_request(step, IdxUpsert);
                updated.phase = PhUpsert;
              end else begin
                to_commit = 1'b1;
              end
            end
            PhZeroFill: begin
              step = hazard_request(step, HazWait);
              updated.phase = PhMergeWait;
            end
            PhMerge: begin
              if (event_step.result != 3'(BeOk)) begin
                updated.status = StsUnrecoveredRead;
                to_fail = 1'b1;
              end else begin
                to_after_data = 1'b1;
              end
            end
            PhReadBe: begin
              step = hazard_request(step, HazLeave);
              if (event_step.result != 3'(BeOk)) begin
                updated.status = StsUnrecoveredRead;
                release_buf = 1'b1;
                to_finish = 1'b1;
              end else begin
                step = dma_request(step, DmaToHost);
                updated.phase = PhReadDma;
              end
            end
            PhFlush: begin
              if (event_step.result != 3'(BeOk)) updated.status = StsWriteFault;
              to_finish = 1'b1;
            end
            default: step.unexpected = 1'b1;
          endcase
        end

        default: begin
          case (current.phase)
            PhCommitWait: begin
              step = map_request(step, MapL2pUpdate);
              updated.phase = PhL2pUpdate;
            end
            PhFailWait: begin
              step = hazard_request(step, HazLeave);
              to_finish = 1'b1;
            end
            PhReadWait, PhMergeWait: begin
              step = map_request(step, MapL2pLookup);
              updated.phase = (current.phase == PhReadWait) ? PhReadLookup : PhMergeLookup;
            end
            default: step.unexpected = 1'b1;
          endcase
        end
      endcase
    end

    // Zero check, then hash or allocate
    if (to_after_data) begin
      if (!buf_nonzero[current.info.buf_id[BufIndexW-1:0]]) begin
        release_buf = 1'b1;
        updated.commit_state = MapZero;
        updated.ct_class = CtNone;
        to_commit = 1'b1;
      end else if (current.info.dedup) begin
        step.sha_push = 1'b1;
        updated.phase = PhSha;
      end else begin
        step = map_request(step, MapAlloc);
        updated.phase = PhAlloc;
      end
    end

    // Free steps of a block whose count reached zero
    if (to_free_start) begin
      if (updated.loc.kind != LocNone) begin
        step = idx_request(step, IdxReadLoc);
        updated.phase = PhFreeRead;
      end else begin
        step = map_request(step, MapPush);
        updated.phase = PhFreePush;
      end
    end

    if (to_after_free) begin
      case (current.after_free)
        AfterAlloc: begin
          step = map_request(step, MapAlloc);
          updated.phase = PhAlloc;
        end
        AfterFail: begin
          step = hazard_request(step, HazWait);
          updated.phase = PhFailWait;
        end
        default: to_finish = 1'b1;
      endcase
    end

    // Errors leave the chain in their turn, without an L2P write
    if (to_fail) begin
      release_buf = 1'b1;
      release_digest = current.owner;
      step = hazard_request(step, HazWait);
      updated.ct_class = CtNone;
      updated.phase = PhFailWait;
    end

    if (to_commit) begin
      step = hazard_request(step, HazWait);
      updated.phase = PhCommitWait;
    end

    if (release_buf && current.buf_held) begin
      step.buf_release = 1'b1;
      updated.buf_held = 1'b0;
    end

    if (release_digest) begin
      step.digest_op = 1'b1;
      step.digest_release = 1'b1;
      step.digest_key = own_key;
      updated.owner = 1'b0;
    end

    // The result goes out with the last step, so a DRAM error in any step
    // can still set its status
    step.done_push = to_finish;
    step.free = to_finish;
  end

endmodule
