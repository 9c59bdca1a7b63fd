// Testbench classes of the chained run

package ous_chain_pkg;
  import ous_model_pkg::*;
  import ous_tb_pkg::*;
  import ous_det_model_pkg::ous_det_model;
  import ous_det_tb_pkg::*;

  // Both packages of the detector hold these, so they are declared here
  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"

  `include "ous_chain_env.svh"
  `include "ous_chain_tests.svh"
endpackage
