// =============================================================================
// crw_tb_pkg.sv : Top-level testbench classes
// =============================================================================

package crw_tb_pkg;
  import crw_pkg::*;

  // Bit flips of every RAM model, random and planted
  function automatic int unsigned ram_flips();
    return crw_ram_fault_pkg::flip_total();
  endfunction

  `include "crw_tb_util.svh"
  `include "crw_ref_model.svh"
  `include "crw_coverage.svh"
  `include "crw_scoreboard.svh"
  `include "crw_core_bfm.svh"
  `include "crw_mem_model.svh"
  `include "crw_axi_master.svh"
  `include "crw_apb_master.svh"
  `include "crw_env.svh"
  `include "crw_ref_regs.svh"
  `include "crw_tests_ras.svh"
  `include "crw_tests.svh"
  `include "crw_tests_coh.svh"
  `include "crw_tests_xdis.svh"
  `include "crw_tests_release.svh"
  `include "crw_tests_atomio.svh"
  `include "crw_tests_mnt.svh"
  `include "crw_tests_rules.svh"
  `include "crw_tests_cover.svh"
  `include "crw_tests_release2.svh"
  `include "crw_tests_ports.svh"
  `include "crw_tests_proterr.svh"
  `include "crw_tests_stall.svh"
  `include "crw_tests_share.svh"
  `include "crw_tests_hold.svh"

endpackage
