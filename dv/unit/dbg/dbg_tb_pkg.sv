// dbg_tb_pkg: types, specification helpers and classes of the debug-unit bench.
//
// Function: the event codes and trace groups of the specification's event table
//           (Events: Singletons, Groups, Trace groups), written here independently of the
//           design, the trace entry fields of the debug unit's page, and the bench classes,
//           one per file, included in dependency order.
// Latency:  none.
// Handshakes: none.
package dbg_tb_pkg;

  import gys_reg_pkg::*;

  localparam int unsigned NCODES = 512;
  localparam int unsigned MAXV = 8;
  localparam int unsigned MAXL = 8;

  localparam int unsigned NGROUPS = 11;  // trace groups (TRACE_MASK bits)
  localparam int unsigned NO_GROUP = 99;  // counted, not traced: the FEC groups
  localparam int unsigned NBINS = 8;  // FEC histogram bins (1 to 8 corrected symbols)

  typedef bit [NCODES-1:0] codes_t;
  typedef bit [127:0] entry_t;
  typedef bit [NGROUPS-1:0] gmask_t;
  typedef bit [MAXL:0][3:0] sym_t;  // corrected symbols per physical lane

  int unsigned n_errors;

  function automatic void fail(string msg);
    n_errors++;
    $display("ERROR @%0t: %s", $time, msg);
    if (n_errors > 20) $fatal(1, "too many errors");
  endfunction

  // Specification: per-VC code 0x040 + 8 g + vc; per-lane code 0x100 + 16 g + lane.
  function automatic int unsigned vc_code(int unsigned g, int unsigned v);
    return 'h040 + 8 * g + v;
  endfunction

  function automatic int unsigned lane_code(int unsigned g, int unsigned l);
    return 'h100 + 16 * g + l;
  endfunction

  // Codes that can fire in a configuration (absent VCs and lanes never fire).
  function automatic codes_t valid_codes(int unsigned vcs, int unsigned lanes);
    codes_t c;
    c = '0;
    for (int i = 'h001; i <= 'h003; i++) c[i] = 1;
    for (int i = 'h008; i <= 'h012; i++) c[i] = 1;
    for (int i = 'h020; i <= 'h03C; i++) c[i] = 1;
    for (int g = 0; g < 9; g++) for (int v = 0; v < vcs; v++) c[vc_code(g, v)] = 1;
    for (int g = 0; g < 9; g++) for (int l = 0; l <= lanes; l++) c[lane_code(g, l)] = 1;
    for (int g = 9; g < 11; g++) for (int l = 0; l < lanes; l++) c[lane_code(g, l)] = 1;
    for (int k = 0; k < NBINS; k++) c[lane_code(11, k)] = 1;  // FEC_HIST: bin k
    for (int l = 0; l <= lanes; l++) c[lane_code(12, l)] = 1;  // FEC_SYM: physical lane
    return c;
  endfunction

  // FEC groups (event table): histogram bins and corrected symbols per physical lane.
  function automatic bit is_hist(int unsigned code);
    return code >= lane_code(11, 0) && code < lane_code(11, NBINS);
  endfunction

  function automatic bit is_sym(int unsigned code);
    return code >= lane_code(12, 0) && code < lane_code(13, 0);
  endfunction

  function automatic bit is_lane(int unsigned code);
    return (code >= 'h020 && code < 'h040) || code >= 'h100;
  endfunction

  function automatic bit is_slots(int unsigned code);
    return code >= 'h048 && code < 'h050;
  endfunction

  // Trace groups (specification, Trace groups); the FEC groups are in none.
  function automatic int unsigned group_of(int unsigned code);
    if (code < 'h008) return 0;
    if (code < 'h020) return 1;
    if (code < 'h02C) return 2;
    if (code < 'h035) return 3;
    if (code >= 'h039 && code <= 'h03C) return 10;
    if (code < 'h040) return 4;
    if (code < 'h070) return 5;
    if (code < 'h100) return 6;
    case ((code - 'h100) / 16)
      1, 2: return 8;
      3, 4: return 9;
      11, 12: return NO_GROUP;
      default: return 7;
    endcase
  endfunction

  // Whether a code is captured under a TRACE_MASK value.
  function automatic bit traced(gmask_t mask, int unsigned code);
    int unsigned g;
    g = group_of(code);
    return (g < NGROUPS) && mask[g];
  endfunction

  // Trace entry fields (debug unit page, entry format).
  function automatic int unsigned e_ts(entry_t e);
    return e[31:0];
  endfunction
  function automatic bit e_wrap(entry_t e);
    return e[32];
  endfunction
  function automatic bit e_marker(entry_t e);
    return e[33];
  endfunction
  function automatic bit e_lane(entry_t e);
    return e[34];
  endfunction
  function automatic int unsigned e_code(entry_t e);
    return e[44:36];
  endfunction
  function automatic int unsigned e_count(entry_t e);
    return e[47:45];
  endfunction
  function automatic int unsigned e_index(entry_t e);
    return e[51:48];
  endfunction
  function automatic bit [43:0] e_lane_ctx(entry_t e);
    return e[95:52];
  endfunction
  function automatic int unsigned e_credit(entry_t e);
    return e[62:52];
  endfunction

  `include "dbg_model.svh"
  `include "dbg_evt_driver.svh"
  `include "dbg_reg_driver.svh"
  `include "dbg_axi_mem.svh"
  `include "dbg_trace_check.svh"
  `include "dbg_env.svh"
  `include "dbg_test.svh"

endpackage
