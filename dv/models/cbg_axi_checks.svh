// Master-side checks of AXI4 channels, shared by the host and DRAM models

// VALID and payload of one channel, held from an offer until READY
class cbg_hold_check;
  string name;
  bit offered;
  logic [1023:0] payload;

  function new(string name);
    this.name = name;
  endfunction

  function void clear();
    offered = 0;
  endfunction

  // Called once a cycle at the sample point
  function void check(logic valid, logic ready, logic [1023:0] value);
    if (offered) begin
      if (valid !== 1'b1) $error("%s: VALID dropped before READY", name);
      else if (value !== payload) $error("%s: payload changed before READY", name);
    end
    offered = valid === 1'b1 && ready !== 1'b1;
    payload = value;
  endfunction
endclass

// Ready rules of an AXI4 slave's write channels, and the master's side of
// them. A slave may wait for write data before AWREADY (aw_with_w), for the
// burst's AWVALID before WREADY (w_after_aw), or both. In aw_with_own_w the
// address waits for the first beat of its own burst, which aw_with_w would
// also take a beat of an earlier burst for.
class cbg_axi_write_order;
  string name;
  bit aw_waits_for_w;
  bit aw_waits_for_own_w;
  bit w_waits_for_aw;

  // Cycles an address may wait with AWREADY low and none of its data offered
  int unsigned w_wait_limit = 1000;

  // The self-test turns the report off and reads stalled instead
  bit report_stalls = 1;
  bit stalled;

  longint unsigned aw_taken;
  longint unsigned w_bursts;
  int unsigned w_beats;
  int unsigned aw_lengths[$];
  int unsigned w_lengths[$];
  int unsigned aw_stalled;

  // Addresses taken in the cycle of their own first beat, and after it
  int unsigned aw_with_first_beat;
  int unsigned aw_after_data;

  function new(string name, string plusarg);
    string mode = "coin";
    this.name = name;
    void'($value$plusargs({plusarg, "=%s"}, mode));
    set_mode(mode);
  endfunction

  function void set_mode(string mode);
    case (mode)
      "coin": {aw_waits_for_w, aw_waits_for_own_w, w_waits_for_aw} = 3'b000;
      "aw_with_w": {aw_waits_for_w, aw_waits_for_own_w, w_waits_for_aw} = 3'b100;
      "aw_with_own_w": {aw_waits_for_w, aw_waits_for_own_w, w_waits_for_aw} = 3'b110;
      "w_after_aw": {aw_waits_for_w, aw_waits_for_own_w, w_waits_for_aw} = 3'b001;
      "both": {aw_waits_for_w, aw_waits_for_own_w, w_waits_for_aw} = 3'b101;
      default: $fatal(1, "%s: unknown ready mode %s", name, mode);
    endcase
  endfunction

  function void clear();
    aw_taken = 0;
    w_bursts = 0;
    w_beats  = 0;
    aw_lengths.delete();
    w_lengths.delete();
    aw_stalled = 0;
    stalled = 0;
    aw_with_first_beat = 0;
    aw_after_data = 0;
  endfunction

  // Beats of the burst at the head of the address channel were taken
  function bit data_started();
    return w_bursts > aw_taken || (w_bursts == aw_taken && w_beats > 0);
  endfunction

  function bit w_allowed(logic awvalid);
    return !w_waits_for_aw || w_bursts < aw_taken + (awvalid === 1'b1);
  endfunction

  // A beat taken now is the head address's own first beat only when every
  // earlier burst has all its data
  function bit own_first_beat(logic wvalid, logic wready);
    return w_bursts == aw_taken && w_beats == 0 && wvalid === 1'b1 && wready === 1'b1;
  endfunction

  function bit aw_allowed(logic wvalid, logic wready);
    if (!aw_waits_for_w || data_started()) return 1;
    if (aw_waits_for_own_w) return own_first_beat(wvalid, wready);
    return wvalid === 1'b1 && wready === 1'b1;
  endfunction

  function void sample (logic awvalid, logic awready, logic [7:0] awlen, logic wvalid, logic wready,
                        logic wlast);
    // WVALID must not wait for AWREADY
    if (awvalid === 1'b1 && awready !== 1'b1 && wvalid !== 1'b1 && !data_started()) begin
      if (++aw_stalled == w_wait_limit) begin
        stalled = 1;
        if (report_stalls) begin
          $error("%s: address offered %0d cycles with AWREADY low and no write data", name,
                 aw_stalled);
          // Nothing can move after this in the modes that wait for data
          if (aw_waits_for_w) $fatal(1, "%s: write channels deadlocked", name);
        end
      end
    end else begin
      aw_stalled = 0;
    end

    if (awvalid === 1'b1 && awready === 1'b1) begin
      if (own_first_beat(wvalid, wready)) aw_with_first_beat++;
      else if (data_started()) aw_after_data++;
      else if (aw_waits_for_own_w) $error("%s: address taken before its own first beat", name);
      aw_lengths.push_back(awlen + 1);
      aw_taken++;
    end
    if (wvalid === 1'b1 && wready === 1'b1) begin
      w_beats++;
      if (wlast === 1'b1) begin
        w_lengths.push_back(w_beats);
        w_bursts++;
        w_beats = 0;
      end else if (w_beats == 257) begin
        $error("%s: W burst past 256 beats without WLAST", name);
      end
    end

    // Beats of each burst against its AWLEN
    while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
      int unsigned expected = aw_lengths.pop_front();
      int unsigned seen = w_lengths.pop_front();
      if (seen != expected) begin
        $error("%s: W burst of %0d beats for AWLEN %0d", name, seen, expected - 1);
      end
    end
  endfunction
endclass
