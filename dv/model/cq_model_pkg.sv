// Reference model package

package cq_model_pkg;

  import cq_pkg::*;

  `include "cq_ref_model.sv"

endpackage
