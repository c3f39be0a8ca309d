// =============================================================================
// lroc_tb_pkg.sv : testbench models, reference model and tests
// =============================================================================
`timescale 1ns / 1ps
`include "lroc_defs.vh"

// The models compute in int and read packed fields into it throughout, so
// width warnings are waived for the testbench package only.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Coverage is read from rtl/ alone, so the testbench carries no counters of
// its own.
// verilator coverage_off

package lroc_tb_pkg;

  `include "lroc_tb_util.svh"
  `include "lroc_tb_cmd.svh"
  `include "lroc_tb_sensor.svh"
  `include "lroc_tb_lane.svh"
  `include "lroc_tb_record.svh"
  `include "lroc_tb_lumi.svh"
  `include "lroc_tb_model.svh"
  `include "lroc_tb_scoreboard.svh"
  `include "lroc_tb_env.svh"
  `include "lroc_tb_neighbor.svh"
  typedef class lroc_test_selftest;
  typedef class lroc_tests_readout;
  typedef class lroc_tests_errors;
  typedef class lroc_tests_services;
  typedef class lroc_tests_targets;
  typedef class lroc_tests_tree;
  typedef class lroc_tests_lumi;
  typedef class lroc_tests_chip;
  typedef class lroc_tests_merge;
  `include "lroc_tb_tests.svh"
  `include "lroc_tb_tests_readout.svh"
  `include "lroc_tb_tests_errors.svh"
  `include "lroc_tb_tests_services.svh"
  `include "lroc_tb_tests_targets.svh"
  `include "lroc_tb_tests_tree.svh"
  `include "lroc_tb_tests_lumi.svh"
  `include "lroc_tb_tests_chip.svh"
  `include "lroc_tb_tests_merge.svh"
  `include "lroc_tb_selftest.svh"

endpackage

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator coverage_on
