// Metadata invariants on the DRAM image at a quiescent point

class cbg_image_checker;
  cbg_tb_config cfg;
  cbg_dram_model dram;
  cbg_flash_model flash;
  cbg_ref_store store;

  // Off where a test lets chunks be stored unindexed (table full, verify
  // mismatch, dedup off)
  bit expect_indexed = 1;

  // After a DRAM error response only the weaker rule holds: a count may be
  // too high but never too low, no referenced block is free, and an L2P line
  // whose write-back failed may hold any content of its history and adds no
  // reference. A block-table or ring line whose write-back failed lost its
  // update, so its counts and ring entries are not checked.
  bit after_dram_error;

  // Counts preloaded above the references that the image holds
  longint unsigned count_offset[longint unsigned];
  int unsigned errors;
  int unsigned checks;

  // Cover counts from the last check
  int unsigned unique_seen;
  int unsigned duplicate_seen;
  int unsigned zero_seen;
  int unsigned freed_seen;
  int unsigned used_before;

  // Planted-fault runs count findings without failing the simulation
  bit expect_faults;

  function new(cbg_tb_config cfg, cbg_dram_model dram, cbg_flash_model flash, cbg_ref_store store);
    this.cfg   = cfg;
    this.dram  = dram;
    this.flash = flash;
    this.store = store;
  endfunction

  function void fail(string message);
    errors++;
    if (expect_faults) $display("image (planted): %s", message);
    else if (errors <= 20) $error("image: %s", message);
  endfunction

  function logic [255:0] digest_of_block(int unsigned domain, longint unsigned block);
    bit [32767:0] chunk;
    bit [  255:0] digest;
    for (int line = 0; line < 64; line++) chunk[line*512+:512] = flash.read_block_line(block, line);
    cbg_sha_dpi_pkg::cbg_sha256_salted(cfg.dom[domain].salt, chunk, digest);
    return digest;
  endfunction

  function logic [255:0] digest_of_content(int unsigned domain, content_t content);
    bit [32767:0] chunk;
    bit [  255:0] digest;
    for (int line = 0; line < 64; line++) chunk[line*512+:512] = content_line(content, line);
    cbg_sha_dpi_pkg::cbg_sha256_salted(cfg.dom[domain].salt, chunk, digest);
    return digest;
  endfunction

  function bit block_holds(longint unsigned block, content_t content);
    for (int line = 0; line < 64; line++) begin
      if (flash.read_block_line(block, line) != content_line(content, line)) return 0;
    end
    return 1;
  endfunction

  // The L2P entry in DRAM names the data of this write, or of a write to the
  // same chunk that did not finish before it started
  function bit durable(int unsigned ns, longint unsigned chunk, cbg_ref_write write, bit acked);
    longint unsigned addr = cfg.ns[ns].l2p_base + 8 * chunk;
    logic [63:0] entry = acked ? dram.peek_acked_qword(addr) : dram.peek_qword(addr);
    content_t allowed[$];
    store.not_before(ns, chunk, write, allowed);
    foreach (allowed[i]) begin
      if (allowed[i] == 0 && entry[41:40] != 2'd2) return 1;
      if (allowed[i] != 0 && entry[41:40] == 2'd2 && entry[39:0] < cfg.blk_count && block_holds(
              entry[39:0], allowed[i]
          ))
        return 1;
    end
    return 0;
  endfunction

  // At a completion only acknowledged DRAM writes count
  function void check_durable(int unsigned ns, longint unsigned chunk, cbg_ref_write write,
                              string what, bit acked = 1);
    longint unsigned addr = cfg.ns[ns].l2p_base + 8 * chunk;
    logic [63:0] entry;
    if (durable(ns, chunk, write, acked)) return;
    entry = acked ? dram.peek_acked_qword(addr) : dram.peek_qword(addr);
    fail($sformatf(
         "%s: ns %0d chunk %0d L2P %h in DRAM does not name %s",
         what,
         ns + 1,
         chunk,
         entry,
         content_name(
             write.content
         )
         ));
  endfunction

  // Reads the image and checks every invariant; settles the reference store
  // to what the image holds
  function void check();
    int unsigned refs[longint unsigned];
    int unsigned in_ring[longint unsigned];
    longint unsigned counts[longint unsigned];
    int unsigned block_domain[longint unsigned];
    logic [1:0] loc_kind[longint unsigned];
    longint unsigned loc_bucket[longint unsigned];
    int unsigned loc_slot[longint unsigned];
    longint unsigned content_block[string];
    string seen_digest[string];
    longint unsigned entry_block[string];
    logic [255:0] entry_digest[string];
    longint unsigned position;
    longint unsigned buckets = longint'(1) << cfg.index_log2_buckets;
    int unsigned errors_before = errors;
    int unsigned zeros = 0;
    checks++;

    // Free ring between head and tail
    position = cfg.ring_head;
    while (position != cfg.ring_tail) begin
      longint unsigned block = dram.peek_qword(cfg.ring_base + 8 * position) & 40'hff_ffff_ffff;
      if (after_dram_error && dram.write_lost(cfg.ring_base + 8 * position)) begin
        position = (position + 1) % cfg.ring_entries;
        continue;
      end
      if (block >= cfg.blk_count)
        fail($sformatf("ring entry %0d holds block %0d past the end", position, block));
      else if (in_ring.exists(block) && !after_dram_error)
        fail($sformatf("block %0d is in the free ring twice", block));
      in_ring[block] = 1;
      position = (position + 1) % cfg.ring_entries;
    end

    // Block table
    for (longint unsigned block = 0; block < cfg.blk_count; block++) begin
      logic [127:0] entry = dram.peek_entry16(cfg.blk_table_base + 16 * block);
      counts[block] = entry[31:0];
      block_domain[block] = entry[35:32];
      loc_kind[block] = entry[37:36];
      loc_bucket[block] = entry[67:38];
      loc_slot[block] = entry[73:68];
    end

    // L2P of every enabled namespace against the reference
    foreach (cfg.ns[ns]) begin
      if (!cfg.ns[ns].enabled) continue;
      for (longint unsigned chunk = 0; chunk < cfg.ns[ns].chunks(); chunk++) begin
        logic [63:0] entry = dram.peek_qword(cfg.ns[ns].l2p_base + 8 * chunk);
        longint unsigned block = entry[39:0];
        content_t options[$];
        content_t actual;
        bit matched = 0;
        store.candidates(ns, chunk, tb_cycle, tb_cycle, options);
        if (after_dram_error && dram.write_lost(cfg.ns[ns].l2p_base + 8 * chunk)) begin
          store.history_contents(ns, chunk, options);
        end
        case (entry[41:40])
          2'd0, 2'd1: begin
            if (entry[41:40] == 2'd1) zeros++;
            actual  = '0;
            matched = options.size() == 0;
            foreach (options[i]) if (options[i] == 0) matched = 1;
          end
          2'd2: begin
            if (block >= cfg.blk_count) begin
              fail($sformatf("ns %0d chunk %0d maps block %0d past the end", ns, chunk, block));
              continue;
            end
            // A lost L2P line may name a block that was freed since
            if (!(after_dram_error && dram.write_lost(cfg.ns[ns].l2p_base + 8 * chunk))) refs[block]++;
            if (block_domain[block] != cfg.ns[ns].domain && !(after_dram_error &&
                (dram.write_lost(cfg.ns[ns].l2p_base + 8 * chunk) ||
                 dram.write_lost(cfg.blk_table_base + 16 * block)))) begin
              fail($sformatf(
                   "ns %0d (domain %0d) chunk %0d maps block %0d of domain %0d",
                   ns,
                   cfg.ns[ns].domain,
                   chunk,
                   block,
                   block_domain[block]
                   ));
            end
            foreach (options[i]) begin
              if (!matched && options[i] != 0 && block_holds(block, options[i])) begin
                matched = 1;
                actual  = options[i];
              end
            end
            if (matched && cfg.ns[ns].dedup && expect_indexed && !after_dram_error) begin
              string name = $sformatf("%0d/%h", cfg.ns[ns].domain, actual);
              if (content_block.exists(name) && content_block[name] != block) begin
                fail($sformatf(
                     "domain %0d holds %s in blocks %0d and %0d",
                     cfg.ns[ns].domain,
                     content_name(
                         actual
                     ),
                     content_block[name],
                     block
                     ));
              end
              content_block[name] = block;
            end
          end
          default: fail($sformatf("ns %0d chunk %0d has L2P state 3", ns, chunk));
        endcase
        if (!matched) begin
          string names = "";
          foreach (options[i]) names = {names, " ", content_name(options[i])};
          fail($sformatf("ns %0d chunk %0d: L2P %h holds none of%s", ns, chunk, entry, names));
        end else begin
          store.settle(ns, chunk, actual);
        end
      end
    end

    // Counts and the free partition
    for (longint unsigned block = 0; block < cfg.blk_count; block++) begin
      longint unsigned expected = refs.exists(block) ? refs[block] : 0;
      if (count_offset.exists(block)) expected += count_offset[block];
      if (after_dram_error) begin
        if (dram.write_lost(cfg.blk_table_base + 16 * block)) continue;
        if (counts[block] < expected) begin
          fail($sformatf(
               "block %0d count %0d is below the %0d L2P entries naming it",
               block,
               counts[block],
               expected
               ));
        end
        if (expected != 0 && in_ring.exists(block))
          fail($sformatf("block %0d is referenced and in the free ring", block));
        continue;
      end
      if (counts[block] != expected) begin
        fail($sformatf(
             "block %0d count %0d, %0d L2P entries name it", block, counts[block], expected));
      end
      if (counts[block] == 0 && !in_ring.exists(block))
        fail($sformatf("block %0d is neither free nor used", block));
      if (counts[block] != 0 && in_ring.exists(block))
        fail($sformatf("block %0d is used and in the free ring", block));
    end

    // Index buckets and overflow store, not trusted after a DRAM error
    for (
        longint unsigned slot = 0;
        slot < (after_dram_error ? 0 : buckets * 4 + cfg.overflow_entries);
        slot++
    ) begin
      bit overflow = slot >= buckets * 4;
      longint unsigned addr = overflow ? cfg.overflow_base() + 64 * (slot - buckets * 4) :
          cfg.index_base + 64 * slot;
      cbg_pkg::line_t line = dram.peek_line(addr);
      logic [255:0] digest = line[255:0];
      longint unsigned block = line[295:256];
      int unsigned domain = line[299:296];
      string name = $sformatf("%0d/%h", domain, digest);
      string where = overflow ? $sformatf(
          "overflow %0d", slot - buckets * 4
      ) : $sformatf(
          "bucket %0d slot %0d", slot / 4, slot % 4
      );
      if (!line[300]) continue;
      if (seen_digest.exists(name))
        fail($sformatf(
             "domain %0d digest %h at %s and %s", domain, digest[31:0], seen_digest[name], where));
      seen_digest[name] = where;
      if (!overflow && slot / 4 != (digest & (buckets - 1)) && slot / 4 != ((digest >> 32) & (buckets - 1))) begin
        fail($sformatf(
             "%s holds a digest of buckets %0d and %0d",
             where,
             digest & (buckets - 1),
             (digest >> 32) & (buckets - 1)
             ));
      end
      if (block >= cfg.blk_count) begin
        fail($sformatf("%s names block %0d past the end", where, block));
        continue;
      end
      entry_block[where]  = block;
      entry_digest[where] = digest;
      if (counts[block] == 0) fail($sformatf("%s names free block %0d", where, block));
      if (block_domain[block] != domain) begin
        fail($sformatf(
             "%s of domain %0d names block %0d of domain %0d",
             where,
             domain,
             block,
             block_domain[block]
             ));
      end
      if (overflow ? (loc_kind[block] != 2 || loc_slot[block] != slot - buckets * 4) :
          (loc_kind[block] != 1 || loc_bucket[block] != slot / 4 || loc_slot[block] != slot % 4)) begin
        fail($sformatf(
             "%s names block %0d whose location is kind %0d bucket %0d slot %0d",
             where,
             block,
             loc_kind[block],
             loc_bucket[block],
             loc_slot[block]
             ));
      end
      if (counts[block] != 0 && digest_of_block(domain, block) != digest) begin
        fail($sformatf(
             "%s digest %h is not the salted digest of block %0d", where, digest[31:0], block));
      end
    end

    // Every live block's location leads back to it
    for (longint unsigned block = 0; block < cfg.blk_count; block++) begin
      string where;
      if (counts[block] == 0 || after_dram_error) continue;
      if (!flash.written.exists(block))
        fail($sformatf("block %0d is used but was never written", block));
      case (loc_kind[block])
        2'd0: if (expect_indexed) fail($sformatf("block %0d is used but not indexed", block));
        2'd1: where = $sformatf("bucket %0d slot %0d", loc_bucket[block], loc_slot[block]);
        2'd2: where = $sformatf("overflow %0d", loc_slot[block]);
        default: fail($sformatf("block %0d location kind 3", block));
      endcase
      // A block whose entry was replaced or deleted (count saturated or
      // dying) may keep its old location while the slot is empty or holds
      // its own digest
      if (where != "" && (!entry_block.exists(where) || entry_block[where] != block)) begin
        if (entry_block.exists(
                where
            ) && entry_digest[where] != digest_of_block(
                block_domain[block], block
            )) begin
          fail($sformatf("block %0d points to %s, which does not name it", block, where));
        end
      end
    end

    unique_seen = refs.size();
    zero_seen = zeros;
    duplicate_seen = 0;
    foreach (refs[block]) duplicate_seen += refs[block] - 1;
    if (used_before > refs.size()) freed_seen += used_before - refs.size();
    used_before = refs.size();
    $display(
        "image check %0d at cycle %0d: %0d blocks used, %0d free, %0d index entries, %0d errors",
        checks, tb_cycle, refs.size(), in_ring.size(), seen_digest.size(), errors - errors_before);
  endfunction
endclass
