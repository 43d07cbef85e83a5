// c2c_lane_channel: lane model for one direction, between one gys_c2c's PHY transmit ports and
// the other's PHY receive ports. Per physical lane: a bit delay (skew) of the 66-bit stream, the
// receive clock recovered from the far end's transmit lane clock (so the receiving end sees
// the far end's ppm offset against its own lane clock), pair inversion, random and one-shot bit
// errors, bursts of wholly inverted words (every n-th word), and lane death (garbage, no signal
// detect). Words are sent header bit 0 first.
// Block-aware faults: each lane's stream is descrambled as it enters (the far end's transmit
// words are block-aligned), so the model can corrupt every AM of a lane, the data flit of a
// given SEQ (its original and its replays) or a NACK flit, and it marks the AM and SKIP blocks
// as they leave, to count SKIP blocks that leave in the block time of another lane's AM.
// A corruption flips scrambled payload bits among 0 to 5 of the block (an AM: bits 0 to 2,
// nine wrong bits, beyond the damaged-AM tolerance): the descrambler's copies (39 and 58 bits
// later) stay inside the same block, so exactly that block is hit.
// Each flit header seen on logical lane 0 also feeds the link-layer view of c2c_lane_if
// (flit kinds, new and resent SEQs, the receiver of the protocol page); every fault the view
// cannot place in a flit is counted there.
// FEC mode (ctl.fec_on): every flit is taken whole from all active lanes at the entrance (the
// far end's transmit lanes are aligned: each lane carries its blocks of a flit in the same
// block times), its line form is checked against the reference encoder of fec_ref_pkg, and
// the wire errors the channel places itself (bursts in a block whose next block is a flit
// block, decided one block late, so the channel needs a delay of a word or more) are followed
// through a descrambler of the error stream into the bytes of the flits they hit; the
// reference decoder then predicts the far end's verdict of each flit, which drives the
// receiver view (a flit the decoder restores is received good).
// Wire bit errors in chosen AMs (ctl.am_err_q): each AM entering a lane takes the next mask of
// the lane's queue, placed one block late, once the next block is known to be a flit block
// (an AM followed by a SKIP keeps the mask for the next AM); the descrambler's copies past the
// AM fall in the first block of the next flit on that lane, which the receiver view marks hit
// (FEC mode: the copies go into the flit's error pattern for the reference decoder). From
// each mask the model predicts the receiver's failed AM checks, BIP errors, header errors and
// alignment losses of the lane format page (am_place).
// On request (ctl.ck_log_on) every non-null control flit's fields are decoded from its first four
// blocks (ck_block), and the entry times of the data flit of one SEQ are kept (ctl.seq_watch).
`timescale 1ps / 1fs
module c2c_lane_channel #(
    parameter int unsigned NUM_PHY = 9,
    parameter int unsigned MAX_SKEW_WORDS = 100,
    parameter real TX_HALF_PERIOD_PS = 1280.0
) (
    // Far end's transmit side
    input  logic                           i_tx_clk,
    input  logic       [NUM_PHY-1:0][63:0] i_tx_data,
    input  logic       [NUM_PHY-1:0][ 1:0] i_tx_hdr,
    // Controls
           c2c_lane_if                     ctl,
    // This end's receive side
    output logic       [NUM_PHY-1:0]       o_rx_clk,
    output logic       [NUM_PHY-1:0]       o_rx_valid,
    output logic       [NUM_PHY-1:0][63:0] o_rx_data,
    output logic       [NUM_PHY-1:0][ 1:0] o_rx_hdr,
    output logic       [NUM_PHY-1:0]       o_sig_det
);
  localparam int unsigned WORD_W = 66;
  localparam int unsigned HIST_W = WORD_W * (MAX_SKEW_WORDS + 1);
  localparam int unsigned SCR_ST_W = 58;
  localparam int unsigned SCR_TAP = 39;
  localparam int unsigned CLS_DEPTH = 128;  // above MAX_SKEW_WORDS + 1
  localparam int unsigned FLIT_BLKS = 32;  // blocks of a flit over all logical lanes
  localparam int unsigned BLK_W = 64;  // payload bits of a block
  localparam int unsigned FLIT_W = fec_ref_pkg::FLIT_W;
  localparam int unsigned CRC_LSB = 8 * fec_ref_pkg::FRAMER_CRC;  // CRC-32 in the framer form
  localparam int unsigned FEC_MAX_SLOTS = 14;  // data flit slots in FEC mode
  localparam int unsigned SLOT14_CODE_LSB = 92;  // header bits of slot 14's slot code
  localparam int unsigned HIST_BINS = 8;  // corrected flits by corrected symbols, 1 to 8
  typedef enum logic [1:0] {
    CLS_OTHER = 2'd0,
    CLS_AM    = 2'd1,
    CLS_SKIP  = 2'd2
  } cls_e;

  // FEC mode: the flits being taken whole, by key (the lane edge count of the flit's first
  // block time, the same on every lane): line form as sent, the descrambled wrong bits the
  // channel put in it, blocks taken, lanes of the width, time of the first block, physical
  // lane of each logical lane (4 bits each) and the TYPE of its header.
  fec_ref_pkg::flit_t f_line[longint unsigned];
  fec_ref_pkg::flit_t f_err[longint unsigned];
  int unsigned f_n[longint unsigned];
  int unsigned f_lanes[longint unsigned];
  realtime f_t0[longint unsigned];
  logic [31:0] f_phys[longint unsigned];
  logic [3:0] f_type[longint unsigned];
  fec_ref_pkg::flit_t null_line;  // the null idle flit's line form

  initial null_line = fec_ref_pkg::encode(fec_ref_pkg::null_framer());

  // The bytes an INJ_FEC_SYM injection changes (Forward error correction, Encoder): val in
  // count consecutive bytes of logical lane lane's part of the flit at width lanes, from lane
  // byte pos (the lane format's numbering); bytes past the lane's last byte are left alone.
  function automatic fec_ref_pkg::flit_t inj_pattern(
      int unsigned lane, int unsigned pos, int unsigned count, logic [7:0] val, int unsigned lanes);
    fec_ref_pkg::flit_t x;
    x = '0;
    for (int unsigned m = pos; m < pos + count; m++) begin
      if (m < fec_ref_pkg::lane_bytes(lanes)) x[8*fec_ref_pkg::lane_byte(lane, m, lanes)+:8] = val;
    end
    return x;
  endfunction

  // A new flit of key k, width code w, its first block entering now.
  function automatic void fec_open(longint unsigned k, logic [1:0] w);
    if (f_n.exists(k)) return;
    f_line[k] = '0;
    f_err[k] = '0;
    f_n[k] = 0;
    f_lanes[k] = 1 << w;
    f_t0[k] = $realtime;
    f_phys[k] = '0;
    f_type[k] = '0;
  endfunction

  // Flits older than k still incomplete were cut short (the lanes left data mode).
  function automatic void fec_purge(longint unsigned k);
    longint unsigned j;
    while (f_n.first(
        j
    ) && (j < k)) begin
      ctl.fec_flits_cut++;
      f_line.delete(j);
      f_err.delete(j);
      f_n.delete(j);
      f_lanes.delete(j);
      f_t0.delete(j);
      f_phys.delete(j);
      f_type.delete(j);
    end
  endfunction

  // A complete flit: the transmitter's line form, then the far end's decoder and receiver.
  function automatic void fec_done(longint unsigned k);
    fec_ref_pkg::flit_t line;
    fec_ref_pkg::flit_t err;
    fec_ref_pkg::flit_t sent;
    fec_ref_pkg::flit_t want;
    fec_ref_pkg::flit_t framer;
    fec_ref_pkg::flit_t rx;
    fec_ref_pkg::dec_res_t res;
    int unsigned lanes;
    realtime t0;
    logic [31:0] phys;
    bit good;
    line  = f_line[k];
    err   = f_err[k];
    lanes = f_lanes[k];
    t0    = f_t0[k];
    phys  = f_phys[k];
    fec_purge(k);
    f_line.delete(k);
    f_err.delete(k);
    f_n.delete(k);
    f_lanes.delete(k);
    f_t0.delete(k);
    f_phys.delete(k);
    f_type.delete(k);
    ctl.fec_flits++;
    if (ctl.fec_flits == 1) $display("%m: FEC mode: first flit taken whole at %0t", t0);
    // The transmitter: the line form of the specification's encoder over the framer form, or
    // that line form with the pattern of an injection the test requested.
    sent = line;
    if (line == null_line) begin
      framer = fec_ref_pkg::null_framer();
      want   = line;
    end else begin
      framer = fec_ref_pkg::to_framer(line);
      want   = fec_ref_pkg::encode(framer);
      if ((want != line) && (ctl.fec_inj_pend != 0)) begin
        sent = line ^ inj_pattern(ctl.fec_inj_lane, ctl.fec_inj_pos, ctl.fec_inj_count,
                                  ctl.fec_inj_val, lanes);
        framer = fec_ref_pkg::to_framer(sent);
        want = fec_ref_pkg::encode(framer);
        if (want != sent) begin
          $fatal(1, "%m: FEC flit %0d (%0t): not the line form of the encoder, %s", ctl.fec_flits,
                 t0, "with or without the injection expected");
        end
        ctl.fec_inj_pend--;
        ctl.fec_inj_seen++;
      end else if (want != line) begin
        $fatal(1, "%m: FEC flit %0d (%0t, header %h): bytes 236 to 255 %h, the encoder gives %h",
               ctl.fec_flits, t0, line[95:0], line[8*fec_ref_pkg::LINE_CRC+:160],
               want[8*fec_ref_pkg::LINE_CRC+:160]);
      end
      if (fec_ref_pkg::crc32(framer) != framer[CRC_LSB+:32]) begin
        $fatal(1, "%m: FEC flit %0d (%0t): CRC field %h, the CRC-32 of the framer form is %h",
               ctl.fec_flits, t0, framer[CRC_LSB+:32], fec_ref_pkg::crc32(framer));
      end
    end
    if (framer[3:0] != gys_pkg::FTYPE_CTRL) begin
      if ((framer[3:0] > FEC_MAX_SLOTS) || (framer[SLOT14_CODE_LSB+:4] != 0)) begin
        $fatal(1, "%m: FEC flit %0d (%0t): TYPE %0d, slot 14 code %h: at most %0d slots in FEC %s",
               ctl.fec_flits, t0, framer[3:0], framer[SLOT14_CODE_LSB+:4], FEC_MAX_SLOTS, "mode");
      end
    end
    // The far end's decoder takes the line form with the channel's wrong bits.
    rx   = line ^ err;
    good = 1'b1;
    if (err != '0) ctl.fec_flits_hit++;
    if (rx != want) begin
      res = fec_ref_pkg::decode(rx, lanes);
      if (res.internal) $fatal(1, "%m: FEC flit %0d: the reference decoder failed", ctl.fec_flits);
      case (res.verdict)
        fec_ref_pkg::V_CORR: begin
          ctl.fec_corr++;
          ctl.fec_hist[res.nsym-1]++;
          for (int l = 0; l < int'(lanes); l++) ctl.fec_sym[phys[4*l+:4]] += res.lane_sym[l];
        end
        fec_ref_pkg::V_UNCORR: ctl.fec_uncorr++;
        default: ;
      endcase
      if (res.verdict == fec_ref_pkg::V_UNCORR) begin
        good = 1'b0;
      end else if (res.framer != framer) begin
        // Restored to another codeword: its CRC decides
        good = (fec_ref_pkg::crc32(res.framer) == res.framer[CRC_LSB+:32]);
        ctl.fec_miscorr++;
        if (good) begin
          $fatal(1, "%m: FEC flit %0d (%0t): %s", ctl.fec_flits, t0,
                 "corrected to another flit that passes CRC-32: beyond the bench's prediction");
        end
      end
      if (!good) ctl.fec_beyond++;
    end
    // The receiver of the protocol page, with the flit the transmitter meant
    if (framer[3:0] != gys_pkg::FTYPE_CTRL) ctl.data_flit(int'(framer[14:5]), !good, t0);
    else ctl.ctrl_flit(int'(framer[7:4]), !good, t0);
  endfunction

  // ---- Wire bit errors in AMs ----
  localparam int unsigned AM_TOL_BITS = 6;  // wrong type and pattern bits of a damaged AM
  localparam int unsigned AM_LOSS_CHECKS = 4;  // failed checks in a row that lose alignment

  // Descrambled wrong bits of a block from the wrong scrambled bits s entering it, with st the
  // wrong scrambled bits of the 58 before it (the descrambler is linear); st moves on.
  function automatic logic [BLK_W-1:0] err_desc(logic [BLK_W-1:0] s, inout logic [SCR_ST_W-1:0] st);
    logic [SCR_ST_W+BLK_W-1:0] x;
    x  = {s, st};
    st = x[BLK_W+:SCR_ST_W];
    return x[SCR_ST_W+:BLK_W] ^ x[SCR_ST_W-SCR_TAP+:BLK_W] ^ x[0+:BLK_W];
  endfunction

  function automatic logic [7:0] bip_fold(logic [BLK_W-1:0] x);
    logic [7:0] b;
    b = '0;
    for (int k = 0; k < BLK_W / 8; k++) b ^= x[8*k+:8];
    return b;
  endfunction

  // The descrambled wrong bits mask m leaves past its AM, in the next block of the lane.
  function automatic logic [BLK_W-1:0] am_spill(logic [WORD_W-1:0] m);
    logic [SCR_ST_W-1:0] st;
    logic [BLK_W-1:0] e;
    st = '0;
    e  = err_desc(m[WORD_W-1:2], st);
    return err_desc('0, st);
  endfunction

  // Whether the flit starting at edge n follows an AM (at edge n - 1) with a staged mask whose
  // copies reach it, on any lane.
  function automatic bit am_spill_hit(longint unsigned n);
    for (int q = 0; q < int'(NUM_PHY); q++) begin
      if ((ctl.am_stage_edge[q] + 1 == n) && (am_spill(ctl.am_stage[q]) != '0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The receiver's view of the AM of logical lane l on physical lane p with mask m (zero: no
  // error; spill: m was placed, the next block being a flit block): a damaged AM (header not
  // the data header, at most AM_TOL_BITS of the 40 type and pattern bits wrong) or a good AM
  // naming another lane or width is a failed check; more wrong bits lose the AM and the
  // alignment; the BIP-8 fields are compared with the BIP-8 of the wrong bits in the data
  // blocks since the last AM (a bit position errored when either field disagrees).
  function automatic void am_place(int unsigned p, int unsigned l, logic [WORD_W-1:0] m, bit spill);
    logic [SCR_ST_W-1:0] st;
    logic [BLK_W-1:0] e_am;
    logic [BLK_W-1:0] e_nx;
    logic [1:0] hdr;
    int unsigned n40;
    bit fail;
    st   = '0;
    e_am = err_desc(m[WORD_W-1:2], st);
    e_nx = err_desc('0, st);
    hdr  = gys_pkg::SH_CTRL ^ m[1:0];
    if (hdr == gys_pkg::SH_DATA) $fatal(1, "%m: an AM error mask that makes a data header");
    if (hdr != gys_pkg::SH_CTRL) ctl.am_hdr_pred[p]++;
    if (m != '0) ctl.am_err_placed[p]++;
    n40 = $countones(e_am[7:0]) + $countones(e_am[63:32]);
    if (n40 > AM_TOL_BITS) begin
      ctl.am_loss_pred++;
      ctl.am_run[l]  = 0;
      ctl.am_fold[p] = '0;
      return;
    end
    fail = (hdr != gys_pkg::SH_CTRL) || (n40 != 0) || (e_am[11:8] != '0) || (e_am[15:14] != '0);
    if (((e_am[23:16] ^ ctl.am_fold[p]) | (e_am[31:24] ^ ctl.am_fold[p])) != '0) begin
      ctl.am_bip_pred[l]++;
    end
    ctl.am_fold[p] = spill ? bip_fold(e_nx) : '0;
    if (spill && (e_nx != '0)) ctl.am_spill_lanes++;
    if (fail) begin
      ctl.am_bad_pred[l]++;
      ctl.am_run[l]++;
      if (ctl.am_run[l] >= AM_LOSS_CHECKS) begin
        ctl.am_loss_pred++;
        ctl.am_run[l] = 0;
      end
    end else begin
      ctl.am_run[l] = 0;
    end
  endfunction
  // ---- end wire bit errors in AMs ----
  // ---- Cut-through receive: the flit and message record of c2c_lane_if, and its one-shot
  // flit errors (not in FEC mode). The header's two blocks (slot codes 0 to 6 in block 0,
  // 7 to 14 in block 1) may enter in the same edge on two lanes, in either order: each is kept
  // by the flit's key until the other has come; a key older than the newest header's belongs
  // to a flit that will not complete (a control flit's block 1, a flit cut short). ----
  int unsigned ct_h0_ord[longint unsigned];
  int unsigned ct_h0_typ[longint unsigned];
  logic [27:0] ct_h0_codes[longint unsigned];
  bit ct_h0_first[longint unsigned];
  int ct_h0_verdict[longint unsigned];
  realtime ct_h0_t[longint unsigned];
  logic [31:0] ct_h1[longint unsigned];
  bit ct_arm_on;  // a later block of flit ct_arm_key is to be hit
  longint unsigned ct_arm_key;
  int unsigned ct_arm_blk;
  // A new flit (key ct_dfr_key, SEQ, hit so far, header time) whose placement waits for its
  // second header block (c2c_lane_if, straddling out): the receiver view takes it then, or at
  // the next header if the flit was cut short before its block 1.
  bit ct_dfr_on;
  longint unsigned ct_dfr_key;
  int ct_dfr_seq;
  bit ct_dfr_hit;
  realtime ct_dfr_t;

  initial begin
    ct_arm_on = 1'b0;
    ct_dfr_on = 1'b0;
  end

  // The receiver view of a deferred flit that is not the one of key k (a header of another
  // flit is entering): it was cut short, no placement.
  function automatic void ct_dfr_flush(longint unsigned k);
    if (!ct_dfr_on || (ct_dfr_key == k)) return;
    ct_dfr_on = 1'b0;
    ctl.data_flit(ct_dfr_seq, ct_dfr_hit, ct_dfr_t);
    if (ct_h0_verdict.exists(ct_dfr_key)) ct_h0_verdict[ct_dfr_key] = ctl.ct_last_verdict;
  endfunction

  // The deferred flit of key k with both header blocks in (TYPE typ, slot codes codes): the
  // straddling-out placement (block ct_place_blk armed), then the receiver view.
  function automatic void ct_dfr_decide(longint unsigned k, int unsigned typ, logic [59:0] codes);
    int vc;
    int unsigned n;
    ct_dfr_on = 1'b0;
    if (ctl.ct_straddles_out(typ, codes, vc, n) && (ctl.ct_place_req != 0)) begin
      ctl.ct_place_req--;
      ctl.ct_place_seq  = ct_dfr_seq;
      ctl.ct_place_left = ctl.ct_place_copies - 1;
      ctl.ct_chain_next = 1'b0;
      // The straddling-out message's number on its VC: its first flit is this one
      ctl.ct_note_placed(ct_h0_ord[k], ct_dfr_seq, ct_dfr_t, -1, -1, 0, vc,
                         ctl.ct_msg_f0[vc].size(), n);
      ct_dfr_hit = 1'b1;
      ct_arm_on  = 1'b1;
      ct_arm_key = k;
      ct_arm_blk = ctl.ct_place_blk;
    end
    ctl.data_flit(ct_dfr_seq, ct_dfr_hit, ct_dfr_t);
    ct_h0_verdict[k] = ctl.ct_last_verdict;
  endfunction

  function automatic void ct_try(longint unsigned k);
    longint unsigned j;
    while (ct_h1.first(j) && (j < k)) ct_h1.delete(j);
    while (ct_h0_ord.first(
        j
    ) && (j < k)) begin
      ct_h0_ord.delete(j);
      ct_h0_typ.delete(j);
      ct_h0_codes.delete(j);
      ct_h0_first.delete(j);
      ct_h0_verdict.delete(j);
      ct_h0_t.delete(j);
    end
    if (!ct_h0_ord.exists(k) || !ct_h1.exists(k)) return;
    if (ct_dfr_on && (ct_dfr_key == k)) ct_dfr_decide(k, ct_h0_typ[k], {ct_h1[k], ct_h0_codes[k]});
    ctl.ct_flit(ct_h0_ord[k], ct_h0_typ[k], {ct_h1[k], ct_h0_codes[k]}, ct_h0_first[k],
                ct_h0_verdict[k], ct_h0_t[k]);
    ct_h0_ord.delete(k);
    ct_h0_typ.delete(k);
    ct_h0_codes.delete(k);
    ct_h0_first.delete(k);
    ct_h0_verdict.delete(k);
    ct_h0_t.delete(k);
    ct_h1.delete(k);
  endfunction

  // A data flit's header block (key k, descrambled d) entering on logical lane 0: its number,
  // a placed error if one is due (header: the scrambled payload bit 5 of this block, as
  // corrupt_seq; a later block: armed for ct_block), then the receiver view.
  function automatic void ct_data_flit(longint unsigned k, logic [63:0] d,
                                       inout logic [WORD_W-1:0] raw, inout bit hit);
    int seq;
    bit is_new;
    bit place;
    bit in_win;
    int msg;
    int unsigned lead;
    int unsigned ord;
    bit defer;
    ct_dfr_flush(k);
    seq = int'(d[14:5]);
    is_new = (seq == (ctl.tx_high + 1) % 1024);
    ord = ctl.ct_number(seq);
    place = 1'b0;
    defer = 1'b0;
    msg = -1;
    lead = 0;
    in_win = (ctl.ct_place_want_seq < 0) ||
        (((ctl.ct_place_want_seq - seq + 1024) % 1024) <= int'(ctl.ct_place_want_win));
    if (!is_new) ctl.ct_resend(seq);
    if ((ctl.ct_place_left != 0) && (seq == ctl.ct_place_seq) && !is_new) begin
      place = 1'b1;  // a resend of the flit placed last
    end else if (is_new && (ctl.ct_place_req != 0) && (ctl.ct_place_out_max != 0)) begin
      defer = 1'b1;  // decided with the header's second block (ct_dfr_decide)
    end else if (is_new && (ctl.ct_place_req != 0) && in_win) begin
      if (ctl.ct_chain_next || !ctl.ct_place_straddle) place = 1'b1;
      else if (ctl.ct_straddles(ord, d[39:36], ctl.ct_place_lead, msg, lead)) place = 1'b1;
      else place = (seq == ctl.ct_place_want_seq);  // the window's last flit, straddled or not
      if (place) begin
        ctl.ct_place_req--;
        ctl.ct_place_seq  = seq;
        ctl.ct_place_left = ctl.ct_place_copies;
        ctl.ct_chain_next = ctl.ct_place_chain && (ctl.ct_place_req != 0);
        ctl.ct_note_placed(ord, seq, $realtime, (msg >= 0) ? int'(d[38:36]) : -1, msg, lead, -1, -1,
                           0);
      end
    end else if (is_new) begin
      ctl.ct_chain_next = 1'b0;
    end
    if (place) begin
      ctl.ct_place_left--;
      hit = 1'b1;
      if (ctl.ct_place_blk == 0) begin
        raw[7] ^= 1'b1;
      end else begin
        ct_arm_on  = 1'b1;
        ct_arm_key = k;
        ct_arm_blk = ctl.ct_place_blk;
      end
    end
    if (defer) begin
      ct_dfr_on  = 1'b1;
      ct_dfr_key = k;
      ct_dfr_seq = seq;
      ct_dfr_hit = hit;
      ct_dfr_t   = $realtime;
    end else begin
      ctl.data_flit(seq, hit);
    end
    ct_h0_ord[k] = ord;
    ct_h0_typ[k] = int'(d[3:0]);
    ct_h0_codes[k] = d[63:36];
    ct_h0_first[k] = is_new;
    ct_h0_verdict[k] = ctl.ct_last_verdict;  // a deferred flit's: set by ct_dfr_decide
    ct_h0_t[k] = $realtime;
    ct_try(k);
  endfunction

  // Every data block of a flit (key k, block blk) entering: block 1 completes the header's
  // slot codes; the block an armed error waits for gets it (a block of a later block time than
  // the header's: the header's lane has armed it at an earlier edge).
  function automatic void ct_block(longint unsigned k, int unsigned blk, logic [63:0] d,
                                   inout logic [WORD_W-1:0] raw);
    if (blk == 1) begin
      ct_h1[k] = d[31:0];
      ct_try(k);
    end
    if (ct_arm_on && (k == ct_arm_key) && (blk == ct_arm_blk)) begin
      if (ctl.ct_place_bit > 5)
        $fatal(1, "%m: placed flit error at scrambled bit %0d", ctl.ct_place_bit);
      raw[2+ctl.ct_place_bit] ^= 1'b1;
      ct_arm_on = 1'b0;
    end
  endfunction
  // ---- end cut-through receive ----

  // ---- Control-flit fields (c2c_lane_if ck_*): blocks 0 to 3 of each flit entering, by key,
  // until all four have come (they may enter in one edge on four lanes, in any order); a key
  // more than a flit time of x1 older than the newest belongs to a flit cut short. ----
  logic [4*BLK_W-1:0] ck_acc[longint unsigned];
  logic [3:0] ck_got[longint unsigned];

  function automatic void ck_block(longint unsigned k, int unsigned blk, logic [63:0] d);
    longint unsigned j;
    while (ck_got.first(
        j
    ) && (j + FLIT_BLKS < k)) begin
      ck_got.delete(j);
      ck_acc.delete(j);
    end
    if (!ck_got.exists(k)) begin
      ck_got[k] = '0;
      ck_acc[k] = '0;
    end
    ck_acc[k][BLK_W*blk+:BLK_W] = d;
    ck_got[k][blk] = 1'b1;
    if (ck_got[k] == 4'hF) begin
      ctl.ck_flit(ck_acc[k]);
      ck_got.delete(k);
      ck_acc.delete(k);
    end
  endfunction
  // ---- end control-flit fields ----

  logic [NUM_PHY-1:0] out_am;  // the block leaving in this block time is an AM
  logic [NUM_PHY-1:0] out_skip;  // ... a SKIP

  // SKIP blocks leaving together with another lane's AM, per lane (the AM lanes are the
  // lanes carrying logical lanes: only they send AMs), and the cycle of the last AM and SKIP
  // of each lane. Registered flags of every lane are compared here, one edge after the lanes
  // set them.
  always @(posedge i_tx_clk) begin
    ctl.cycle++;
    if (ctl.ct_clear_req) begin
      ctl.ct_clear();
      ctl.ct_clear_req = 1'b0;
    end
    for (int p = 0; p < int'(NUM_PHY); p++) begin
      logic [NUM_PHY-1:0] others;
      others = out_am;
      others[p] = 1'b0;
      if (out_am[p]) ctl.last_am[p] = ctl.cycle;
      if (out_skip[p]) begin
        ctl.last_skip[p] = ctl.cycle;
        if (others != '0) begin
          ctl.skip_at_am[p]++;
          ctl.last_skip_at_am[p] = ctl.cycle;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PHY; p++) begin : g_lane
    logic [HIST_W-1:0] hist;
    logic [WORD_W-1:0] word;
    logic rx_clk;
    logic [SCR_ST_W-1:0] dsc_st;  // last scrambled payload bits entering, for the descrambler
    cls_e cls_buf[CLS_DEPTH];  // class of each block entering, by entry count
    int unsigned cls_wr;
    // Flit grid of the lane, from its last AM: logical lane, width code, block time.
    logic grid_ok;
    logic [gys_pkg::LANE_ID_W-1:0] grid_lane;
    logic [1:0] grid_width;
    int unsigned grid_bt;
    logic am_o;
    logic skip_o;
    // FEC mode: the block entered at the last edge, kept until this edge shows the next block
    // (a burst placed in it must leave its copies in flit blocks): in a flit, its flit key and
    // block, its payload as sent, the scrambled bits the channel flipped in it; the state of
    // the error stream's descrambler; the lane's edge count and the key of its current flit.
    bit pv_in;
    longint unsigned pv_key;
    int unsigned pv_blk;
    logic [BLK_W-1:0] pv_d;
    logic [BLK_W-1:0] pv_es;
    logic [gys_pkg::LANE_ID_W-1:0] pv_lane;
    logic [SCR_ST_W-1:0] err_st;
    longint unsigned n_edge;
    // The block entered at the last edge was an AM of logical lane am_pv_lane (its mask is
    // placed at this edge when this block is a flit block).
    bit am_pv;
    logic [gys_pkg::LANE_ID_W-1:0] am_pv_lane;
    longint unsigned cur_key;
    int unsigned burst_n;  // words of the current inverted-word burst so far

    assign out_am[p]   = am_o;
    assign out_skip[p] = skip_o;

    initial begin
      am_o = 1'b0;
      skip_o = 1'b0;
      hist = '0;
      rx_clk = 1'b0;
      dsc_st = '0;
      cls_wr = 0;
      grid_ok = 1'b0;
      grid_lane = '0;
      grid_width = '0;
      grid_bt = 0;
      foreach (cls_buf[i]) cls_buf[i] = CLS_OTHER;
      pv_in = 1'b0;
      pv_key = 0;
      pv_blk = 0;
      pv_d = '0;
      pv_es = '0;
      pv_lane = '0;
      err_st = '0;
      n_edge = 0;
      cur_key = 0;
      am_pv = 1'b0;
      am_pv_lane = '0;
      burst_n = 0;
    end

    // Recovered clock: the transmit clock, half a period and a lane-dependent phase later, so
    // the receiver samples each word in the middle of its bit time.
    always @(i_tx_clk) begin
      rx_clk <= #(TX_HALF_PERIOD_PS + 13.0 * p) i_tx_clk;
    end
    assign o_rx_clk[p] = rx_clk;

    always @(posedge i_tx_clk) begin
      logic [WORD_W-1:0] w;
      int unsigned k;
      int unsigned nflip;
      logic [WORD_W-1:0] raw;
      logic [SCR_ST_W+63:0] ext;
      logic [63:0] d;
      cls_e cls;
      bit hit;
      logic [WORD_W-1:0] raw0;
      bit in_flit;
      int unsigned blk;
      raw = {i_tx_data[p], i_tx_hdr[p]};
      raw0 = raw;
      in_flit = 1'b0;
      blk = 0;
      n_edge++;
      // Descramble the entering block (x^58+x^39+1, self-synchronizing).
      ext = {raw[WORD_W-1:2], dsc_st};
      // d[i] = s[i] ^ s[i-39] ^ s[i-58], with ext[58 + i] = s[i]
      d = ext[SCR_ST_W+:64] ^ ext[SCR_ST_W-SCR_TAP+:64] ^ ext[0+:64];
      dsc_st = ext[64+:SCR_ST_W];
      cls = CLS_OTHER;
      // The AM entered last, now that this block shows what follows it: its mask goes into
      // the word at the top of the history (it has not left: a word of channel delay).
      if (am_pv) begin
        logic [WORD_W-1:0] m;
        bit spill;
        am_pv = 1'b0;
        spill = (raw[1:0] == gys_pkg::SH_DATA) && grid_ok;
        m = '0;
        if (spill && (ctl.am_err_q[p].size() != 0)) m = ctl.am_err_q[p].pop_front();
        if (m != '0) begin
          if (ctl.skew_bits[p] + WORD_W * ctl.delay_words < WORD_W) begin
            $fatal(1, "%m: an AM error needs a channel delay of a word (delay_words)");
          end
          hist[HIST_W-WORD_W+:WORD_W] ^= m;
          pv_es ^= m[WORD_W-1:2];
          ctl.bits_flipped[p] += $countones(m);
        end
        am_place(p, int'(am_pv_lane), m, spill);
      end
      if (raw[1:0] == gys_pkg::SH_CTRL) begin
        if ((d[7:0] == gys_pkg::BT_AM) && (d[63:32] == gys_pkg::AM_PATTERN)) begin
          cls = CLS_AM;
          am_pv = 1'b1;
          am_pv_lane = d[11:8];
          ctl.am_stage[p] = (ctl.am_err_q[p].size() != 0) ? ctl.am_err_q[p][0] : '0;
          ctl.am_stage_edge[p] = n_edge;
          grid_ok = 1'b1;
          grid_lane = d[11:8];
          grid_width = d[15:14];
          grid_bt = 0;
          // Logical lane 0 moves with a retrain: the last lane to name it carries it
          if (d[11:8] == '0) begin
            ctl.carries_lane0 = '0;
            ctl.carries_lane0[p] = 1'b1;
            ctl.data_mode = 1'b1;
          end
          if (ctl.am_corrupt[p]) begin
            raw[4:2] ^= 3'b111;
            ctl.am_corrupted[p]++;
            ctl.faults_untracked++;
          end
        end else if (d[7:0] == gys_pkg::BT_SKIP) begin
          cls = CLS_SKIP;
        end else begin
          grid_ok = 1'b0;
          if ((d[7:0] == gys_pkg::BT_TS1) || (d[7:0] == gys_pkg::BT_TS2)) ctl.ts_plain_seen++;
          if ((d[7:0] == gys_pkg::BT_TS1F) || (d[7:0] == gys_pkg::BT_TS2F)) ctl.ts_fec_seen++;
          // Training or lane idle on the lane of logical lane 0 after data mode: the
          // transmitter retrains or takes a link reset.
          if (ctl.data_mode && ctl.carries_lane0[p]) begin
            ctl.trainings_seen++;
            if (!ctl.link_active) ctl.trainings_idle++;
            ctl.after_training = 1'b1;
            ctl.data_mode = 1'b0;
          end
        end
      end else if ((raw[1:0] == gys_pkg::SH_DATA) && grid_ok) begin
        // Block grid_lane + W * grid_bt of the flit (W lanes), the flit keyed by the edge of
        // its first block time
        in_flit = 1'b1;
        blk = int'(grid_lane) + (1 << grid_width) * grid_bt;
        if (grid_bt == 0) cur_key = n_edge;
        if (!ctl.fec_on) ct_block(cur_key, blk, d, raw);
        if (ctl.ck_log_on && (blk < 4)) ck_block(cur_key, blk, d);
        if (ctl.fec_on && (grid_bt == 0)) fec_open(cur_key, grid_width);
        // Row block 0 of a flit (flit bits 0..63, the header) is logical lane 0's block in the
        // flit's first block time.
        if ((grid_lane == '0) && (grid_bt == 0)) begin
          ctl.flits_seen++;
          ctl.last_flit_type = (d[3:0] != gys_pkg::FTYPE_CTRL) ? int'(d[3:0]) : 16 + int'(d[7:4]);
          if (ctl.fec_on) f_type[cur_key] = d[3:0];
          // The copies of an AM error of the block time before reach this flit
          hit = !ctl.fec_on && am_spill_hit(n_edge);
          if (hit) ctl.am_flits_hit++;
          if (d[3:0] != gys_pkg::FTYPE_CTRL) begin
            ctl.data_flits_seen++;
            ctl.type_seen[d[3:0]]++;
            if (int'(d[14:5]) == ctl.seq_watch) ctl.seq_watch_cycle.push_back(ctl.cycle);
            if ((ctl.corrupt_seq_cnt != 0) && (int'(d[14:5]) == ctl.corrupt_seq)) begin
              raw[7] ^= 1'b1;
              ctl.corrupt_seq_cnt--;
              ctl.flits_corrupted++;
              hit = 1'b1;
            end
            // FEC mode: the receiver view follows once the flit is complete
            if (!ctl.fec_on) ct_data_flit(cur_key, d, raw, hit);
          end else begin
            // A deferred data flit cut short takes the receiver view before this flit
            if (!ctl.fec_on) ct_dfr_flush(cur_key);
            if ((d[7:4] == gys_pkg::CK_NACK) && (ctl.corrupt_nack_cnt != 0)) begin
              raw[7] ^= 1'b1;
              ctl.corrupt_nack_cnt--;
              ctl.nacks_corrupted++;
              hit = 1'b1;
            end
            if (!ctl.fec_on) ctl.ctrl_flit(int'(d[7:4]), hit);
          end
        end
        grid_bt = (grid_bt + 1) % (FLIT_BLKS >> grid_width);
      end
      if (ctl.fec_on) begin
        logic [BLK_W-1:0] es;
        logic [SCR_ST_W+BLK_W-1:0] ext_e;
        logic [BLK_W-1:0] ed;
        bit fits;
        // A burst in the block entered last, now that this block is known to be a flit block
        // too (and the same flit, or a data flit, when the test asks for it). The block has
        // not left yet: the channel delays every lane by at least a word.
        es   = pv_es;
        fits = (ctl.fec_err_req[p] != 0) && pv_in && in_flit;
        if (ctl.fec_err_same_flit && (pv_key != cur_key)) fits = 1'b0;
        if (ctl.fec_err_data_only && !f_type.exists(pv_key)) fits = 1'b0;
        else if (ctl.fec_err_data_only && (f_type[pv_key] == gys_pkg::FTYPE_CTRL)) fits = 1'b0;
        if (fits) begin
          int unsigned len;
          int unsigned b0;
          logic [BLK_W-1:0] m;
          len = ctl.fec_err_len[p];
          if ((len == 0) || (len > BLK_W)) $fatal(1, "%m: burst of %0d bits", len);
          if (ctl.skew_bits[p] + WORD_W * ctl.delay_words < WORD_W) begin
            $fatal(1, "%m: a placed FEC error needs a channel delay of a word (delay_words)");
          end
          if (ctl.fec_err_bit[p] < 0) b0 = $urandom_range(BLK_W - len, 0);
          else b0 = ctl.fec_err_bit[p];
          if (b0 + len > BLK_W) $fatal(1, "%m: burst of %0d bits from bit %0d", len, b0);
          m = '0;
          for (int unsigned i = b0; i < b0 + len; i++) m[i] = 1'b1;
          // The word entered last sits at the top of the history: payload above its header
          hist[HIST_W-BLK_W+:BLK_W] ^= m;
          es ^= m;
          ctl.fec_err_req[p]--;
          ctl.fec_err_placed[p]++;
          ctl.bits_flipped[p] += len;
        end
        // The descrambled error of the block entered last: d = s ^ s[-39] ^ s[-58] over the
        // flipped bits alone (the descrambler is linear)
        ext_e = {es, err_st};
        ed = ext_e[SCR_ST_W+:BLK_W] ^ ext_e[SCR_ST_W-SCR_TAP+:BLK_W] ^ ext_e[0+:BLK_W];
        err_st = ext_e[BLK_W+:SCR_ST_W];
        if (pv_in && f_n.exists(pv_key)) begin
          f_line[pv_key][BLK_W*pv_blk+:BLK_W] = pv_d;
          f_err[pv_key][BLK_W*pv_blk+:BLK_W] = ed;
          f_phys[pv_key][4*pv_lane+:4] = 4'(p);
          f_n[pv_key]++;
          if (f_n[pv_key] == FLIT_BLKS) fec_done(pv_key);
        end
        pv_in = in_flit;
        pv_key = cur_key;
        pv_blk = blk;
        pv_d = d;
        pv_lane = grid_lane;
        // Bits the entrance faults above flipped in this block (AM, SEQ or NACK corruption)
        pv_es = raw[WORD_W-1:2] ^ raw0[WORD_W-1:2];
      end else begin
        pv_in  = 1'b0;
        pv_es  = '0;
        err_st = '0;
      end
      cls_buf[cls_wr%CLS_DEPTH] = cls;
      hist = {raw, hist[HIST_W-1:WORD_W]};
      k = ctl.skew_bits[p] + WORD_W * ctl.delay_words;
      if (k > WORD_W * MAX_SKEW_WORDS) k = WORD_W * MAX_SKEW_WORDS;
      // The block leaving now is the one entered ceil(k / 66) edges ago (its last bit is out).
      cls = cls_buf[(cls_wr+CLS_DEPTH-((k+WORD_W-1)/WORD_W))%CLS_DEPTH];
      cls_wr++;
      am_o   <= (cls == CLS_AM);
      skip_o <= (cls == CLS_SKIP);
      w = hist[HIST_W-WORD_W-k+:WORD_W];
      if (ctl.invert[p]) w = ~w;
      nflip = ctl.flip_req[p];
      ctl.flip_req[p] = 0;
      if ((ctl.ber_ppm[p] != 0) && ($urandom_range(999_999, 0) < ctl.ber_ppm[p] * WORD_W)) begin
        nflip++;
      end
      ctl.faults_untracked += nflip;
      for (int i = 0; i < int'(nflip); i++) begin
        w[$urandom_range(WORD_W-1, 0)] ^= 1'b1;
        ctl.bits_flipped[p]++;
      end
      // A payload bit among the first six of a data block (the header as the receiver reads it
      // after its polarity correction): the descrambler's copies of the error
      // (39 and 58 bits later) stay inside the same block, so exactly one flit is hit.
      if ((ctl.flip_data_req[p] != 0) && ((w[1:0] ^ {2{ctl.invert[p]}}) == gys_pkg::SH_DATA)) begin
        w[2+$urandom_range(5, 0)] ^= 1'b1;
        ctl.flip_data_req[p]--;
        ctl.bits_flipped[p]++;
        // FEC mode: the decoder corrects such a flip, so it is no CRC error the view can count
        if (ctl.fec_on) ctl.faults_untracked++;
        else ctl.data_block_hits++;
      end
      if (ctl.burst_left[p] != 0) begin
        if (burst_n % ctl.burst_every == 0) begin
          w = ~w;
          ctl.burst_bits[p] += WORD_W;
          ctl.bits_flipped[p] += WORD_W;
          ctl.faults_untracked++;
        end
        burst_n++;
        ctl.burst_left[p]--;
      end else begin
        burst_n = 0;
      end
      if (ctl.dead[p]) begin
        w = {$urandom(), $urandom(), 2'($urandom())};
        ctl.faults_untracked++;
      end
      word <= w;
      o_sig_det[p] <= !ctl.dead[p];
      o_rx_valid[p] <= 1'b1;
    end
    assign o_rx_hdr[p]  = word[1:0];
    assign o_rx_data[p] = word[WORD_W-1:2];
  end

endmodule
