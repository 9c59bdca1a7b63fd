// Datapath reference model

package ous_model_pkg;
  `include "ous_defs.vh"
  `include "ous_regs.vh"
  `include "ous_model_util.svh"
  `include "ous_beat.svh"
  `include "ous_fe_model.svh"
  `include "ous_fse_model.svh"
  `include "ous_acq_model.svh"
  `include "ous_itp_model.svh"
  `include "ous_jeq_model.svh"
  `include "ous_tl_model.svh"
  `include "ous_sm_model.svh"
  `include "ous_dp_model.svh"
endpackage
