// Soft detector reference model

package ous_det_model_pkg;
  `include "ous_det_defs.vh"
  `include "ous_det_regs.vh"
  `include "ous_det_model.svh"
endpackage
