// Configuration the firmware model writes, kept for the checkers

class cbg_ns_setup;
  bit enabled;
  bit lba_4k = 1;
  int unsigned domain;
  bit dedup = 1;
  bit verify;
  bit const_time;
  longint unsigned size_lbas = 2048;
  longint unsigned l2p_base;
  int unsigned slot_floor = 16;
  int unsigned slot_cap = 256;
  int unsigned tag_floor = 8;
  int unsigned buf_floor = 8;
  int unsigned dispatch_weight = 1;
  int unsigned sha_weight = 1;
  int unsigned backend_weight = 1;

  function longint unsigned chunks();
    return lba_4k ? size_lbas : size_lbas / 8;
  endfunction
endclass

class cbg_dom_setup;
  logic [511:0] salt;
  logic [255:0] midstate;
  int unsigned sha_weight = 1;
  int unsigned backend_weight = 1;
  int unsigned backend_credits = 0;
  int unsigned way_mask = 0;
  int unsigned mshr_cap = 0;
  int unsigned ct_seed_unique = 0;
  int unsigned ct_seed_dup = 0;
endclass

class cbg_tb_config;
  bit arb_weighted;
  int unsigned arb_burst_log2 = 3;
  int unsigned wrr_high = 4;
  int unsigned wrr_medium = 2;
  int unsigned wrr_low = 1;
  int unsigned mdts_log2 = 5;
  longint unsigned index_base = 40'h00_0000_0000;
  int unsigned index_log2_buckets = 12;
  longint unsigned blk_table_base = 40'h01_0000_0000;
  longint unsigned blk_count = 4096;
  longint unsigned ring_base = 40'h02_0000_0000;
  longint unsigned ring_entries = 4097;
  longint unsigned ring_head;
  longint unsigned ring_tail;
  int unsigned overflow_entries = 64;
  int unsigned admin_reserve = 8;
  int unsigned shared_slots = 512;
  int unsigned shared_tags = 128;
  int unsigned shared_bufs = 128;
  // SGL built into the block, and the sizes of the configuration built
  bit sgl;
  int unsigned build_engines = 24;
  int unsigned build_tags = 256;
  cbg_ns_setup ns[32];
  cbg_dom_setup dom[16];

  function new();
    foreach (ns[i]) begin
      ns[i] = new();
      ns[i].l2p_base = 40'h03_0000_0000 + 40'h00_0100_0000 * i;
    end
    foreach (dom[i]) dom[i] = new();
  endfunction

  function longint unsigned overflow_base();
    return index_base + (longint'(1) << index_log2_buckets) * 256;
  endfunction
endclass
