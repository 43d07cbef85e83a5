// fec_tb_pkg: types and classes of the gys_fec unit bench.
//
// Function: the port structs the bench samples and drives each lane cycle, the run-time
//           geometry, and the bench classes (each in its own file, included here in dependency
//           order). Expected values come from fec_ref_pkg, written from the specification.
// Latency:  none.
// Handshakes: none.
package fec_tb_pkg;

  import fec_ref_pkg::*;

  localparam int unsigned MAX_ROW_W = 1024;
  localparam int unsigned MAX_LANES = fec_ref_pkg::MAX_LANES;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef bit [MAX_ROW_W-1:0] row_t;

  // Run-time geometry of the configuration under test.
  typedef struct packed {
    int unsigned row_w;
    int unsigned rows;     // rows per flit
    int unsigned lanes;    // data lanes at full width
    int unsigned max_lat;  // DEC_MAX_LAT = rows + 16 (specification)
  } geom_t;

  // Inputs of gys_fec, driven by the bench for the next cycle.
  typedef struct packed {
    bit        rst_n;
    bit        mode;
    bit [1:0]  tx_width;
    bit [1:0]  rx_width;
    bit        tx_valid;
    row_t      tx_row;
    bit        tx_first;
    bit        tx_last;
    bit        tx_ready;     // i_tx_ready: gys_mlane takes the row
    bit        rx_lanes_up;
    bit        rx_valid;
    row_t      rx_row;
    bit        rx_first;
    bit        rx_last;
    bit        inj_req;
    bit [2:0]  inj_lane;
    bit [7:0]  inj_pos;
    bit [4:0]  inj_count;
    bit [7:0]  inj_val;
    bit [15:0] unc_thresh;
    bit [4:0]  unc_win;
  } fec_in_t;

  // Outputs of gys_fec, sampled at each rising edge.
  typedef struct packed {
    bit                      tx_ready;      // o_tx_ready: the encoder takes the row
    bit                      tx_valid;
    row_t                    tx_row;
    bit                      tx_first;
    bit                      tx_last;
    bit                      rx_valid;
    row_t                    rx_row;
    bit                      rx_first;
    bit                      rx_last;
    bit                      vrd_valid;
    bit                      vrd_drop;
    bit                      vrd_corr;
    bit                      vrd_uncorr;
    bit [3:0]                vrd_nsym;
    bit [MAX_LANES-1:0][3:0] vrd_lane_sym;
    bit                      inj_pend;
    bit                      inj_done;
    bit                      irq_unc;
    bit                      evt_corr;
    bit                      evt_uncorr;
    bit [7:0]                evt_hist;
    bit [MAX_LANES-1:0][3:0] evt_lane_sym;
  } fec_out_t;

  // Width code (width_e) of a lane count.
  function automatic bit [1:0] width_code(int unsigned lanes);
    return (lanes >= 8) ? 2'd3 : (lanes >= 4) ? 2'd2 : (lanes >= 2) ? 2'd1 : 2'd0;
  endfunction

  function automatic row_t get_row(flit_t f, int unsigned r, int unsigned row_w);
    row_t v;
    v = '0;
    for (int unsigned b = 0; b < row_w; b++) v[b] = f[row_w*r+b];
    return v;
  endfunction

  function automatic flit_t put_row(flit_t f, int unsigned r, int unsigned row_w, row_t v);
    for (int unsigned b = 0; b < row_w; b++) f[row_w*r+b] = v[b];
    return f;
  endfunction

  // First differing byte of two flits, -1 when equal.
  function automatic int first_diff(flit_t a, flit_t b);
    for (int n = 0; n < int'(FLIT_BYTES); n++) if (a[8*n+:8] != b[8*n+:8]) return n;
    return -1;
  endfunction

  `include "fec_log.svh"
  `include "fec_flit_gen.svh"
  `include "fec_lane_err.svh"
  `include "fec_enc_driver.svh"
  `include "fec_enc_scoreboard.svh"
  `include "fec_dec_driver.svh"
  `include "fec_dec_monitor.svh"
  `include "fec_dec_scoreboard.svh"
  `include "fec_env.svh"
  `include "fec_test_base.svh"
  `include "fec_test_enc.svh"
  `include "fec_test_inj.svh"
  `include "fec_test_dec.svh"
  `include "fec_test_lane.svh"
  `include "fec_test_off.svh"
  `include "fec_test_reset.svh"
  `include "fec_test_perf.svh"

endpackage
