// gys_dbg_pkg: types and constant functions of the debug unit gys_dbg.
//
// Function: the flat event vector (one bit per 9-bit event code, built from the event structs
//           of both domains), the weighted codes (SLOTS_IN, FEC_SYM) and the counter
//           increment width, the trace group of each code, the lane-to-core crossing word and
//           the 128-bit trace entry format of the debug unit's page (doc/units/dbg.rst).
// Latency:  none (types and functions only).
// Handshakes: none.
package gys_dbg_pkg;

  import gys_evt_pkg::*;
  import gys_cfg_pkg::MAX_VCS;

  localparam int unsigned EV_N = 512;  // one bit per event code
  localparam int unsigned EV_CHUNK = 16;  // codes per chunk of the select and find trees
  localparam int unsigned EV_CHUNKS = EV_N / EV_CHUNK;
  localparam int unsigned SLOT_CODE_BASE = 'h048;  // SLOTS_IN of VC 0
  // FEC_SYM of physical lane 0
  localparam int unsigned SYM_CODE_BASE = int'(EVT_LANE_BASE) + EVT_LANE_STRIDE * EVG_FEC_SYM;
  // Counter increment: the largest count one event code adds in one cycle (SLOTS_IN up to 5
  // in EVT_CNT_W bits, FEC_SYM up to 8 in FEC_SYM_W bits).
  localparam int unsigned CNT_INC_W = (FEC_SYM_W > EVT_CNT_W) ? FEC_SYM_W : EVT_CNT_W;
  // Trace group of the codes that are counted but not traced (the FEC groups).
  localparam int unsigned TRG_NONE = NUM_TRACE_GROUPS;
  localparam int unsigned TS_W = 32;  // trace timestamp width
  localparam int unsigned ENTRY_W = 128;
  localparam int unsigned PAYLOAD_W = 80;

  typedef logic [EV_N-1:0] ev_vec_t;
  typedef logic [MAX_VCS-1:0][EVT_CNT_W-1:0] ev_slots_t;
  typedef logic [MAX_PHY-1:0][FEC_SYM_W-1:0] ev_sym_t;
  typedef logic [NUM_TRACE_GROUPS-1:0] trace_mask_t;  // TRACE_MASK: bit per trace group

  // Trigger causes in the payload index of a trigger marker entry.
  localparam int unsigned TC_SW = 0;
  localparam int unsigned TC_CODE = 1;
  localparam int unsigned TC_CNT = 2;

  // Lane-domain word crossed to the core domain once per lane cycle that has an event or an
  // ACK round-trip sample: the events, the lane context of that cycle and the sample.
  typedef struct packed {
    evt_lane_t       evt;
    trace_ctx_lane_t ctx;
    logic            rtt_valid;
    logic [15:0]     rtt;
  } lane_word_t;

  // Trace entry, 128 bits (field table on the debug unit's page).
  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;  // [127:48] index in [51:48], context above
    logic [2:0]           count;    // [47:45] events of this code in the cycle (slots)
    evt_code_t            code;     // [44:36]; 0 for a trigger marker
    logic                 rsvd;     // [35] zero
    logic                 lane;     // [34] lane-domain event
    logic                 marker;   // [33] trigger marker entry
    logic                 ts_wrap;  // [32] timestamp wrapped since the previous entry
    logic [TS_W-1:0]      ts;       // [31:0] core cycle of capture
  } trace_entry_t;

  // Configuration registers of the DBG block (register map), given by gys_dbg_regs.
  typedef struct packed {
    logic              glob_en;        // DBG_CTRL[0]
    logic              freeze;         // DBG_CTRL[1]
    logic [15:0]       hist_base;
    logic [3:0]        hist_log2w;
    logic              hist_thr_mode;
    logic [14:0][15:0] hist_thresh;
    logic [15:0]       trace_pre;
    logic [15:0]       trace_post;
    trace_mask_t       trace_mask;
    evt_code_t         trig_code;
    evt_code_t         trig_cmask;
    logic              trig_code_en;
    logic              trig_cnt_en;
    logic [5:0]        trig_cnt_idx;
    logic [47:0]       trig_thr;
    logic [47:0]       drain_base;     // 16-byte aligned
    logic [23:0]       drain_size;
    logic [4:0]        drain_blen;
  } dbg_cfg_t;

  // Status of the units, read through gys_dbg_regs.
  typedef struct packed {
    logic [15:0][31:0] hist_bins;
    logic [31:0]       hist_count;
    logic [15:0]       hist_min;
    logic [15:0]       hist_max;
    logic [15:0]       hist_last;
    logic [47:0]       hist_sum;
    logic [1:0]        trace_state;
    logic [12:0]       trace_held;
    logic              trace_wrapped;
    logic [31:0]       trace_dropped;
    logic [11:0]       trace_trig_idx;
    logic [11:0]       trace_start_idx;
    logic [23:0]       drain_wptr;
    logic              drain_busy;
    logic              drain_stopped;
    logic              drain_done;
    logic [3:0]        drain_outstanding;
    logic [47:0]       drain_err_addr;
    logic [1:0]        drain_err_resp;
    logic              drain_err_valid;
    logic [31:0]       drain_slverr;
    logic [31:0]       drain_decerr;
    logic [31:0]       drain_beats;
  } dbg_status_t;

  // Flat event vector: bit c is set when the event of code c fires (SLOTS_IN, FEC_SYM: a
  // nonzero count). Absent VCs and lanes (beyond num_vcs, num_lanes) are forced to zero.
  function automatic ev_vec_t ev_vec(evt_core_t c, evt_lane_t l, int unsigned num_vcs,
                                     int unsigned num_lanes);
    ev_vec_t v;
    v = '0;
    v[9'h001] = c.pack_flit;
    v[9'h002] = c.pack_timeout;
    v[9'h003] = c.credit_req;
    v[9'h008] = c.sb_tx_pkt;
    v[9'h009] = c.sb_rx_pkt;
    v[9'h00A] = c.sb_crc_err;
    v[9'h00B] = c.sb_retry;
    v[9'h00C] = c.sb_timeout;
    v[9'h00D] = c.sb_down;
    v[9'h00E] = c.sb_dup;
    v[9'h00F] = c.sb_rmt_req;
    v[9'h010] = c.sb_inj_crc;
    v[9'h011] = c.sb_repair_tx;
    v[9'h012] = c.sb_repair_rx;
    for (int unsigned q = 0; q < MAX_VCS; q++) begin
      if (q < num_vcs) begin
        v[evt_vc_code(EVG_MSG_IN, q)] = c.msg_in[q];
        v[evt_vc_code(EVG_SLOTS_IN, q)] = (c.slots_in[q] != '0);
        v[evt_vc_code(EVG_FRAME_ERR, q)] = c.frame_err[q];
        v[evt_vc_code(EVG_CREDIT_STALL, q)] = c.credit_stall[q];
        v[evt_vc_code(EVG_TOKEN_EMPTY, q)] = c.token_empty[q];
        v[evt_vc_code(EVG_INJ_POISON, q)] = c.inj_poison[q];
        v[evt_vc_code(EVG_MSG_OUT, q)] = c.msg_out[q];
        v[evt_vc_code(EVG_RXB_OVERRUN, q)] = c.rxb_overrun[q];
        v[evt_vc_code(EVG_RXB_LEN_ERR, q)] = c.rxb_len_err[q];
        v[evt_vc_code(EVG_RXB_ABORT, q)] = c.rxb_abort[q];
      end
    end
    v[9'h020] = l.tx_data;
    v[9'h021] = l.tx_ctrl;
    v[9'h022] = l.replay;
    v[9'h023] = l.replay_flit;
    v[9'h024] = l.timer_expiry;
    v[9'h025] = l.nack_sent;
    v[9'h026] = l.nack_rcvd;
    v[9'h027] = l.ack_sent;
    v[9'h028] = l.inj_crc;
    v[9'h029] = l.inj_seq;
    v[9'h02A] = l.inj_ack_drop;
    v[9'h02B] = l.inj_nack_drop;
    v[9'h02C] = l.rx_data;
    v[9'h02D] = l.rx_ctrl;
    v[9'h02E] = l.crc_err;
    v[9'h02F] = l.seq_gap;
    v[9'h030] = l.dup;
    v[9'h031] = l.episode;
    v[9'h032] = l.bad_ctrl;
    v[9'h033] = l.bad_slot;
    v[9'h034] = l.slot_overflow;
    v[9'h035] = l.align_lost;
    v[9'h036] = l.retrain;
    v[9'h037] = l.lane_fail;
    v[9'h038] = l.link_down;
    v[9'h039] = l.fec_corr;
    v[9'h03A] = l.fec_uncorr;
    v[9'h03B] = l.inj_fec;
    v[9'h03C] = l.fec_unc_irq;
    for (int unsigned k = 0; k < FEC_HIST_BINS; k++) begin
      v[evt_lane_code(EVG_FEC_HIST, k)] = l.fec_hist[k];
    end
    for (int unsigned p = 0; p < MAX_PHY; p++) begin
      if (p < num_lanes + 1) begin
        v[evt_lane_code(EVG_HDR_ERR, p)] = l.hdr_err[p];
        v[evt_lane_code(EVG_LOCK_GAINED, p)] = l.lock_gained[p];
        v[evt_lane_code(EVG_LOCK_LOST, p)] = l.lock_lost[p];
        v[evt_lane_code(EVG_SKIP_INS, p)] = l.skip_ins[p];
        v[evt_lane_code(EVG_SKIP_DEL, p)] = l.skip_del[p];
        v[evt_lane_code(EVG_EB_ERR, p)] = l.eb_err[p];
        v[evt_lane_code(EVG_PRBS_ERR, p)] = l.prbs_err[p];
        v[evt_lane_code(EVG_BAD_BLK, p)] = l.bad_blk[p];
        v[evt_lane_code(EVG_INJ_BIT_FLIP, p)] = l.inj_bit_flip[p];
        v[evt_lane_code(EVG_FEC_SYM, p)] = (l.fec_sym[p] != '0);
      end
      if (p < num_lanes) begin
        v[evt_lane_code(EVG_BIP_ERR, p)] = l.bip_err[p];
        v[evt_lane_code(EVG_DESKEW_OVF, p)] = l.deskew_ovf[p];
        v[evt_lane_code(EVG_AM_BAD, p)] = l.am_bad[p];
      end
    end
    return v;
  endfunction

  // Trace group of a code (TRACE_MASK bit); codes that never fire give group 0; the FEC
  // groups (histogram bins, symbols per lane) are counted only: TRG_NONE.
  function automatic int unsigned trace_group(int unsigned code);
    int unsigned g;
    g = TRG_CORE;
    if (code >= 'h008 && code <= 'h01F) g = TRG_SB;
    else if (code >= 'h020 && code <= 'h02B) g = TRG_LINK_TX;
    else if (code >= 'h02C && code <= 'h034) g = TRG_LINK_RX;
    else if (code >= 'h039 && code <= 'h03C) g = TRG_FEC;
    else if (code >= 'h035 && code <= 'h03F) g = TRG_TRAIN;
    else if (code >= 'h040 && code < 'h040 + 8 * (EVG_MSG_OUT)) g = TRG_VC_TX;
    else if (code >= 'h040 + 8 * (EVG_MSG_OUT) && code < 'h100) g = TRG_VC_RX;
    else if (code >= 'h100) begin
      case ((code - 'h100) / 16)
        EVG_LOCK_GAINED, EVG_LOCK_LOST: g = TRG_LANE_LOCK;
        EVG_SKIP_INS, EVG_SKIP_DEL: g = TRG_LANE_SKIP;
        EVG_FEC_HIST, EVG_FEC_SYM: g = TRG_NONE;
        default: g = TRG_LANE_ERR;
      endcase
    end
    return g;
  endfunction

  // Lane-domain codes: lane singletons and the per-lane groups.
  function automatic bit is_lane_code(int unsigned code);
    return (code >= 'h020 && code <= 'h03F) || (code >= 'h100);
  endfunction

  function automatic bit is_slot_code(int unsigned code);
    return (code >= SLOT_CODE_BASE) && (code < SLOT_CODE_BASE + MAX_VCS);
  endfunction

  function automatic bit is_vc_code(int unsigned code);
    return (code >= 'h040) && (code < 'h100);
  endfunction

endpackage
