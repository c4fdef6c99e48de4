// Shared testbench helpers

longint unsigned tb_cycle;

// Reset generation count, so that a thread started before a reset can tell
// that its world is gone and stop quietly
int unsigned tb_epoch;

// xorshift64 generator, seeded from +seed so both simulators draw the same
// stimulus
class cbg_rng;
  local logic [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  function logic [63:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    logic [63:0] span;
    if (high <= low) return low;
    span = 64'(high - low) + 1;
    return low + int'(next() % span);
  endfunction

  function bit chance(int unsigned percent);
    return (next() % 100) < percent;
  endfunction

  function cbg_rng fork_child();
    cbg_rng child = new(next());
    return child;
  endfunction
endclass

// A chunk's content is eight 32-bit sector ids; id 0 is a zero sector and
// every other id names one pseudo-random 512-byte pattern.
typedef logic [8*32-1:0] content_t;

function automatic logic [63:0] mix64(logic [63:0] value);
  logic [63:0] z = value + 64'h9e37_79b9_7f4a_7c15;
  z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
  z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
  return z ^ (z >> 31);
endfunction

function automatic logic [31:0] sector_id(content_t content, int unsigned sector);
  return content[sector*32+:32];
endfunction

function automatic cbg_pkg::line_t content_line(content_t content, int unsigned line);
  cbg_pkg::line_t data;
  logic [31:0] id = content[(line/8)*32+:32];
  data = '0;
  if (id != 0) begin
    for (int word = 0; word < 8; word++) begin
      data[word*64+:64] = mix64({id, 16'(line % 8), 16'(word)});
    end
  end
  return data;
endfunction

// Full-chunk content whose sectors are all distinct, from one value
function automatic content_t content_of(int unsigned value);
  content_t content;
  for (int sector = 0; sector < 8; sector++) begin
    content[sector*32+:32] = {value[28:0], 3'(sector)};
  end
  return content;
endfunction

function automatic string content_name(content_t content);
  if (content == '0) return "zero";
  return $sformatf("c%0h", content[31:3]);
endfunction
