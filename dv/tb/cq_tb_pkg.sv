// Top-level testbench classes

package cq_tb_pkg;
  import cq_pkg::*;
  import cq_model_pkg::*;
  import cq_post_check_pkg::*;

  typedef class cq_env;

  `include "cq_tb_config.svh"
  `include "cq_code_table.svh"
  `include "cq_round.svh"
  `include "cq_apb_driver.svh"
  `include "cq_axis_driver.svh"
  `include "cq_ff_monitor.svh"
  `include "cq_result_monitor.svh"
  `include "cq_axi_memory.svh"
  `include "cq_ring_host.svh"
  `include "cq_env.svh"
  `include "cq_tests.svh"
  `include "cq_tests_ring.svh"
  `include "cq_tests_boundary.svh"
  `include "cq_tests_slot.svh"
  `include "cq_tests_soft.svh"
  `include "cq_tests_codes.svh"
  `include "cq_tests_mem3.svh"
  `include "cq_tests_review.svh"
  `include "cq_tests_post.svh"
endpackage
