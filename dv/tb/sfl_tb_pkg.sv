// Sawfish-LSU testbench package
package sfl_tb_pkg;
  import sfl_pkg::*;

  typedef class sfl_tb_mh_tests;

  `include "sfl_tb_base.svh"
  `include "sfl_tb_axioms.svh"
  `include "sfl_tb_refmodel.svh"
  `include "sfl_tb_core.svh"
  `include "sfl_tb_stimulus.svh"
  `include "sfl_tb_l2.svh"
  `include "sfl_tb_walker.svh"
  `include "sfl_tb_l1_agent.svh"
  `include "sfl_tb_env.svh"
  `include "sfl_tb_selfcheck.svh"
  `include "sfl_tb_tests.svh"
  `include "sfl_tb_axioms_check.svh"
  `include "sfl_tb_litmus.svh"
  `include "sfl_tb_trace.svh"
  `include "sfl_tb_replay.svh"
  `include "sfl_tb_tests_errors.svh"
  `include "sfl_tb_tests_protocol.svh"
  `include "sfl_tb_tests_mh.svh"
endpackage
