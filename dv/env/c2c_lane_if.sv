// c2c_lane_if: controls of the lane model for one direction (the far end's transmit lanes to
// this end's receive lanes), set by the test classes.
`timescale 1ps / 1fs
interface c2c_lane_if;
  localparam int unsigned MAX_PHY = gys_pkg::MAX_PHY;
  // Event codes of the trace entries the link-layer view gives (the event list)
  localparam logic [8:0] EVT_PACK_FLIT = 9'h001;
  localparam logic [8:0] EVT_TX_CTRL = 9'h021;
  localparam logic [8:0] EVT_ACK_SENT = 9'h027;
  localparam logic [8:0] EVT_RX_DATA = 9'h02C;
  localparam logic [8:0] EVT_RX_CTRL = 9'h02D;
  localparam logic [8:0] EVT_SEQ_GAP = 9'h02F;
  localparam logic [8:0] EVT_EPISODE = 9'h031;

  int unsigned skew_bits[MAX_PHY];  // stream delay per lane, in bits
  int unsigned delay_words;  // channel delay of every lane, in words
  logic [MAX_PHY-1:0] invert;  // the pair is swapped on the board
  logic [MAX_PHY-1:0] dead;  // lane dead: no signal, garbage
  int unsigned ber_ppm[MAX_PHY];  // random bit errors per million bits
  int unsigned flip_req[MAX_PHY];  // one-shot: flip this many bits next word
  int unsigned flip_data_req[MAX_PHY];  // one-shot: flip one payload bit of the next data block
  // Burst of whole inverted words: for the next burst_left words of the lane, every
  // burst_every-th one (the first included) leaves with all 66 bits inverted; burst_bits counts
  // the wrong bits so placed.
  int unsigned burst_left[MAX_PHY];
  int unsigned burst_every;
  longint unsigned burst_bits[MAX_PHY];
  logic tx_ready;  // the PHY's transmit ready of the far end
  longint unsigned bits_flipped[MAX_PHY];
  // Block-aware faults and observations. The model descrambles each lane's transmit stream as
  // it enters the channel (before the skew), so it sees the block types, the AM fields and,
  // on the lane carrying logical lane 0, the header of every flit.
  // Every AM entering the lane gets scrambled payload bits 0 to 2 flipped: nine wrong bits in
  // its type and pattern, beyond the damaged-AM tolerance, so the receiver sees no AM there.
  logic [MAX_PHY-1:0] am_corrupt;
  longint unsigned am_corrupted[MAX_PHY];
  int corrupt_seq;  // SEQ of the data flit to corrupt (-1: none), in its header block
  int unsigned corrupt_seq_cnt;  // copies of that SEQ still to corrupt (original, replays)
  int unsigned corrupt_nack_cnt;  // NACK flits still to corrupt
  longint unsigned flits_corrupted;
  longint unsigned nacks_corrupted;
  longint unsigned data_flits_seen;  // data flit headers seen on logical lane 0
  longint unsigned flits_seen;  // flit headers of any type seen on logical lane 0
  int unsigned last_flit_type;  // data: slots used (1..15); control: 16 + kind
  // SKIP blocks that leave the channel in the same block time as an AM on another lane that
  // carries a logical lane, per lane, and the lane cycle (channel clock) of the last of them
  // and of the last SKIP.
  longint unsigned skip_at_am[MAX_PHY];
  longint unsigned last_skip_at_am[MAX_PHY];
  longint unsigned last_skip[MAX_PHY];
  longint unsigned last_am[MAX_PHY];  // lane cycle (channel clock) of the last AM leaving
  longint unsigned cycle;
  longint unsigned skip_del_at_am[MAX_PHY];  // of those, deleted by the receiving elastic buffer
  // Link-layer view of the flits entering the channel (the far end's transmit port), counted
  // from the start of the run; the counter and trace checks take differences. Transmit side:
  // flits per control kind, data flits with the next new SEQ (the others are resends), replay
  // runs (a data flit whose SEQ does not follow the last data flit's), and the number of times
  // the lane carrying logical lane 0 left data mode (a retrain or a link reset; the training
  // after a block reset is not counted).
  longint unsigned ctrl_seen[16];
  longint unsigned new_data_seen;
  longint unsigned replay_runs_seen;
  // Replay runs as a go-back-N sender starts them: a resend after a new data flit, or a resend
  // whose SEQ is not ahead of the last data flit's (a restart); a resend ahead of it continues
  // the run (flits released by an ACK during the replay are skipped).
  longint unsigned replay_starts_seen;
  bit last_was_new;
  longint unsigned trainings_seen;
  longint unsigned trainings_idle;  // of those, before the link layer ran (no retrain there)
  longint unsigned link_inits_seen;  // trainings followed by CK_INIT: link resets, SEQ from 0
  int tx_high;  // last new SEQ sent (ACK_NONE after a link reset)
  int tx_prev;  // SEQ of the last data flit sent
  bit after_training;  // no non-null control flit yet since the last training
  bit link_active;  // a data flit or a non-null control flit other than CK_INIT since the init
  bit data_mode;  // an AM of logical lane 0 seen since the last training block on its lane
  logic [MAX_PHY-1:0] carries_lane0;  // the lane whose AM last named logical lane 0
  // Faults the link-layer model cannot place in a flit: random and one-shot word flips, dead
  // lanes, corrupted AMs (each counted once per word it hits); and one-shot flips of a data
  // block's payload, each in exactly one flit the model does not identify.
  longint unsigned faults_untracked;
  longint unsigned data_block_hits;
  // The receiver of the protocol page applied to these flits and to the model's own header
  // corruptions (corrupt_seq, corrupt_nack): valid while no other fault, injection, retrain
  // or link reset touched the direction (the checks test that).
  int rx_last;  // L: last accepted SEQ
  bit rx_episode;
  longint unsigned rx_accepted;
  longint unsigned rx_ctrl_good;
  longint unsigned rx_crc_err;
  longint unsigned rx_seq_gap;
  longint unsigned rx_dup;
  longint unsigned rx_episodes;
  // While log_on: the events of the trace's transmit and receive groups that these flits give,
  // with the time the flit's first block entered the channel (the trace check's expected
  // entries): PACK_FLIT (a new data flit), TX_CTRL and ACK_SENT of the sending end, RX_DATA,
  // RX_CTRL, SEQ_GAP and EPISODE of the receiving end (the receiver model's, valid under the
  // same conditions).
  bit log_on;
  logic [8:0] log_code[$];
  realtime log_t[$];
  // Data flits by TYPE (slots used) entering the channel, from the flit headers on logical
  // lane 0; TS blocks by kind (the offer of FEC in the block type) on every lane.
  longint unsigned type_seen[16];
  longint unsigned ts_plain_seen;
  longint unsigned ts_fec_seen;
  // ---- FEC mode (Forward error correction page) ----
  // Set while the link is expected in FEC mode (both ends offer it). The channel then takes
  // every flit whole at its entrance: it checks the line form against the reference encoder
  // (parity, CRC-32 of the framer form, at most 14 slots), and predicts the far end's decoder
  // verdict with the reference decoder from the wire errors the channel itself placed. The
  // receiver view above is then updated when the flit is complete, from that prediction (a
  // flit the decoder restores is no CRC error), with the time of the flit's first block.
  bit fec_on;
  // Wire errors placed at the entrance, per physical lane: fec_err_req bursts of fec_err_len
  // consecutive scrambled payload bits (1: a single bit error), all flipped, from payload bit
  // fec_err_bit (-1: a random bit where the burst fits the block). A burst is placed in a data
  // block of a flit whose next block on the lane is a data block of a flit, so that the
  // descrambler's copies of it (39 and 58 bits later) stay in flit blocks; with
  // fec_err_same_flit both blocks belong to one flit, with fec_err_data_only to a data flit.
  // The placement needs a channel delay of at least one word (delay_words >= 1): the burst
  // goes into the block entered before the one that shows where its copies fall.
  int unsigned fec_err_req[MAX_PHY];
  int unsigned fec_err_len[MAX_PHY];
  int fec_err_bit[MAX_PHY];
  bit fec_err_same_flit;
  bit fec_err_data_only;
  longint unsigned fec_err_placed[MAX_PHY];
  // Flits taken whole; of them, flits with wrong bits from the channel, and the far end's
  // decoder results the reference decoder predicts for them: corrected, uncorrectable, not
  // restored (a CRC failure: uncorrectable, or corrected to another codeword, which fec_miscorr
  // counts), the corrected flits by corrected symbols (bin k-1: k symbols) and the corrected
  // symbols per physical lane (the receiver's lane is the sender's: lane p reaches lane p).
  longint unsigned fec_flits;
  longint unsigned fec_flits_hit;
  longint unsigned fec_corr;
  longint unsigned fec_uncorr;
  longint unsigned fec_beyond;
  longint unsigned fec_miscorr;
  longint unsigned fec_hist[8];
  longint unsigned fec_sym[MAX_PHY];
  longint unsigned fec_flits_cut;  // flits left incomplete (a retrain or a link reset)
  // INJ_FEC_SYM injections of the sending end the channel expects, with the effective fields
  // of the request (count 1 to 16, value nonzero): the next flit that is not in line form must
  // be in line form once the injection's pattern is taken off.
  int unsigned fec_inj_pend;
  int unsigned fec_inj_lane;
  int unsigned fec_inj_pos;
  int unsigned fec_inj_count;
  logic [7:0] fec_inj_val;
  longint unsigned fec_inj_seen;
  // ---- Wire bit errors in chosen AMs (the lane format's damaged AM) ----
  // am_err_q[p]: one mask per AM entering physical lane p, in order (bit 0 the first header bit
  // sent, bits 2 to 65 the scrambled payload bits; a zero mask leaves that AM alone). The
  // channel places a mask once the block after its AM is known to be a flit block, so the
  // descrambler's copies past the AM (39 and 58 bits later) fall in the first block of the next
  // flit on that lane; an AM followed by a SKIP keeps its mask for the lane's next AM. Needs a
  // channel delay of a word (delay_words >= 1). A test gives the masks of one AM block time to
  // all its lanes between two AMs, so entry i of every queue is the same AM block time.
  logic [65:0] am_err_q[MAX_PHY][$];
  logic [65:0] am_stage[MAX_PHY];  // mask due for the AM that entered at am_stage_edge[p]
  longint unsigned am_stage_edge[MAX_PHY];
  // Predictions of the receiver's view from the masks placed (Lane format, Control blocks and
  // Deskew): masks placed per physical lane; failed AM checks (AM_BAD) and BIP errors per
  // logical lane; header errors per physical lane; alignment losses (a lane's AM_LOSS_CHECKS-th
  // failed check in a row, or an AM beyond the tolerance); lanes whose AM errors reached the
  // next flit, and the flits the receiver view marked hit for them (plain mode).
  longint unsigned am_err_placed[MAX_PHY];
  longint unsigned am_bad_pred[MAX_PHY];
  longint unsigned am_bip_pred[MAX_PHY];
  longint unsigned am_hdr_pred[MAX_PHY];
  longint unsigned am_loss_pred;
  longint unsigned am_spill_lanes;
  longint unsigned am_flits_hit;
  int unsigned am_run[MAX_PHY];  // failed checks in a row, per logical lane
  logic [7:0] am_fold[MAX_PHY];  // BIP-8 of the copies in the data blocks since the last AM

  // ---- Cut-through receive ----
  // Which flits hold which messages, from the slot codes of every new data flit entering the
  // channel (flit format: SLOT_CODE[k], EOM and VC), and the receiver view's verdict of every
  // copy of a flit: the bench's own record of the flits a message of a VC spans and of the
  // flits that failed, for the abort check (c2c_ct_check). Flits are numbered by their first
  // copy (ct_n_new, from the last link restart); the messages of VC v by their order on the VC.
  int unsigned ct_n_new;  // new data flits seen
  int ct_seq_ord[1024];  // flit number of the last new flit with that SEQ
  int ct_last_verdict;  // receiver view of the last data flit: CT_V_*
  int unsigned ct_msg_f0[gys_cfg_pkg::MAX_VCS][$];  // per VC and message: first flit
  int unsigned ct_msg_f1[gys_cfg_pkg::MAX_VCS][$];  // and last flit
  bit ct_open[gys_cfg_pkg::MAX_VCS];  // the VC's last message has no EOM yet
  int unsigned ct_open_n[gys_cfg_pkg::MAX_VCS];  // slots of that open message so far
  // New data flits whose slot 0 continues a message of the flit before, by that message's
  // slots there (5: five or more)
  longint unsigned ct_lead_hist[6];
  // Copies the receiver view takes as failed (CRC error, sequence gap, duplicate): flit
  // number, kind, the time the copy's first block entered the channel, and the VCs of its slots.
  int unsigned ct_bad_ord[$];
  int ct_bad_kind[$];
  realtime ct_bad_t[$];
  logic [gys_cfg_pkg::MAX_VCS-1:0] ct_bad_vcs[$];
  logic [gys_cfg_pkg::MAX_VCS-1:0] ct_flit_vcs[int unsigned];  // per flit number
  // Placement of one-shot flit errors for the cut-through tests: ct_place_req flits still to
  // hit, each the next new data flit (with ct_place_straddle, the next whose slot 0 continues a
  // message that began in the flit before it with at least ct_place_lead of its slots there),
  // in block ct_place_blk (0: the header block, its scrambled payload bit 5, as corrupt_seq;
  // otherwise a block of a later block time of the flit, scrambled payload bit ct_place_bit of
  // 0 to 5, so that the descrambler's copies stay in the block), in that copy and in
  // ct_place_copies - 1 resends of it. With ct_place_want_seq, only a flit of SEQ
  // ct_place_want_seq - ct_place_want_win to ct_place_want_seq, and with ct_place_straddle the
  // flit of ct_place_want_seq itself whether a message straddles into it or not. With
  // ct_place_out_max above 0 (straddling out, in place of ct_place_straddle): the next new flit
  // whose last slot holds a message that continues into the next flit, began in this flit with
  // ct_place_out_min to ct_place_out_max of its slots here, is the flit's only message of its
  // VC (no earlier message end of that VC in the flit waits for the flit's verdict) and, with
  // ct_place_out_vc >= 0, is of that VC; the flit is chosen once both header blocks are in
  // (the receiver view takes it then), so ct_place_blk must lie in a later block time. Placed
  // flits: their number, SEQ, time, the message (VC, number on the VC) that straddles into them
  // and its slots in the flit before, the message (VC, number on the VC) that straddles out of
  // them and its slots in them (-1, -1 and 0: not asked for), and the time their first resend
  // entered (0: none yet).
  int unsigned ct_place_req;
  bit ct_place_straddle;
  int unsigned ct_place_lead;
  int unsigned ct_place_want_win;
  int unsigned ct_place_blk;
  int unsigned ct_place_bit;
  int unsigned ct_place_copies;
  int ct_place_want_seq;  // only a flit with this SEQ (-1: any)
  int unsigned ct_place_out_min;
  int unsigned ct_place_out_max;
  int ct_place_out_vc;
  bit ct_place_chain;  // after a placed flit, the next new flits too while ct_place_req lasts
  bit ct_chain_next;  // the last new flit was placed in a chain
  int ct_place_seq;  // SEQ of the flit placed last (-1: none), while copies remain
  int unsigned ct_place_left;  // copies of it still to hit
  int unsigned ct_placed_ord[$];
  int unsigned ct_placed_seq[$];
  realtime ct_placed_t[$];
  int ct_placed_vc[$];  // -1: no straddling message asked for
  int ct_placed_msg[$];
  int unsigned ct_placed_lead[$];
  int ct_placed_out_vc[$];
  int ct_placed_out_msg[$];
  int unsigned ct_placed_out_n[$];
  realtime ct_placed_rt[$];
  localparam int CT_V_ACC = 0;
  localparam int CT_V_CRC = 1;
  localparam int CT_V_GAP = 2;
  localparam int CT_V_DUP = 3;

  // ---- Control-flit fields and flit times on the wire ----
  // While ck_log_on: every non-null control flit entering the channel, from its first four
  // blocks (flit format: KIND and ACK in the header, the credit count of every VC in slot 0,
  // SEEN and EPOCH in slot 1), with the lane cycle (cycle) and the trainings seen before it.
  // seq_watch (-1: none): the lane cycle at which each copy of the data flit with that SEQ
  // enters (its first sending, then its resends).
  bit ck_log_on;
  int unsigned ck_kind[$];
  int unsigned ck_ack[$];
  logic [gys_cfg_pkg::MAX_VCS-1:0][gys_pkg::CREDIT_W-1:0] ck_credit[$];
  bit ck_seen[$];
  int unsigned ck_epoch[$];
  longint unsigned ck_cycle[$];
  longint unsigned ck_trainings[$];
  int seq_watch;
  longint unsigned seq_watch_cycle[$];

  // One control flit from its blocks 0 to 3 (flit bits 0 to 255).
  function automatic void ck_flit(logic [255:0] f);
    logic [gys_cfg_pkg::MAX_VCS-1:0][gys_pkg::CREDIT_W-1:0] c;
    if (!ck_log_on || (f[3:0] != gys_pkg::FTYPE_CTRL) || (f[7:4] == gys_pkg::CK_NULL)) return;
    for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) c[v] = f[96+16*v+:gys_pkg::CREDIT_W];
    ck_kind.push_back(int'(f[7:4]));
    ck_ack.push_back(int'(f[24:15]));
    ck_credit.push_back(c);
    ck_seen.push_back(f[224]);
    ck_epoch.push_back(int'(f[232:225]));
    ck_cycle.push_back(cycle);
    ck_trainings.push_back(trainings_seen);
  endfunction
  // ---- end control-flit fields ----

  // Set by the bench (a block reset): the lane model clears the record at its next edge (the
  // queues are written from the interface's side only).
  bit ct_clear_req;

  function automatic void ct_clear();
    ct_n_new = 0;
    foreach (ct_seq_ord[s]) ct_seq_ord[s] = -1;
    for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
      ct_msg_f0[v].delete();
      ct_msg_f1[v].delete();
      ct_open[v]   = 1'b0;
      ct_open_n[v] = 0;
    end
    foreach (ct_lead_hist[j]) ct_lead_hist[j] = 0;
    ct_bad_ord.delete();
    ct_bad_kind.delete();
    ct_bad_t.delete();
    ct_bad_vcs.delete();
    ct_flit_vcs.delete();
    ct_place_req = 0;
    ct_place_straddle = 1'b0;
    ct_place_lead = 0;
    ct_place_want_win = 0;
    ct_place_blk = 0;
    ct_place_bit = 0;
    ct_place_copies = 1;
    ct_place_want_seq = -1;
    ct_place_out_min = 0;
    ct_place_out_max = 0;
    ct_place_out_vc = -1;
    ct_place_chain = 1'b0;
    ct_chain_next = 1'b0;
    ct_place_seq = -1;
    ct_place_left = 0;
    ct_placed_ord.delete();
    ct_placed_seq.delete();
    ct_placed_t.delete();
    ct_placed_vc.delete();
    ct_placed_msg.delete();
    ct_placed_lead.delete();
    ct_placed_out_vc.delete();
    ct_placed_out_msg.delete();
    ct_placed_out_n.delete();
    ct_placed_rt.delete();
    ct_last_verdict = CT_V_ACC;
  endfunction

  // The flit number of a data flit with SEQ seq entering now, before the receiver view takes
  // it: a new flit (the next new SEQ) gets the next number.
  function automatic int unsigned ct_number(int seq);
    if (seq == (tx_high + 1) % 1024) begin
      ct_seq_ord[seq] = ct_n_new;
      ct_n_new++;
    end
    return (ct_seq_ord[seq] < 0) ? 0 : ct_seq_ord[seq];
  endfunction

  // Whether slot 0 of a new flit (its code c0) continues a message of its VC that began in
  // the flit before it (number ord - 1) with at least lead of its slots there; the message's
  // number on the VC and its slots so far.
  function automatic bit ct_straddles(int unsigned ord, logic [3:0] c0, int unsigned lead,
                                      output int msg, output int unsigned n);
    int unsigned v;
    v   = int'(c0[2:0]);
    msg = -1;
    n   = 0;
    if ((v >= gys_cfg_pkg::MAX_VCS) || !ct_open[v] || (ct_msg_f0[v].size() == 0)) return 0;
    if (ct_msg_f0[v][$] + 1 != ord) return 0;
    if (ct_open_n[v] < lead) return 0;
    msg = ct_msg_f0[v].size() - 1;
    n   = ct_open_n[v];
    return 1;
  endfunction

  // Whether the last slot of a new flit (TYPE typ, slot codes codes) holds a message that
  // continues into the next flit, began in this flit with ct_place_out_min to ct_place_out_max
  // of its slots here, is the flit's only message of its VC and is of ct_place_out_vc (when
  // that is 0 or more): its VC and its slots in the flit. The slots of one message are
  // contiguous in the flits (flit format).
  function automatic bit ct_straddles_out(int unsigned typ, logic [59:0] codes, output int vc,
                                          output int unsigned n);
    int last;
    int i;
    vc = -1;
    n = 0;
    last = ((typ > 15) ? 15 : int'(typ)) - 1;
    if (last < 0) return 0;
    if (codes[4*last+3] || (int'(codes[4*last+:3]) >= gys_cfg_pkg::MAX_VCS)) return 0;
    vc = int'(codes[4*last+:3]);
    if ((ct_place_out_vc >= 0) && (vc != ct_place_out_vc)) return 0;
    i = last - 1;
    n = 1;
    while ((i >= 0) && (int'(codes[4*i+:3]) == vc) && !codes[4*i+3]) begin
      n++;
      i--;
    end
    if (i < 0) return 0;  // it began in an earlier flit
    for (int j = 0; j <= i; j++) if (int'(codes[4*j+:3]) == vc) return 0;
    return (n >= ct_place_out_min) && (n <= ct_place_out_max);
  endfunction

  // Records a placed flit (number ord, SEQ seq, entered at t): the message that straddles into
  // it (VC vc, number msg on the VC, lead slots before it; -1, -1, 0: none asked for), the one
  // that straddles out of it (out_vc, out_msg, out_n slots in it; -1, -1, 0: none asked for),
  // no resend yet.
  function automatic void ct_note_placed(int unsigned ord, int seq, realtime t, int vc, int msg,
                                         int unsigned lead, int out_vc, int out_msg,
                                         int unsigned out_n);
    ct_placed_ord.push_back(ord);
    ct_placed_seq.push_back(seq);
    ct_placed_t.push_back(t);
    ct_placed_vc.push_back(vc);
    ct_placed_msg.push_back(msg);
    ct_placed_lead.push_back(lead);
    ct_placed_out_vc.push_back(out_vc);
    ct_placed_out_msg.push_back(out_msg);
    ct_placed_out_n.push_back(out_n);
    ct_placed_rt.push_back(0.0);
  endfunction

  // A copy of an earlier flit with SEQ seq entering now: the first resend of a placed flit.
  function automatic void ct_resend(int seq);
    for (int i = ct_placed_seq.size() - 1; i >= 0; i--) begin
      if ((int'(ct_placed_seq[i]) == seq) && (ct_placed_rt[i] == 0.0)) begin
        ct_placed_rt[i] = $realtime;
        return;
      end
    end
  endfunction

  // The slot codes of a data flit (number ord, TYPE typ, first copy or not), once both of its
  // header blocks have entered; verdict: the receiver view's of this copy, at time t.
  function automatic void ct_flit(int unsigned ord, int unsigned typ, logic [59:0] codes, bit first,
                                  int verdict, realtime t);
    logic [gys_cfg_pkg::MAX_VCS-1:0] vcs;
    vcs = '0;
    for (int k = 0; k < int'(typ) && k < 15; k++) begin
      int unsigned v;
      v = int'(codes[4*k+:3]);
      if (v >= gys_cfg_pkg::MAX_VCS) continue;
      vcs[v] = 1'b1;
      if (!first) continue;
      if ((k == 0) && ct_open[v]) begin
        int unsigned lead;
        lead = (ct_open_n[v] > 5) ? 5 : ct_open_n[v];
        ct_lead_hist[lead]++;
      end
      if (!ct_open[v]) begin
        ct_msg_f0[v].push_back(ord);
        ct_msg_f1[v].push_back(ord);
        ct_open[v]   = 1'b1;
        ct_open_n[v] = 0;
      end else begin
        ct_msg_f1[v][$] = ord;
      end
      ct_open_n[v]++;
      if (codes[4*k+3]) ct_open[v] = 1'b0;
    end
    if (first) ct_flit_vcs[ord] = vcs;
    if (verdict != CT_V_ACC) begin
      ct_bad_ord.push_back(ord);
      ct_bad_kind.push_back(verdict);
      ct_bad_t.push_back(t);
      ct_bad_vcs.push_back(ct_flit_vcs.exists(ord) ? ct_flit_vcs[ord] : vcs);
    end
  endfunction
  // ---- end cut-through receive ----

  // The trace entry of an event, at time t (negative: now).
  function automatic void log(logic [8:0] code, realtime t = -1.0);
    if (!log_on) return;
    log_code.push_back(code);
    log_t.push_back((t < 0.0) ? $realtime : t);
  endfunction

  // FEC counts back to zero (a test's phase of its own), with the packing and TS counts.
  function automatic void fec_clear();
    foreach (type_seen[k]) type_seen[k] = 0;
    ts_plain_seen = 0;
    ts_fec_seen   = 0;
    for (int p = 0; p < MAX_PHY; p++) begin
      fec_err_req[p] = 0;
      fec_err_len[p] = 1;
      fec_err_bit[p] = -1;
      fec_err_placed[p] = 0;
      fec_sym[p] = 0;
    end
    fec_err_same_flit = 1'b0;
    fec_err_data_only = 1'b0;
    fec_flits = 0;
    fec_flits_hit = 0;
    fec_corr = 0;
    fec_uncorr = 0;
    fec_beyond = 0;
    fec_miscorr = 0;
    foreach (fec_hist[k]) fec_hist[k] = 0;
    fec_flits_cut = 0;
    fec_inj_pend  = 0;
    fec_inj_lane  = 0;
    fec_inj_pos   = 0;
    fec_inj_count = 1;
    fec_inj_val   = 8'h01;
    fec_inj_seen  = 0;
  endfunction

  // Link-layer state back to that of a link reset (a block reset of both ends).
  function automatic void link_restart();
    tx_high = gys_pkg::ACK_NONE;
    tx_prev = gys_pkg::ACK_NONE;
    last_was_new = 1'b1;
    rx_last = gys_pkg::ACK_NONE;
    rx_episode = 1'b0;
    after_training = 1'b0;
    link_active = 1'b0;
    data_mode = 1'b0;
    carries_lane0 = '0;
  endfunction

  // One data flit with SEQ seq entering the channel at time t (negative: now); hit: it fails
  // its CRC at the receiver (the model corrupted it).
  function automatic void data_flit(int seq, bit hit, realtime t = -1.0);
    int e;
    bit is_new;
    int ahead;
    link_active = 1'b1;
    is_new = (seq == (tx_high + 1) % 1024);
    ahead = (seq - tx_prev + 1024) % 1024;
    if (is_new) begin
      new_data_seen++;
      log(EVT_PACK_FLIT, t);
      tx_high = seq;
    end
    if (seq != (tx_prev + 1) % 1024) replay_runs_seen++;
    if (!is_new && (last_was_new || (ahead == 0) || (ahead > 511))) replay_starts_seen++;
    last_was_new = is_new;
    tx_prev = seq;
    e = (rx_last + 1) % 1024;
    if (hit) begin
      rx_crc_err++;
      rx_error(t);
      ct_last_verdict = CT_V_CRC;
    end else if (seq == e) begin
      rx_accepted++;
      log(EVT_RX_DATA, t);
      rx_last = seq;
      rx_episode = 1'b0;
      ct_last_verdict = CT_V_ACC;
    end else if (((seq - e + 1024) % 1024) <= 511) begin
      rx_seq_gap++;
      log(EVT_SEQ_GAP, t);
      rx_error(t);
      ct_last_verdict = CT_V_GAP;
    end else begin
      rx_dup++;
      ct_last_verdict = CT_V_DUP;
    end
  endfunction

  // One control flit of kind k entering the channel at time t (negative: now); hit: it fails
  // its CRC at the receiver. A null idle flit that fails (FEC mode: beyond what the decoder
  // restores) is a CRC error like any other, since the receiver cannot tell its kind.
  function automatic void ctrl_flit(int unsigned k, bit hit, realtime t = -1.0);
    ctrl_seen[k]++;
    if (k == gys_pkg::CK_NULL) begin
      if (hit) begin
        rx_crc_err++;
        rx_error(t);
      end
      return;
    end
    log(EVT_TX_CTRL, t);
    if (k == gys_pkg::CK_ACK) log(EVT_ACK_SENT, t);
    // CK_INIT after a training is a link reset when the link layer had run before it (and
    // the handshake after a training that never brought the link up otherwise)
    if (after_training) begin
      after_training = 1'b0;
      if ((k == gys_pkg::CK_INIT) && link_active) begin
        link_inits_seen++;
        link_active = 1'b0;
        tx_high = gys_pkg::ACK_NONE;
        tx_prev = gys_pkg::ACK_NONE;
        last_was_new = 1'b1;
        rx_last = gys_pkg::ACK_NONE;
        rx_episode = 1'b0;
      end
    end
    if (k != gys_pkg::CK_INIT) link_active = 1'b1;
    if (hit) begin
      rx_crc_err++;
      rx_error(t);
    end else begin
      rx_ctrl_good++;
      log(EVT_RX_CTRL, t);
    end
  endfunction

  // An error at the receiver opens an episode unless one is open.
  function automatic void rx_error(realtime t = -1.0);
    if (!rx_episode) begin
      rx_episodes++;
      log(EVT_EPISODE, t);
    end
    rx_episode = 1'b1;
  endfunction

  initial begin
    for (int p = 0; p < MAX_PHY; p++) begin
      skew_bits[p] = 0;
      ber_ppm[p] = 0;
      flip_req[p] = 0;
      flip_data_req[p] = 0;
      burst_left[p] = 0;
      burst_bits[p] = 0;
      bits_flipped[p] = 0;
      am_corrupted[p] = 0;
      skip_at_am[p] = 0;
      last_skip_at_am[p] = 0;
      last_skip[p] = 0;
      last_am[p] = 0;
      skip_del_at_am[p] = 0;
      am_err_q[p].delete();
      am_stage[p] = '0;
      am_stage_edge[p] = 0;
      am_err_placed[p] = 0;
      am_bad_pred[p] = 0;
      am_bip_pred[p] = 0;
      am_hdr_pred[p] = 0;
      am_run[p] = 0;
      am_fold[p] = '0;
    end
    am_loss_pred = 0;
    am_spill_lanes = 0;
    am_flits_hit = 0;
    am_corrupt = '0;
    foreach (ctrl_seen[k]) ctrl_seen[k] = 0;
    new_data_seen = 0;
    replay_runs_seen = 0;
    replay_starts_seen = 0;
    trainings_seen = 0;
    trainings_idle = 0;
    link_inits_seen = 0;
    faults_untracked = 0;
    data_block_hits = 0;
    rx_accepted = 0;
    rx_ctrl_good = 0;
    rx_crc_err = 0;
    rx_seq_gap = 0;
    rx_dup = 0;
    rx_episodes = 0;
    log_on = 1'b0;
    fec_on = 1'b0;
    fec_clear();
    link_restart();
    ct_clear_req = 1'b0;
    ct_clear();
    ck_log_on = 1'b0;
    seq_watch = -1;
    corrupt_seq = -1;
    corrupt_seq_cnt = 0;
    corrupt_nack_cnt = 0;
    flits_corrupted = 0;
    nacks_corrupted = 0;
    data_flits_seen = 0;
    flits_seen = 0;
    last_flit_type = 0;
    cycle = 0;
    delay_words = 0;
    burst_every = 1;
    invert = '0;
    dead = '0;
    tx_ready = 1'b0;
  end
endinterface
