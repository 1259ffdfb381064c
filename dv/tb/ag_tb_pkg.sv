`timescale 1fs / 1fs

package ag_tb_pkg;
  `include "ag_defs.vh"
  `include "ag_regmap.vh"
  `include "ag_py.svh"
  `include "ag_frontend.svh"
  `include "ag_apb_agent.svh"
  `include "ag_regs_mirror.svh"
  `include "ag_scoreboard.svh"
  `include "ag_scoreboard_va.svh"
  `include "ag_monitors.svh"
  `include "ag_live.svh"
  `include "ag_env.svh"
  typedef class ag_test_select_lock;
  `include "ag_tests.svh"
  `include "ag_tests_adapt.svh"
  `include "ag_tests_status.svh"
  `include "ag_tests_va.svh"
  `include "ag_tests_cov.svh"
  `include "ag_tests_true_bits.svh"
  `include "ag_tests_lock_guard.svh"
  `include "ag_tests_lock.svh"
endpackage
