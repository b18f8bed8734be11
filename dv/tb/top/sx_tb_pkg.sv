// Top-level testbench classes
package sx_tb_pkg;
  import sx_pkg::*;
  import sx_ref_pkg::*;
  import sx_ref_trk_pkg::*;
  import sx_signal_pkg::*;

  `include "sx_tb_regs.svh"
  `include "sx_tb_log.svh"
  `include "sx_tb_axil.svh"
  `include "sx_tb_mem.svh"
  `include "sx_tb_fe.svh"
  `include "sx_tb_ring.svh"
  `include "sx_tb_chan.svh"
  `include "sx_tb_check.svh"
  `include "sx_tb_env.svh"
  `include "sx_tb_tests.svh"
  `include "sx_tb_tests_trk.svh"
  `include "sx_tb_tests_sys.svh"
  `include "sx_tb_tests_mode.svh"
  `include "sx_tb_tests_tick.svh"
  `include "sx_tb_tests_fair.svh"
  `include "sx_tb_tests_release.svh"
  `include "sx_tb_tests_load.svh"
  `include "sx_tb_tests_rec.svh"
  `include "sx_tb_tests_overrun.svh"
  `include "sx_tb_tests_lost.svh"
  `include "sx_tb_tests_search_rec.svh"
  `include "sx_tb_tests_slew.svh"
endpackage
