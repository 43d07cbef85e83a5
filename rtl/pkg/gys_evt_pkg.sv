// gys_evt_pkg: the event list of Geyser-C2C: event structs per clock domain and event codes.
//
// Function: every event output of every unit, gathered at the top level into one struct per
//           domain (core clock, lane clock) and given to gys_dbg (counters, trace) and
//           gys_regs (interrupt causes). Each event has a 9-bit code that a counter or the trace
//           trigger selects; codes are fixed at the largest configuration (MAX_VCS, MAX_PHY),
//           so a code means the same thing in every configuration (codes of absent VCs and
//           lanes never fire). The specification's event table (doc/spec/events.rst) gives
//           each event's source and meaning.
// Latency:  none (types and constants only).
// Handshakes: none. Every field is a single-cycle pulse per event in its domain's clock,
//           except the *_slots fields, which carry a count of slots in the same cycle.
package gys_evt_pkg;

  import gys_cfg_pkg::MAX_VCS;
  import gys_cfg_pkg::MAX_LANES;

  localparam int unsigned MAX_PHY = MAX_LANES + 1;
  localparam int unsigned EVT_CODE_W = 9;
  localparam int unsigned EVT_CNT_W = 3;  // largest per-cycle increment of one event: 7
  localparam int unsigned FEC_SYM_W = 4;  // corrected symbols of one lane in one flit: 0..8
  localparam int unsigned FEC_HIST_BINS = 8;  // corrected flits by symbols corrected, 1..8

  typedef logic [EVT_CODE_W-1:0] evt_code_t;

  // ---------------------------------------------------------------------------------------
  // Core-domain events (i_clk_core)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    // Per VC, gys_tx_qos
    logic [MAX_VCS-1:0]                msg_in;        // message accepted into the ingress queue
    logic [MAX_VCS-1:0][EVT_CNT_W-1:0] slots_in;      // its slots (1..5), with msg_in
    logic [MAX_VCS-1:0]                frame_err;     // message dropped by the framing check
    logic [MAX_VCS-1:0]                credit_stall;  // head message waits for credit
    logic [MAX_VCS-1:0]                token_empty;   // head message waits for tokens
    logic [MAX_VCS-1:0]                inj_poison;    // injected poison applied
    // Per VC, gys_rx_buf
    logic [MAX_VCS-1:0]                msg_out;       // message delivered at the master (TLAST)
    logic [MAX_VCS-1:0]                rxb_overrun;   // slots beyond the VC's grants dropped
    logic [MAX_VCS-1:0]                rxb_len_err;   // received message longer than 5 slots
    logic [MAX_VCS-1:0]                rxb_abort;     // message ended by the abort beat
    // gys_flit_pack, gys_credit
    logic                              pack_flit;     // flit body closed
    logic                              pack_timeout;  // partial flit closed by the timeout
    logic                              credit_req;    // standalone credit flit requested
    // gys_sb
    logic                              sb_tx_pkt;     // packet sent (first sending or resend)
    logic                              sb_rx_pkt;     // CRC-good packet received
    logic                              sb_crc_err;    // packet dropped on a CRC error
    logic                              sb_retry;      // packet resent
    logic                              sb_timeout;    // retransmit timer expired
    logic                              sb_down;       // retry limit reached
    logic                              sb_dup;        // duplicate packet discarded
    logic                              sb_rmt_req;    // far-end register access served here
    logic                              sb_inj_crc;    // injected sideband CRC error applied
    logic                              sb_repair_tx;  // repair request sent
    logic                              sb_repair_rx;  // repair request received
  } evt_core_t;

  // ---------------------------------------------------------------------------------------
  // Lane-domain events (i_clk_lane). Receive-clock events of gys_pcs arrive already crossed.
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    // gys_replay
    logic tx_data;  // data flit sent (first sending or replay)
    logic tx_ctrl;  // control flit sent (not null idle)
    logic replay;  // go-back-N replay started
    logic replay_flit;  // flit resent by a replay
    logic timer_expiry;  // replay timer expired
    logic nack_sent;
    logic nack_rcvd;
    logic ack_sent;  // standalone ACK flit sent
    logic inj_crc;  // injected flit CRC error applied
    logic inj_seq;  // injected SEQ error applied
    logic inj_ack_drop;  // standalone ACK suppressed
    logic inj_nack_drop;  // NACK suppressed
    // gys_rx_check
    logic rx_data;  // CRC-good data flit received
    logic rx_ctrl;  // CRC-good control flit received
    logic crc_err;
    logic seq_gap;
    logic dup;  // duplicate data flit discarded
    logic episode;  // error episode opened
    logic bad_ctrl;  // bad control flit
    logic bad_slot;  // bad slot code
    logic slot_overflow;  // credit overrun seen by the receive check
    // gys_mlane, gys_train
    logic align_lost;
    logic retrain;
    logic lane_fail;
    logic link_down;  // link taken down after repeated retrain failure
    // gys_fec (FEC mode only; one verdict per flit delivered to gys_rx_check)
    logic fec_corr;  // corrected flit delivered
    logic fec_uncorr;  // uncorrectable flit delivered
    logic inj_fec;  // injected symbol errors applied
    logic fec_unc_irq;  // uncorrectable flits reached the window threshold
    // Per physical lane, gys_pcs and gys_mlane
    logic [MAX_PHY-1:0] hdr_err;  // sync-header error
    logic [MAX_PHY-1:0] lock_gained;
    logic [MAX_PHY-1:0] lock_lost;
    logic [MAX_PHY-1:0] skip_ins;  // elastic buffer repeated a SKIP
    logic [MAX_PHY-1:0] skip_del;  // elastic buffer deleted a SKIP
    logic [MAX_PHY-1:0] eb_err;  // elastic buffer overflow or underflow
    logic [MAX_PHY-1:0] prbs_err;  // PRBS checker error
    logic [MAX_PHY-1:0] bad_blk;  // bad control block
    logic [MAX_PHY-1:0] inj_bit_flip;  // injected lane bit error applied
    // Per logical lane, gys_mlane
    logic [MAX_LANES-1:0] bip_err;
    logic [MAX_LANES-1:0] deskew_ovf;
    logic [MAX_LANES-1:0] am_bad;  // failed AM check (damaged AM, or another lane or width)
    // gys_fec: histogram bin k-1 fires with a corrected flit of k corrected symbols
    logic [FEC_HIST_BINS-1:0] fec_hist;
    // gys_fec, per physical lane (mapped through the receive lane map): corrected symbols the
    // lane carried in a corrected flit, a count with fec_corr
    logic [MAX_PHY-1:0][FEC_SYM_W-1:0] fec_sym;
  } evt_lane_t;

  // ---------------------------------------------------------------------------------------
  // Event codes: singletons, then groups of one event per VC or per lane
  // ---------------------------------------------------------------------------------------
  localparam evt_code_t EVT_NONE = 9'h000;  // never fires

  // Core singletons 0x001..0x01F
  localparam evt_code_t EVT_PACK_FLIT = 9'h001;
  localparam evt_code_t EVT_PACK_TIMEOUT = 9'h002;
  localparam evt_code_t EVT_CREDIT_REQ = 9'h003;
  localparam evt_code_t EVT_SB_TX_PKT = 9'h008;
  localparam evt_code_t EVT_SB_RX_PKT = 9'h009;
  localparam evt_code_t EVT_SB_CRC_ERR = 9'h00A;
  localparam evt_code_t EVT_SB_RETRY = 9'h00B;
  localparam evt_code_t EVT_SB_TIMEOUT = 9'h00C;
  localparam evt_code_t EVT_SB_DOWN = 9'h00D;
  localparam evt_code_t EVT_SB_DUP = 9'h00E;
  localparam evt_code_t EVT_SB_RMT_REQ = 9'h00F;
  localparam evt_code_t EVT_SB_INJ_CRC = 9'h010;
  localparam evt_code_t EVT_SB_REPAIR_TX = 9'h011;
  localparam evt_code_t EVT_SB_REPAIR_RX = 9'h012;

  // Lane singletons 0x020..0x03F
  localparam evt_code_t EVT_TX_DATA = 9'h020;
  localparam evt_code_t EVT_TX_CTRL = 9'h021;
  localparam evt_code_t EVT_REPLAY = 9'h022;
  localparam evt_code_t EVT_REPLAY_FLIT = 9'h023;
  localparam evt_code_t EVT_TIMER_EXPIRY = 9'h024;
  localparam evt_code_t EVT_NACK_SENT = 9'h025;
  localparam evt_code_t EVT_NACK_RCVD = 9'h026;
  localparam evt_code_t EVT_ACK_SENT = 9'h027;
  localparam evt_code_t EVT_INJ_CRC = 9'h028;
  localparam evt_code_t EVT_INJ_SEQ = 9'h029;
  localparam evt_code_t EVT_INJ_ACK_DROP = 9'h02A;
  localparam evt_code_t EVT_INJ_NACK_DROP = 9'h02B;
  localparam evt_code_t EVT_RX_DATA = 9'h02C;
  localparam evt_code_t EVT_RX_CTRL = 9'h02D;
  localparam evt_code_t EVT_CRC_ERR = 9'h02E;
  localparam evt_code_t EVT_SEQ_GAP = 9'h02F;
  localparam evt_code_t EVT_DUP = 9'h030;
  localparam evt_code_t EVT_EPISODE = 9'h031;
  localparam evt_code_t EVT_BAD_CTRL = 9'h032;
  localparam evt_code_t EVT_BAD_SLOT = 9'h033;
  localparam evt_code_t EVT_SLOT_OVERFLOW = 9'h034;
  localparam evt_code_t EVT_ALIGN_LOST = 9'h035;
  localparam evt_code_t EVT_RETRAIN = 9'h036;
  localparam evt_code_t EVT_LANE_FAIL = 9'h037;
  localparam evt_code_t EVT_LINK_DOWN = 9'h038;
  localparam evt_code_t EVT_FEC_CORR = 9'h039;
  localparam evt_code_t EVT_FEC_UNCORR = 9'h03A;
  localparam evt_code_t EVT_INJ_FEC = 9'h03B;
  localparam evt_code_t EVT_FEC_UNC_IRQ = 9'h03C;

  // Per-VC groups: code = EVT_VC_BASE + 8 * group + vc
  localparam evt_code_t EVT_VC_BASE = 9'h040;
  localparam int unsigned EVT_VC_STRIDE = 8;
  localparam int unsigned EVG_MSG_IN = 0;
  localparam int unsigned EVG_SLOTS_IN = 1;  // counts slots, not messages
  localparam int unsigned EVG_FRAME_ERR = 2;
  localparam int unsigned EVG_CREDIT_STALL = 3;
  localparam int unsigned EVG_TOKEN_EMPTY = 4;
  localparam int unsigned EVG_INJ_POISON = 5;
  localparam int unsigned EVG_MSG_OUT = 6;
  localparam int unsigned EVG_RXB_OVERRUN = 7;
  localparam int unsigned EVG_RXB_LEN_ERR = 8;
  localparam int unsigned EVG_RXB_ABORT = 9;  // cut-through: message aborted by a bad flit
  localparam int unsigned EVG_VC_GROUPS = 10;

  // Per-lane groups: code = EVT_LANE_BASE + 16 * group + lane (physical lane, or logical
  // lane for BIP, deskew and AM_BAD)
  localparam evt_code_t EVT_LANE_BASE = 9'h100;
  localparam int unsigned EVT_LANE_STRIDE = 16;
  localparam int unsigned EVG_HDR_ERR = 0;
  localparam int unsigned EVG_LOCK_GAINED = 1;
  localparam int unsigned EVG_LOCK_LOST = 2;
  localparam int unsigned EVG_SKIP_INS = 3;
  localparam int unsigned EVG_SKIP_DEL = 4;
  localparam int unsigned EVG_EB_ERR = 5;
  localparam int unsigned EVG_PRBS_ERR = 6;
  localparam int unsigned EVG_BAD_BLK = 7;
  localparam int unsigned EVG_INJ_BIT_FLIP = 8;
  localparam int unsigned EVG_BIP_ERR = 9;  // logical lane
  localparam int unsigned EVG_DESKEW_OVF = 10;  // logical lane
  localparam int unsigned EVG_FEC_HIST = 11;  // index: histogram bin (k - 1 corrected symbols)
  localparam int unsigned EVG_FEC_SYM = 12;  // physical lane; counts symbols, not flits
  localparam int unsigned EVG_AM_BAD = 13;  // logical lane
  localparam int unsigned EVG_LANE_GROUPS = 14;

  function automatic evt_code_t evt_vc_code(int unsigned group, int unsigned vc);
    return evt_code_t'(int'(EVT_VC_BASE) + EVT_VC_STRIDE * group + vc);
  endfunction

  function automatic evt_code_t evt_lane_code(int unsigned group, int unsigned lane);
    return evt_code_t'(int'(EVT_LANE_BASE) + EVT_LANE_STRIDE * group + lane);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Trace capture groups (TRACE_MASK bit per group)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned TRG_CORE = 0;  // core singletons but the sideband ones
  localparam int unsigned TRG_SB = 1;  // sideband singletons
  localparam int unsigned TRG_LINK_TX = 2;  // lane singletons 0x020..0x02B
  localparam int unsigned TRG_LINK_RX = 3;  // lane singletons 0x02C..0x034
  localparam int unsigned TRG_TRAIN = 4;  // lane singletons 0x035..0x038
  localparam int unsigned TRG_VC_TX = 5;  // VC groups 0..5
  localparam int unsigned TRG_VC_RX = 6;  // VC groups 6..9
  localparam int unsigned TRG_LANE_ERR = 7;  // lane groups HDR_ERR, EB_ERR, PRBS_ERR, BAD_BLK,
                                             // BIP_ERR, DESKEW_OVF, INJ_BIT_FLIP, AM_BAD
  localparam int unsigned TRG_LANE_LOCK = 8;  // lane groups LOCK_GAINED, LOCK_LOST
  localparam int unsigned TRG_LANE_SKIP = 9;  // lane groups SKIP_INS, SKIP_DEL
  localparam int unsigned TRG_FEC = 10;  // lane singletons 0x039..0x03C (not the FEC groups)
  localparam int unsigned NUM_TRACE_GROUPS = 11;

  // ---------------------------------------------------------------------------------------
  // Trace context: values recorded in a trace entry's payload with the event
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [9:0] local_ack;      // SEQ of the last data flit accepted in order here
    logic [9:0] far_ack;        // last cumulative ACK received from the far end
    logic [9:0] outstanding;    // unacknowledged data flits in the replay buffer
    logic [3:0] train_state;    // gys_train state
    logic [3:0] retrain_cause;  // gys_pkg::retrain_cause_e of the last retrain
    logic [1:0] tx_width;       // gys_pkg::width_e
    logic [1:0] rx_width;
  } trace_ctx_lane_t;

  typedef struct packed {
    logic [MAX_VCS-1:0][10:0] credit_avail;  // transmit credit available per VC, slots
  } trace_ctx_core_t;

endpackage
