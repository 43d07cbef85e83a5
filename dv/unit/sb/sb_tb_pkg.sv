// sb_tb_pkg: classes of the sideband bench, one per file, in dependency order.
//
// Function: packet fields and CRC (from the unit page), channel, monitor, register-bus
//           driver, register-file model, reference model, environment and tests (the EVENT
//           pulse test in its own class, run by sb_test).
// Latency:  none.
// Handshakes: none.
package sb_tb_pkg;
  `include "sb_pkt.svh"
  `include "sb_channel.svh"
  `include "sb_monitor.svh"
  `include "sb_bus_driver.svh"
  `include "sb_regfile.svh"
  `include "sb_ref_model.svh"
  `include "sb_env.svh"
  `include "sb_test_event_pulse.svh"
  `include "sb_test.svh"
endpackage
