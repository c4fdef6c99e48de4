// Top-level testbench classes: device models, reference model and tests

package cbg_top_tb_pkg;
  import cbg_pkg::*;

  `include "cbg_tb_util.svh"
  `include "cbg_tb_config.svh"
  `include "cbg_axi_checks.svh"
  `include "cbg_host_mem.svh"
  `include "cbg_host_axi.svh"
  `include "cbg_axil_master.svh"
  `include "cbg_host_cmd.svh"
  `include "cbg_sgl_ref.svh"
  `include "cbg_host_nvme.svh"
  `include "cbg_dram_model.svh"
  `include "cbg_flash_model.svh"
  `include "cbg_fw_model.svh"
  `include "cbg_ref_store.svh"
  `include "cbg_scoreboard.svh"
  `include "cbg_image_checker.svh"
  `include "cbg_top_env.svh"
  `include "cbg_top_tests.svh"
endpackage
