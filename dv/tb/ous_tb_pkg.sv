// Testbench classes of the top-level environment

package ous_tb_pkg;
  import ous_model_pkg::*;

  `include "ous_channel.svh"
  `include "ous_report.svh"
  `include "ous_tb_types.svh"
  `include "ous_rx_sector.svh"
  `include "ous_nco_ref.svh"
  `include "ous_ctl_model.svh"
  `include "ous_pck_model.svh"
  `include "ous_drivers.svh"
  `include "ous_scoreboard.svh"
  `include "ous_eq_design.svh"
  `include "ous_zone_cfg.svh"
  `include "ous_env.svh"
  `include "ous_tests.svh"
endpackage
