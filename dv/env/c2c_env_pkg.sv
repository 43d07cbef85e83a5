// c2c_env_pkg: the class-based top-level environment: message item, VC agents, reference
// model, environment and tests (one class per file, included here in dependency order).
`timescale 1ps / 1fs
package c2c_env_pkg;

  import c2c_cov_pkg::*;
  `include "c2c_msg.sv"
  `include "c2c_msg_stream.sv"
  `include "c2c_coverage.sv"
  `include "c2c_ref_model.sv"
  `include "c2c_vc_driver.sv"
  `include "c2c_vc_monitor.sv"
  `include "c2c_env.sv"
  `include "tests/c2c_test_base.sv"
  `include "tests/c2c_test_linkup.sv"
  `include "tests/c2c_test_latency.sv"
  `include "tests/c2c_test_throughput.sv"
  `include "tests/c2c_test_one_vc.sv"
  `include "tests/c2c_test_random.sv"
  `include "tests/c2c_test_reset.sv"
  `include "tests/c2c_test_crc_error.sv"
  `include "tests/c2c_test_ber.sv"
  `include "tests/c2c_test_lane_death.sv"
  // ---- Lane repair and link-layer races ----
  `include "tests/c2c_test_degrade.sv"
  `include "tests/c2c_test_width_return.sv"
  `include "tests/c2c_test_join_late.sv"
  `include "tests/c2c_test_am_watchdog.sv"
  `include "tests/c2c_test_nack_in_replay.sv"
  `include "tests/c2c_test_death_in_replay.sv"
  `include "tests/c2c_test_seq_wrap.sv"
  `include "tests/c2c_test_skip_at_am.sv"
  // ---- end ----
endpackage
