// Testbench classes of the detector

package ous_det_tb_pkg;
  import ous_det_model_pkg::*;
  import ous_det_timing_pkg::*;

  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"
  `include "ous_det_report.svh"
  `include "ous_det_items.svh"
  `include "ous_det_drivers.svh"
  `include "ous_det_ctl_model.svh"
  `include "ous_det_scoreboard.svh"
  `include "ous_det_env.svh"
  `include "ous_det_tests.svh"
endpackage
