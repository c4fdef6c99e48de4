# Top-level failures

Each case gives the stimulus, what the specification and the reference model
expect, and what the block did. Cases are removed when their test passes.

## Outputs high during reset with a random initial state

- Stimulus: `first_cycle_access` seed 23 in Verilator with
  `+verilator+rand+reset+2 +verilator+seed+5` (the Makefile's options), and
  likewise `planned_reset` seed 22 and `reset_mid_traffic` seed 21. `rst_n`
  is held low for eight cycles from time 0, and the testbench samples every
  ready and valid output of the block on each falling edge while it is low.
- Expected: the interface specification (Clock and reset) says every ready
  and valid output is low while `rst_n` is low.
- Seen (build of 12:37): `s_bar_bvalid`, `s_bar_arready`, `s_bar_rvalid`,
  `s_mgmt_awready`, `s_mgmt_arready`, `m_host_awvalid`, `m_host_wvalid`,
  `m_host_bready`, `m_dram_awvalid`, `m_dram_bready`, `flash_cmd_valid`,
  `flash_cpl_ready` and `flash_rd_tready` are high in every cycle of the
  reset, from time 4 on. Other seeds give other sets, and with
  `+verilator+rand+reset+0` none is high, so these outputs keep their initial
  values through reset instead of being cleared by it. After reset the tests
  run normally. In the simulator from `tools/` the same tests see every
  output low during reset since the RTL of about 12:30 (an earlier build had
  eight ready outputs tied high).
