// c2c_env_pkg: the class-based top-level environment: message item, VC agents, reference
// model, environment and tests (one class per file, included here in dependency order).
`timescale 1ps / 1fs
package c2c_env_pkg;

  import c2c_cov_pkg::*;
  `include "c2c_msg.sv"
  `include "c2c_msg_stream.sv"
  `include "c2c_coverage.sv"
  `include "c2c_ref_model.sv"
  `include "c2c_loopback_model.sv"
  `include "c2c_vc_driver.sv"
  `include "c2c_vc_monitor.sv"
  // --- register and debug verification ---
  `include "apb/c2c_apb_xfer.sv"
  `include "apb/c2c_apb_driver.sv"
  `include "apb/c2c_apb_monitor.sv"
  `include "apb/c2c_reg.sv"
  `include "apb/c2c_reg_model.sv"
  `include "apb/c2c_reg_agent.sv"
  `include "dbg/c2c_cnt_check.sv"
  `include "axi/c2c_axi_burst.sv"
  `include "axi/c2c_axi_mem_slave.sv"
  `include "sb/c2c_sb_monitor.sv"
  // --- end register and debug verification ---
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
  // --- register and debug verification tests ---
  `include "tests/c2c_test_reg_access.sv"
  `include "tests/c2c_test_reg_base.sv"
  `include "tests/c2c_test_reg_inject.sv"
  `include "tests/c2c_test_reg_repair.sv"
  `include "tests/c2c_test_reg_clear_failed.sv"
  `include "tests/c2c_test_reg_prbs.sv"
  `include "tests/c2c_test_reg_flush.sv"
  `include "tests/c2c_test_reg_qos.sv"
  `include "tests/c2c_test_reg_timer.sv"
  `include "tests/c2c_test_reg_tslot.sv"
  `include "tests/c2c_test_dbg_base.sv"
  `include "tests/c2c_test_dbg_drain.sv"
  `include "tests/c2c_test_dbg_race.sv"
  `include "tests/c2c_test_sb_remote.sv"
  `include "tests/c2c_test_sb_errors.sv"
  `include "tests/c2c_test_sb_stuck.sv"
  `include "tests/c2c_test_sb_repair.sv"
  `include "tests/c2c_test_reg_loopback.sv"
  // --- end register and debug verification tests ---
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
