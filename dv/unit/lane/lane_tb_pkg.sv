// lane_tb_pkg: types, constants and classes of the lane-path testbench.
//
// Function: the bench of two lane-path ends (gys_train, gys_mlane and one gys_pcs per physical
//           lane each) joined by a block-level lane model per physical lane and direction.
//           Every reference here is written from the specification (Lane format, Unit
//           interfaces, Protocol: Training, Flit format: null idle flit), never from the
//           design. Each class lives in its own file, included in dependency order.
// Latency:  none.
// Handshakes: none.
package lane_tb_pkg;

  import gys_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Geometry and plain types (sized for the largest configuration)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned MAXP = 9;  // physical lanes at the widest configuration
  localparam int unsigned MAXL = 8;  // logical lanes
  localparam int unsigned FLIT_BITS = 2048;
  localparam int unsigned FLIT_BLOCKS = 32;
  localparam int unsigned ROW_MAX = 512;
  localparam int unsigned WORD_BITS = 66;
  localparam int unsigned BIP_LOG = 64;  // BIP events logged per lane
  // Lane cycles allowed for the PHY word to switch after a loopback change (gys_pcs: 18)
  localparam int unsigned LB_SWITCH_CYC = 24;

  // Block types and patterns, typed in from the lane format page.
  localparam bit [7:0] T_LIDLE = 8'h1E;
  localparam bit [7:0] T_SKIP = 8'h2D;
  localparam bit [7:0] T_AM = 8'h4B;
  localparam bit [7:0] T_TS1 = 8'h55;
  localparam bit [7:0] T_TS2 = 8'h66;
  localparam bit [7:0] T_TS1F = 8'h33;  // TS1 of an end that offers FEC
  localparam bit [7:0] T_TS2F = 8'h78;  // TS2 of an end that offers FEC
  localparam bit [31:0] P_AM = 32'hC3A5_0F96;
  localparam bit [9:0] P_TS = 10'h25B;
  localparam bit [1:0] H_DATA = 2'b01;
  localparam bit [1:0] H_CTRL = 2'b10;
  // CRC-32 of 252 zero bytes, the worked example of the flit format page (null idle flit).
  localparam bit [31:0] NULL_CRC = 32'hA663_59F1;
  // Line form of the null idle flit in FEC mode, bytes 236 to 255 in byte order (FEC page,
  // worked examples, typed in from its text): the CRC field, then the 16 parity bytes.
  localparam bit [7:0] FEC_NULL_BYTES[20] = '{
      8'hF1,
      8'h59,
      8'h63,
      8'hA6,
      8'h7D,
      8'hD0,
      8'h6A,
      8'hD2,
      8'h27,
      8'h80,
      8'hF1,
      8'h78,
      8'h26,
      8'h07,
      8'h39,
      8'hBB,
      8'hE1,
      8'hE5,
      8'hAD,
      8'h5C
  };
  localparam int unsigned FEC_CRC_BYTE = 236;  // line form: CRC at bytes 236..239

  // Lane transmit modes (ltx_mode_e codes).
  localparam bit [2:0] M_IDLE = 3'd0;
  localparam bit [2:0] M_TS1 = 3'd1;
  localparam bit [2:0] M_TS2 = 3'd2;
  localparam bit [2:0] M_DATA = 3'd3;
  localparam bit [2:0] M_OFF = 3'd4;

  // Lane failure reasons (Unit interfaces and gys_train microarchitecture, lane failures).
  localparam bit [3:0] R_NONE = 4'd0;  // lane not failed
  localparam bit [3:0] R_NO_LOCK = 4'd1;  // no block lock at the attempt timeout
  localparam bit [3:0] R_NO_TRAIN = 4'd2;  // locked but not ready at the join end
  localparam bit [3:0] R_BIP = 4'd3;  // errored BIP-8 bits of one AM interval over bip_thresh
  localparam bit [3:0] R_LOST = 4'd4;  // block lock lost on a ready or used lane
  localparam bit [3:0] R_SIG_LOST = 4'd5;  // as no lock or lock lost, with signal detect low
  localparam bit [3:0] R_ALIGN = 4'd6;  // named by alignment losses or the watchdog
  localparam bit [3:0] R_NUM_TIMEOUT = 4'd7;  // far-end numbering inconsistent at the timeout
  localparam bit [3:0] R_SW_FORCE = 4'd8;  // failed by software
  localparam bit [3:0] R_FAR_REQ = 4'd9;  // failed on the far end's request
  localparam bit [3:0] R_LAST = R_FAR_REQ;
  // Retrain causes (interfaces page, gys_train o_retrain_cause).
  localparam bit [3:0] RC_NONE = 4'd0;
  localparam bit [3:0] RC_REPLAY = 4'd1;
  localparam bit [3:0] RC_LOCK_LOST = 4'd2;
  localparam bit [3:0] RC_BIP = 4'd3;
  localparam bit [3:0] RC_ALIGN_LOST = 4'd4;
  localparam bit [3:0] RC_WATCHDOG = 4'd5;
  localparam bit [3:0] RC_FAR_TS1 = 4'd6;
  localparam bit [3:0] RC_SW = 4'd7;
  localparam bit [3:0] RC_FORCE_FAIL = 4'd8;
  localparam bit [3:0] RC_FAR_REQ = 4'd9;
  localparam bit [3:0] RC_LINK_DISABLE = 4'd10;
  localparam bit [3:0] RC_CLEAR_FAILED = 4'd11;
  localparam bit [3:0] RC_RETURN = 4'd12;
  localparam bit [3:0] RC_FAR_FEC = 4'd13;
  localparam bit [3:0] RC_LANE_ENABLE = 4'd15;  // the enabled lanes changed with the lanes up

  // Errored BIP-8 bits one line bit error at payload bit k adds to an AM interval: the
  // descrambler turns it into errors at stream positions k, k+39 and k+58 (Lane format,
  // Alignment markers), which fold into BIP lanes k, k+7 and k+2 (mod 8); errors add modulo 2.
  function automatic bit [7:0] bip_mask(int unsigned k);
    bit [7:0] m;
    m = '0;
    m[k%8] ^= 1'b1;
    m[(k+39)%8] ^= 1'b1;
    m[(k+58)%8] ^= 1'b1;
    return m;
  endfunction

  function automatic int unsigned popc8(bit [7:0] m);
    int unsigned n;
    n = 0;
    for (int i = 0; i < 8; i++) n += int'(m[i]);
    return n;
  endfunction

  typedef bit [FLIT_BITS-1:0] flit_t;
  typedef bit [ROW_MAX-1:0] row_t;
  typedef int unsigned bip_log_t[MAXL][BIP_LOG];  // errored BIP-8 bits per lane and event

  // Outputs of one end, sampled at each rising edge of its lane clock.
  typedef struct packed {
    // gys_mlane transmit side and the PHY words of gys_pcs
    bit                  row_ready;
    bit [MAXP-1:0][63:0] tx_blk_data;
    bit [MAXP-1:0][1:0]  tx_blk_hdr;
    bit [MAXP-1:0][63:0] phy_tx_data;
    bit [MAXP-1:0][1:0]  phy_tx_hdr;
    // gys_pcs receive blocks into gys_mlane
    bit [MAXP-1:0]       rx_blk_valid;
    bit [MAXP-1:0][63:0] rx_blk_data;
    bit [MAXP-1:0][1:0]  rx_blk_hdr;
    // gys_mlane receive side
    bit                  rx_row_valid;
    row_t                rx_row_data;
    bit                  rx_row_first;
    bit [MAXP-1:0]       rx_ts_valid;
    bit [MAXP-1:0][63:0] rx_ts;
    bit [MAXP-1:0]       rx_ts_inv;
    bit                  rx_aligned;
    bit                  evt_align_lost;
    bit [MAXL-1:0]       evt_bip_err;
    bit [MAXL-1:0][3:0]  bip_err_bits;
    bit [MAXL-1:0]       evt_deskew_ovf;
    bit [MAXL-1:0]       evt_am_bad;
    bit [MAXP-1:0]       evt_bad_ctrl;
    // gys_pcs status and events
    bit [MAXP-1:0]       rx_locked;
    bit [MAXP-1:0]       prbs_locked;
    bit [MAXP-1:0]       evt_hdr_err;
    bit [MAXP-1:0]       evt_lock_gained;
    bit [MAXP-1:0]       evt_lock_lost;
    bit [MAXP-1:0]       evt_skip_ins;
    bit [MAXP-1:0]       evt_skip_del;
    bit [MAXP-1:0]       evt_eb_err;
    bit [MAXP-1:0]       evt_prbs_err;
    bit [MAXP-1:0]       prbs_cnt_busy;
    bit [MAXP-1:0][15:0] prbs_cnt;
    // gys_train
    bit [MAXP-1:0][2:0]  tx_mode;
    bit [1:0]            tx_width;
    bit [MAXL-1:0][3:0]  tx_map;
    bit [MAXP-1:0][3:0]  ts_log_lane;
    bit [1:0]            rx_width;
    bit [MAXL-1:0][3:0]  rx_map;
    bit                  rx_align_en;
    bit [MAXP-1:0]       rx_invert;
    bit                  link_rst_n;
    bit                  lanes_up;
    bit                  retrain;
    bit [3:0]            state;
    bit [MAXP-1:0]       lane_failed;
    bit [MAXP-1:0][3:0]  lane_fail_reason;
    bit [3:0]            retrain_cause;
    bit                  fail_report_valid;
    bit [3:0]            fail_report_lane;
    bit [7:0]            fail_report_lsg;       // the generation the report carries
    bit [7:0]            lsg;                   // this end's lane-state generation (sent in its TS)
    bit [MAXP-1:0]       evt_inj_bit_flip;
    bit                  tx_ready_drop_sticky;
    bit                  link_down_sticky;
    bit                  evt_retrain;
    bit                  evt_lane_fail;
    bit                  evt_link_down;
    bit                  fec_offer;
    bit                  fec_mode;
    bit                  fec_far_offer;
  } end_out_t;

  // Inputs of one end, driven by the bench for the next cycle.
  typedef struct packed {
    bit            rst_n;
    lane_cfg_t     cfg;
    bit            sw_retrain;
    bit [MAXP-1:0] force_fail;
    bit            clear_failed;
    bit            link_disable;
    // gys_train's i_far_reset: a one-cycle pulse, as the link layer's o_far_reset.
    bit            far_reset;
    bit            far_fail_valid;
    bit [3:0]      far_fail_lane;
    // The request's generation: far_fail_lsg with far_fail_lsg_set (a request the sideband
    // carried from the far end's report), else the far end's current one.
    bit            far_fail_lsg_set;
    bit [7:0]      far_fail_lsg;
    bit [MAXP-1:0] inj_bit_flip;
    bit [6:0]      inj_bit_idx;
    bit [MAXP-1:0] phy_tx_ready;
    bit [MAXP-1:0] prbs_err_inject;
    bit [MAXP-1:0] prbs_cnt_clr;
    bit [MAXP-1:0] sig_det;
    bit            progress;
    bit            row_valid;
    row_t          row_data;
    bit            row_first;
  } end_in_t;

  // Event totals of one end, per physical (or logical) lane.
  typedef struct {
    int unsigned hdr_err[MAXP];
    int unsigned lock_gained[MAXP];
    int unsigned lock_lost[MAXP];
    int unsigned skip_ins[MAXP];
    int unsigned skip_del[MAXP];
    int unsigned eb_err[MAXP];
    int unsigned prbs_err[MAXP];
    int unsigned bad_ctrl[MAXP];
    int unsigned bip_err[MAXL];
    int unsigned bip_bits[MAXL];  // errored BIP-8 bits reported with the BIP events
    int unsigned deskew_ovf[MAXL];
    int unsigned am_bad[MAXL];  // failed AM checks
    int unsigned align_lost;
    int unsigned retrain;
    int unsigned lane_fail;
    int unsigned link_down;
  } evt_cnt_t;

  function automatic flit_t null_flit();
    flit_t f;
    f = '0;
    f[FLIT_BITS-1-:32] = NULL_CRC;
    return f;
  endfunction

  // The null idle flit in FEC mode (line form): bytes 0 to 235 zero, bytes 236 to 255 from the
  // FEC page's example.
  function automatic flit_t fec_null_flit();
    flit_t f;
    f = '0;
    for (int k = 0; k < 20; k++) f[8*(FEC_CRC_BYTE+k)+:8] = FEC_NULL_BYTES[k];
    return f;
  endfunction

  function automatic bit is_ts_type(bit [7:0] t);
    return (t == T_TS1) || (t == T_TS2) || (t == T_TS1F) || (t == T_TS2F);
  endfunction

  // XOR of the eight byte lanes of a block: bit i is the XOR of bits i, i+8, ..., i+56.
  function automatic bit [7:0] bip_fold(bit [63:0] d);
    bit [7:0] b;
    b = '0;
    for (int k = 0; k < 8; k++) b ^= d[8*k+:8];
    return b;
  endfunction

  function automatic int unsigned popc(flit_t a);
    int unsigned n;
    n = 0;
    for (int i = 0; i < FLIT_BITS; i++) n += int'(a[i]);
    return n;
  endfunction

  function automatic int unsigned log2w(int unsigned w);
    return (w >= 8) ? 3 : (w >= 4) ? 2 : (w >= 2) ? 1 : 0;
  endfunction

  `include "lane_log.svh"
  `include "lane_scr_ref.svh"
  `include "lane_prbs_ref.svh"
  `include "lane_ts2_edit.svh"
  `include "lane_chan.svh"
  `include "lane_flit_src.svh"
  `include "lane_tx_tap.svh"
  `include "lane_rx_sb.svh"
  `include "lane_env.svh"
  `include "lane_test.svh"
  `include "lane_test_width.svh"
  `include "lane_test_deskew.svh"
  `include "lane_test_bip.svh"
  `include "lane_test_skip.svh"
  `include "lane_test_race.svh"
  `include "lane_test_prbs.svh"
  `include "lane_test_prbs_cnt.svh"
  `include "lane_test_loopback.svh"
  `include "lane_test_txready.svh"
  `include "lane_test_latency.svh"
  `include "lane_test_fail.svh"
  `include "lane_test_ctl.svh"
  `include "lane_test_gap.svh"
  `include "lane_test_silent.svh"
  `include "lane_test_eb.svh"
  `include "lane_test_num.svh"
  `include "lane_test_far_back.svh"
  `include "lane_test_gen.svh"
  `include "lane_test_repair.svh"
  `include "lane_test_reset.svh"
  `include "lane_test_fec.svh"
  `include "lane_test_am.svh"
  `include "lane_test_skew.svh"
  `include "lane_test_rejoin.svh"
  `include "lane_test_rejoin_full.svh"

endpackage
