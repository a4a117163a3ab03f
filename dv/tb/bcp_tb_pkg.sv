`timescale 1ns / 100fs
`include "bcp_defs.vh"

package bcp_tb_pkg;

  typedef struct packed {
    logic [49:0] time50;
    logic [4:0]  module_id;
    logic [7:0]  crystal;
    logic [11:0] energy;
  } bcp_single_t;

  typedef struct {
    longint unsigned cycle;
    int              lane;
    logic [71:0]     word;
  } bcp_link_xfer_t;

  `include "bcp_tb_common.svh"
  `include "bcp_link_model.svh"
  `include "bcp_link_monitor.svh"
  `include "bcp_dram_model.svh"
  `include "bcp_apb_driver.svh"
  `include "bcp_gate_driver.svh"
  `include "bcp_watchdog.svh"
  `include "bcp_singles_gen.svh"
  `include "bcp_env.svh"
  `include "bcp_model.svh"
  `include "bcp_hist_model.svh"
  `include "bcp_scoreboard.svh"
  `include "../tests/bcp_tests.svh"
  `include "../tests/bcp_release_tests.svh"
  `include "../tests/bcp_hist_tests.svh"
  `include "../tests/bcp_closure_tests.svh"
  `include "../tests/bcp_cover_tests.svh"
  `include "../tests/bcp_feature_tests.svh"
  `include "../tests/bcp_stall_tests.svh"
  `include "../tests/bcp_gap_tests.svh"
  `include "../tests/bcp_group_tests.svh"
  `include "../tests/bcp_edge_tests.svh"
  `include "../tests/bcp_flush_tests.svh"
  `include "../tests/bcp_restart_tests.svh"
  `include "bcp_tests.svh"

endpackage
