// link_env: the two link ends A (0) and B (1) and everything around them. Each cycle the top
// module hands over the sampled outputs of both ends; tick() runs the generators, the two
// channels (0: A to B, 1: B to A), the reference models, the scoreboards and the credit
// sources, checks the design's outputs, and leaves the inputs for the next cycle in in[].
// The bench also stands in for gys_train: lanes up after a reset, a retrain when an end
// requests one (i_retrain high, the current flit finishes, lanes down, lanes up again) and a
// link reset of an end that reports a far-end reset. An end whose ct is set receives in
// cut-through (i_rx_mode, changed only in a link reset of both ends): its slot stream goes to a
// cut-through monitor (link_ct_mon), which passes the committed entries to the scoreboard;
// every end's slot stream also goes to a model of the lane-to-core FIFO and the receive
// buffer's intake (link_l2c_mon), which must never be filled.
// The flit events of each end are matched one by one against the flits the channel took
// whole: every flit whose last row the channel took gives its events one cycle later, and no
// other flit does. The link-init fields of every CK_INIT sent are checked against the
// protocol page: EPOCH (the bench's count of the end's link resets since its block reset),
// ECHO (an EPOCH the end received since its last clear), SEEN (a current CK_INIT received).
class link_env;

  typedef struct {
    int unsigned tx_data, tx_ctrl, replay, replay_flit, timer, nack_sent, nack_rcvd, ack_sent;
    int unsigned inj_crc, inj_seq, inj_ack_drop, inj_nack_drop;  // injection done events
    int unsigned rx_data, rx_ctrl, crc, gap, dup, episode, bad_ctrl, bad_slot, ovf;
    int unsigned nack_req, local_acc, rx_ackv, rx_init, rx_other, far_reset, retrain_req;
    int unsigned rtt_n, rtt_max;
  } cnt_t;

  typedef enum int {
    RT_IDLE,
    RT_DRAIN,
    RT_DOWN
  } rt_e;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // Events a flit on the channel gives one cycle after its last row: what it is, and a replay
  // start the design may count where the model takes the flit for a continuation.
  typedef struct {
    longint unsigned t;
    bit data, replay, gbn, gbn_amb, ctrl, nack, ack, inj_crc, inj_seq;
  } fevt_t;

  typedef struct {
    int unsigned     epoch;
    longint unsigned t;
  } echo_t;

  geom_t g;
  link_body_gen gen[2];
  link_channel ch[2];
  link_scoreboard sb[2];
  link_ref_model m[2];
  link_credit_src cr[2];
  link_ct_mon ctm[2];  // by receiving end
  link_l2c_mon l2c[2];  // by receiving end
  bit ct[2];  // receive mode of each end: 1 cut-through
  end_in_t in[2];
  end_out_t out[2];
  event tick_ev;
  longint unsigned t = 0;
  flit_t null_f;

  // FEC decoder stand-ins, one per direction, and the FEC inputs of end x's gys_rx_check
  link_fec_dec fec[2];
  fec_in_t fin[2];

  // Train stand-in and resets
  int unsigned rst_cnt[2];
  longint unsigned last_reset_t[2];
  int unsigned lanes_cnt = 0;
  bit lanes_up = 1'b0;
  bit retrain = 1'b0;
  rt_e rt_state = RT_IDLE;
  int unsigned rt_cnt = 0;
  longint unsigned rt_start_t = 0;
  longint unsigned rt_end_t = 0;
  int unsigned train_time = 200;
  // A retrain the bench started itself (start_retrain with own), not on a request: the starts
  // it discards are counted as lost, none being allowed for by a retrain request.
  bit rt_own = 1'b0;
  // Per end, at the last retrain's end (the cycle whose inputs carry i_retrain low): flits
  // outstanding (model), bodies taken and not yet seen as new flits, flits cut on the wire (and
  // data flits among them) and starts discarded during the retrain, the credit-flit request;
  // and the first row of the CK_RESYNC after it.
  int unsigned rt_out[2];
  int unsigned rt_bodies[2];
  int unsigned rt_cut[2];
  int unsigned rt_cut_data[2];
  int unsigned rt_lost[2];
  bit rt_req[2];
  int unsigned rt_cut0[2];
  int unsigned rt_cut_data0[2];
  longint unsigned resync_t[2];
  int unsigned n_flush[2];  // retrains and link resets of each end in the phase
  bit down_pend = 1'b0;  // lanes down asked for by a link reset: at the end of this cycle
  bit auto_retrain = 1'b1;
  bit auto_far_reset = 1'b1;
  int unsigned n_retrains = 0;
  int unsigned n_link_resets = 0;
  longint unsigned lanes_up_t = 0;

  // Per-end checks
  bit init_prev[2];
  longint unsigned init_t[2];
  longint unsigned init_seen_rcvd_t[2];  // a CK_INIT reached this end
  longint unsigned seen1_rcvd_t[2];  // a CK_INIT with SEEN = 1 reached this end
  longint unsigned sent1_t[2];  // this end sent a CK_INIT with SEEN = 1
  bit init_check_pend[2];
  bit init_wait[2];
  longint unsigned init_wait_t[2];
  bit far_pend[2];
  longint unsigned far_pend_t[2];
  bit far_hold[2];
  bit resync_wait[2];
  int unsigned last_ack_sent[2];
  longint unsigned ack_pend_t[2];
  int unsigned ovf_exp[2];
  // Flit events lost with a link reset of their end (flits whole on the lanes just before it),
  // per phase: data flits, replayed flits, replay starts, NACK flits.
  int unsigned lost_data[2];
  int unsigned lost_replay[2];
  int unsigned lost_gbn[2];
  int unsigned lost_nack[2];
  int unsigned kinds[2][8];
  // Error injections asked for by a test (gys_replay i_inj_crc, i_inj_seq): flits still to
  // come with the injected error, and those seen on the channel
  int unsigned inj_crc_pend[2];
  int unsigned inj_seq_pend[2];
  int unsigned inj_crc_seen[2];
  int unsigned inj_seq_seen[2];
  // ACK values of the standalone ACK flits each end sent, in order
  int unsigned ack_flits[2][$];
  int unsigned epoch[2];  // EPOCH of the last CK_INIT sent
  // Link-init fields. Per end: block reset cycles to come, its EPOCH by the protocol page and
  // the one before the last change (a CK_INIT decided before the change may still leave), the
  // EPOCHs of the CK_INIT flits it received since its last link reset or lanes down (its ECHO
  // must be one of them; entries before clr_t expire a few cycles after it), the far end's
  // EPOCH recorded at its initialization.
  int unsigned blk_cnt[2];
  int unsigned ep_exp[2];
  int unsigned ep_prev[2];
  longint unsigned ep_t[2];
  echo_t echo_rx[2][$];
  longint unsigned echo_clr_t[2];
  int unsigned far_ep[2];
  // Flit events expected (from the channel) and the design's next SEQ to assign (its A from
  // the ACKs it took, plus its outstanding flits)
  fevt_t evt_exp[2][$];
  int unsigned d_ack[2];
  int unsigned d_next[2];
  cnt_t c[2];
  bit slot_ready[2];
  bit rx_ackv_off[2];
  // CK_NACK flits that reached an end before it was seen initialized: the receive check
  // decides a flit two cycles after its last row, and before the link-init handshake it
  // takes no field but the init fields from a flit (it may be of the far end's old link
  // session), so such a NACK counts as received only if the end is initialized by then.
  longint unsigned nack_pend[2][$];
  int unsigned win;
  int unsigned init_bound;

  // Tuning values driven to both ends
  int unsigned replay_timer = 1024;
  int unsigned replay_limit = 4;
  int unsigned ack_coal_count = 4;
  int unsigned ack_coal_timer = 32;

  function new(geom_t g_i);
    string nm[2];
    g = g_i;
    nm[0] = "A>B";
    nm[1] = "B>A";
    null_f = link_crc::null_flit();
    for (int d = 0; d < 2; d++) begin
      gen[d] = new(g, d);
      ch[d] = new(g, nm[d]);
      sb[d] = new(g, nm[d]);
      m[d] = new(g, nm[d], sb[d]);
      cr[d] = new(g, d == 0 ? "A grants" : "B grants", m[d]);
      ct[d] = 1'b0;
      fec[d] = new(g, nm[d]);
      fin[d] = '0;
      in[d] = '0;
      out[d] = '0;
      rst_cnt[d] = 0;
      last_reset_t[d] = 0;
      slot_ready[d] = 1'b1;
      rx_ackv_off[d] = 1'b0;
      // The block reset holds at the start, with the link reset of the first test.
      blk_cnt[d] = 4;
      ep_exp[d] = 0;
      ep_prev[d] = 0;
      ep_t[d] = 0;
      echo_clr_t[d] = 0;
      d_ack[d] = 1023;
      d_next[d] = 0;
      n_flush[d] = 0;
      clear_end(d);
    end
    for (int y = 0; y < 2; y++) ctm[y] = new(g, y == 0 ? "A rx" : "B rx", sb[1-y]);
    for (int y = 0; y < 2; y++) l2c[y] = new(g, y == 0 ? "A rx" : "B rx");
    set_win();
    clear_counts();
  endfunction

  function void set_win();
    int unsigned p;
    p   = ch[0].pace > ch[1].pace ? ch[0].pace : ch[1].pace;
    win = 4 * g.rows * p + 40;
    for (int d = 0; d < 2; d++) begin
      cr[d].win = win;
      m[d].lag = 3 * g.rows * p + 24;
      m[d].lead = 3 * g.rows * p + 24;
      m[d].rep_bound = 4 * g.rows * p + 40;
      m[d].replay_timer = replay_timer;
      m[d].replay_limit = replay_limit;
    end
    init_bound = 8 * (ch[0].delay + ch[1].delay) + 60 * g.rows * p + 600;
  endfunction

  function void clear_end(int x);
    init_prev[x] = 1'b0;
    init_t[x] = NEVER;
    init_seen_rcvd_t[x] = NEVER;
    seen1_rcvd_t[x] = NEVER;
    sent1_t[x] = NEVER;
    init_check_pend[x] = 1'b0;
    far_pend[x] = 1'b0;
    far_hold[x] = 1'b0;
    resync_wait[x] = 1'b0;
    last_ack_sent[x] = 1023;
    ack_pend_t[x] = t;
    nack_pend[x].delete();
    far_ep[x] = 0;
    echo_clear(x);
    drop_evt(x);
  endfunction

  // Link reset of end x: the events of flits whole on the lanes just before it are lost.
  function void drop_evt(int x);
    foreach (evt_exp[x][i]) begin
      lost_data[x] += evt_exp[x][i].data;
      lost_replay[x] += evt_exp[x][i].replay;
      lost_gbn[x] += evt_exp[x][i].gbn;
      lost_nack[x] += evt_exp[x][i].nack;
    end
    evt_exp[x].delete();
  endfunction

  // ECHO cleared (link reset of x, lanes down): CK_INIT flits decided before may still leave
  // with the old echo for a few cycles.
  function void echo_clear(int x);
    echo_clr_t[x] = t;
  endfunction

  // The EPOCHs that end x may echo in a flit completed now.
  function bit echo_ok(int x, int unsigned ep);
    while (echo_rx[x].size() > 0 && echo_rx[x][0].t < echo_clr_t[x] && t > echo_clr_t[x] + 6)
    void'(echo_rx[x].pop_front());
    foreach (echo_rx[x][i]) if (echo_rx[x][i].epoch == ep) return 1'b1;
    return 1'b0;
  endfunction

  function void clear_counts();
    for (int d = 0; d < 2; d++) begin
      c[d] = '{default: 0};
      // Flits already received but not yet reported are counted by the model in the
      // previous phase: the design's count starts below zero by as many.
      c[d].local_acc = 0 - m[1-d].exp_acc.size();
      c[d].rx_init = 0 - m[1-d].exp_init.size();
      ovf_exp[d] = 0;
      foreach (kinds[d][k]) kinds[d][k] = 0;
      inj_crc_pend[d] = 0;
      inj_seq_pend[d] = 0;
      inj_crc_seen[d] = 0;
      inj_seq_seen[d] = 0;
      ack_flits[d].delete();
      m[d].clear_counts();
      sb[d].clear_counts();
      ch[d].n_corrupt = 0;
      ch[d].n_drop_data = 0;
      ch[d].n_drop_ctrl = 0;
      ch[d].n_null_ins = 0;
      ch[d].n_sent = 0;
      ch[d].n_cut = 0;
      foreach (ch[d].n_cut_kind[k]) ch[d].n_cut_kind[k] = 0;
      n_flush[d] = 0;
      lost_data[d] = 0;
      lost_replay[d] = 0;
      lost_gbn[d] = 0;
      lost_nack[d] = 0;
      // Flits whole on the lanes in the last cycle give their events in the next one: the
      // counts start below zero by as many.
      foreach (evt_exp[d][i]) begin
        c[d].tx_data -= evt_exp[d][i].data;
        c[d].tx_ctrl -= evt_exp[d][i].ctrl;
        c[d].replay_flit -= evt_exp[d][i].replay;
        c[d].replay -= evt_exp[d][i].gbn;
        c[d].nack_sent -= evt_exp[d][i].nack;
        c[d].ack_sent -= evt_exp[d][i].ack;
      end
      cr[d].n_pulses = 0;
      cr[d].n_ck_credit = 0;
      cr[d].n_rpt_skip = 0;
      cr[d].n_rpt_match = 0;
      // Reports already counted whose flits reach the wire in this phase
      cr[d].n_rpt_carry = cr[d].rpt_q.size();
    end
    n_retrains = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Train stand-in
  // ---------------------------------------------------------------------------------------
  // Link reset of the ends in mask, held for a few cycles; with lanes_down the lanes retrain
  // from scratch (down for down_cycles).
  function void link_reset(bit [1:0] mask, bit lanes_down, int unsigned down_cycles);
    // EPOCH: 0 under the block reset, one more when the link reset asserts after a release
    // (the reset input applied now is high).
    for (int x = 0; x < 2; x++) begin
      if (!mask[x]) continue;
      ep_prev[x] = ep_exp[x];
      ep_t[x] = t;
      if (blk_cnt[x] > 0) ep_exp[x] = 0;
      else if (in[x].rst_n) ep_exp[x] = (ep_exp[x] + 1) % 256;
      n_flush[x]++;
      d_ack[x]  = 1023;
      d_next[x] = 0;
    end
    // Sender halves before receiver halves: a direction with both ends reset starts clean.
    for (int x = 0; x < 2; x++) begin
      if (!mask[x]) continue;
      sb[x].reset_src();
      m[x].reset_src(t);
    end
    for (int x = 0; x < 2; x++) begin
      if (!mask[x]) continue;
      rst_cnt[x] = 6;
      gen[x].reset();
      sb[1-x].reset_dst();
      m[1-x].reset_dst(t);
      ctm[x].reset();
      l2c[x].reset(t);
      cr[x].reset(t + 1);
      cr[1-x].reset_fe();
      last_reset_t[x] = t;
      ch[1-x].squash();
      clear_end(x);
      rx_ackv_off[x] = 1'b0;
      init_wait[x]   = 1'b1;
      init_wait_t[x] = t;
    end
    // An initialized far end that is not reset keeps this end's old grants until its own
    // reset, and may still accept this end's flits sent before the reset.
    for (int x = 0; x < 2; x++)
    if (mask[x] && !mask[1-x] && init_t[1-x] != NEVER && rst_cnt[1-x] == 0) begin
      cr[x].fe_suspend = 1'b1;
      m[x].use_old = 1'b1;
    end
    n_link_resets++;
    if (lanes_down) begin
      for (int x = 0; x < 2; x++) begin
        echo_clear(x);
        if (!mask[x]) n_flush[x]++;
      end
      // The lanes go down at the end of the next cycle, as the reset reaches the ends: the
      // rows the ends put out until then are taken (lanes_up_next low for them).
      lanes_cnt = down_cycles;
      down_pend = 1'b1;
    end
  endfunction

  // Block reset of the ends in mask (EPOCH back to 0), with their link reset; the lanes of
  // both ends leave data mode (the far end loses the lanes and retrains).
  function void block_reset(bit [1:0] mask, int unsigned down_cycles);
    for (int x = 0; x < 2; x++) if (mask[x]) blk_cnt[x] = 3;
    link_reset(mask, 1'b1, down_cycles);
  endfunction

  // own: started by the test, not on o_retrain_req. drain: lane cycles with i_retrain high
  // before the lanes go down; by default enough for the flit on the wire to finish.
  function void start_retrain(bit own = 1'b0, int drain = -1);
    if (rt_state != RT_IDLE || !lanes_up) return;
    retrain = 1'b1;
    rt_state = RT_DRAIN;
    rt_cnt = (drain < 0) ? 2 * g.rows * ch[0].pace + 8 : drain;
    rt_own = own;
    rt_start_t = t;
    for (int d = 0; d < 2; d++) begin
      n_flush[d]++;
      m[d].retrain_start();
      rt_cut0[d] = ch[d].n_cut;
      rt_cut_data0[d] = ch[d].n_cut_kind[int'(FK_DATA)];
    end
    link_log::note("retrain starts");
  endfunction

  function void train_tick();
    if (down_pend) begin
      down_pend = 1'b0;
      lanes_up  = 1'b0;
      ch[0].flush();
      ch[1].flush();
      rt_state = RT_IDLE;
      retrain  = 1'b0;
    end
    if (lanes_cnt > 0) begin
      lanes_cnt--;
      if (lanes_cnt == 0) begin
        lanes_up   = 1'b1;
        lanes_up_t = t;
        for (int x = 0; x < 2; x++) begin
          init_wait[x]   = 1'b1;
          init_wait_t[x] = t;
        end
      end
    end
    case (rt_state)
      RT_DRAIN: begin
        if (rt_cnt > 0) rt_cnt--;
        else begin
          lanes_up = 1'b0;
          ch[0].flush();
          ch[1].flush();
          echo_clear(0);
          echo_clear(1);
          rt_state = RT_DOWN;
          rt_cnt   = train_time;
        end
      end
      RT_DOWN: begin
        if (rt_cnt > 0) rt_cnt--;
        else begin
          lanes_up = 1'b1;
          retrain  = 1'b0;
          rt_state = RT_IDLE;
          rt_end_t = t;
          n_retrains++;
          for (int x = 0; x < 2; x++) begin
            rt_out[x] = m[x].outstanding();
            rt_bodies[x] = sb[x].exp_bodies.size();
            rt_cut[x] = ch[x].n_cut - rt_cut0[x];
            rt_cut_data[x] = ch[x].n_cut_kind[int'(FK_DATA)] - rt_cut_data0[x];
            rt_req[x] = cr[x].req;
            rt_lost[x] = 0;
            m[x].retrain_end(t + 1);
            resync_wait[x] = 1'b1;
            // New flits that hold a SEQ and never reached the wire (the design's next SEQ
            // beyond the model's), apart from those cut on it.
            begin
              int unsigned unseen;
              unseen = seq_diff(d_next[x], m[x].next_new);
              rt_lost[x] = (unseen > rt_cut_data[x]) ? unseen - rt_cut_data[x] : 0;
            end
          end
          link_log::note("retrain ends, lanes up");
        end
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // A flit left end x (first row in cycle e.t)
  // ---------------------------------------------------------------------------------------
  function void on_sent(int x, link_channel::fev_t e);
    flit_t           f;
    fkind_e          k;
    longint unsigned ts;
    string           who;
    fevt_t           ev;
    bit              rep_flit;
    int unsigned     runs0;
    int unsigned     amb0;
    f = e.f;
    k = e.kind;
    ts = e.t;
    who = (x == 0) ? "A" : "B";
    ev = '{default: 0};
    ev.t = t;
    runs0 = m[x].s_runs;
    amb0 = m[x].s_runs_amb;
    // Injected errors: the flit as the sender meant it goes to the sender's checks and model;
    // the channel carries the wire flit to the far end unchanged. CRC: the next data flit
    // with CRC bit 0 (flit bit 2016) inverted. SEQ: the next new data flit with SEQ + 1 and
    // its CRC over that header.
    if (k == FK_DATA && inj_crc_pend[x] > 0 && !link_crc::good(f)) begin
      flit_t fx;
      fx = f;
      fx[2016] = ~fx[2016];
      if (link_crc::good(fx)) begin
        f = fx;
        inj_crc_pend[x]--;
        inj_crc_seen[x]++;
        ev.inj_crc = 1'b1;
        link_log::note($sformatf("%s sends SEQ %0d with the injected CRC error", who, f_seq(f)));
      end
    end
    if (k == FK_DATA && inj_seq_pend[x] > 0 && link_crc::good(
            f
        ) && f_seq(
            f
        ) == seq_add(
            m[x].next_new, 1
        )) begin
      f[5+:10] = 10'(m[x].next_new);
      f = link_crc::seal(f);
      inj_seq_pend[x]--;
      inj_seq_seen[x]++;
      ev.inj_seq = 1'b1;
      link_log::note(
          $sformatf(
          "%s sends SEQ %0d as %0d (injected)", who, m[x].next_new, seq_add(m[x].next_new, 1)));
    end
    if (k == FK_ACK) ack_flits[x].push_back(f_ack(f));
    kinds[x][int'(k)]++;
    if (link_log::verbose > 0 && k != FK_NULL)
      link_log::note($sformatf(
                     "%s sends %s seq %0d ack %0d at %0d", who, kind_name(k), f_seq(f), f_ack(f), ts
                     ));
    if (!link_crc::good(f))
      link_log::fail($sformatf("%s sent a %s flit with a wrong CRC", who, kind_name(k)));
    if (k == FK_BAD)
      link_log::fail($sformatf("%s sent a control flit of kind %0d", who, f_kind(f)));
    if (k == FK_NULL) begin
      if (f != null_f) link_log::fail($sformatf("%s sent a null flit with nonzero fields", who));
      return;
    end
    if (retrain && (ts > rt_start_t + 3))
      link_log::fail(
          $sformatf(
          "%s started a %s flit %0d cycles after i_retrain rose", who, kind_name(k), ts - rt_start_t
          ));
    if (k != FK_DATA) begin
      if (f[14:8] != 0 || f[95:25] != 0)
        link_log::fail($sformatf("%s: %s flit reserved header bits set", who, kind_name(k)));
      if (f[2015:352] != 0)
        link_log::fail($sformatf("%s: %s flit slots 2..14 not zero", who, kind_name(k)));
      if (k != FK_INIT && f[351:224] != 0)
        link_log::fail($sformatf("%s: %s flit init fields not zero", who, kind_name(k)));
    end
    // ACK = L of this end's receiver at send time. A flit whose first row left before a link
    // reset of the end was asked for, or in the two cycles the end still runs after it,
    // carries the L of before it, whose history the reset cleared: the whole flit leaves when
    // the lanes stay up.
    if (!(ts <= last_reset_t[x] + 2) && !link_ref_model::hist_has(
            m[1-x].l_hist, f_ack(f), ts > win ? ts - win : 0, ts
        ))
      link_log::fail($sformatf(
                     "%s: %s flit ACK %0d is not the last accepted SEQ of send time (%0d)",
                     who,
                     kind_name(
                         k
                     ),
                     f_ack(
                         f
                     ),
                     m[1-x].L
                     ));
    // Its counts likewise: the reset cleared the grants' history.
    if (!(ts <= last_reset_t[x] + 2)) cr[x].check_fields(f, k, ts);
    if (f_ack(f) != last_ack_sent[x]) ack_pend_t[x] = ts;
    last_ack_sent[x] = f_ack(f);
    if (resync_wait[x]) begin
      if (k != FK_RESYNC)
        link_log::fail($sformatf(
                       "%s: first flit after the retrain is %s, not CK_RESYNC", who, kind_name(k)));
      resync_wait[x] = 1'b0;
      resync_t[x] = ts;
    end else if (k == FK_RESYNC) begin
      link_log::fail($sformatf("%s sent CK_RESYNC outside a retrain", who));
    end
    rep_flit = (k == FK_DATA) && (f_seq(f) != m[x].next_new);
    case (k)
      FK_DATA: begin
        if (init_t[x] == NEVER || ts < init_t[x])
          link_log::fail($sformatf("%s sent data SEQ %0d before o_init_done", who, f_seq(f)));
        m[x].tx_data(f, ts);
      end
      FK_INIT: begin
        if (f[351:250] != 0) link_log::fail($sformatf("%s: CK_INIT reserved bits set", who));
        if (f_init_cfg(f) != g.cfg_id)
          link_log::fail($sformatf(
                         "%s: CK_INIT CFG_ID %0h, expected %0h", who, f_init_cfg(f), g.cfg_id));
        // SEEN of the link the flit was decided on: one whose first row left before a link
        // reset of this end was asked for, or in the two cycles after, belongs to the link
        // before it (the reset cleared what this end had received).
        if (ts <= last_reset_t[x] + 2) begin
          // link before the reset
        end else if (f_init_seen(f)) begin
          if (init_seen_rcvd_t[x] == NEVER || init_seen_rcvd_t[x] > ts)
            link_log::fail($sformatf(
                           "%s: CK_INIT SEEN = 1 before a current CK_INIT was received", who));
          if (sent1_t[x] == NEVER) sent1_t[x] = ts;
        end else if (init_seen_rcvd_t[x] != NEVER && init_seen_rcvd_t[x] + win < ts) begin
          link_log::fail($sformatf(
                         "%s: CK_INIT SEEN = 0 long after a current CK_INIT was received", who));
        end
        // EPOCH: this end's link resets since its block reset; one decided just before a
        // link reset leaves with the EPOCH before it.
        if (f_init_epoch(f) != ep_exp[x] && !(f_init_epoch(f) == ep_prev[x] && t <= ep_t[x] + 4))
          link_log::fail($sformatf(
                         "%s: CK_INIT EPOCH %0d, expected %0d (link resets since the block reset)",
                         who,
                         f_init_epoch(
                             f
                         ),
                         ep_exp[x]
                         ));
        // ECHO: the EPOCH of a CK_INIT this end received since its last clear.
        if (f_init_echo_valid(f) && !echo_ok(x, f_init_echo(f)))
          link_log::fail(
              $sformatf(
              "%s: CK_INIT ECHO %0d, no CK_INIT with that EPOCH received", who, f_init_echo(f)));
        if (!f_init_echo_valid(f) && f_init_echo(f) != 0)
          link_log::fail($sformatf("%s: CK_INIT ECHO set with ECHO_VALID = 0", who));
        epoch[x] = f_init_epoch(f);
      end
      default: ;
    endcase
    // Events of this flit, one cycle from now.
    ev.data = (k == FK_DATA);
    ev.ctrl = (k != FK_DATA);
    ev.nack = (k == FK_NACK);
    ev.ack = (k == FK_ACK);
    ev.gbn = (m[x].s_runs != runs0);
    ev.gbn_amb = (m[x].s_runs_amb != amb0);
    ev.replay = rep_flit;
    evt_exp[x].push_back(ev);
  endfunction

  // ---------------------------------------------------------------------------------------
  // A flit reached end y (last row in cycle e.t); it was sent by end 1-y.
  // ---------------------------------------------------------------------------------------
  function void on_dlvr(int y, link_channel::fev_t e);
    bit          good;
    fkind_e      k;
    int unsigned n_acc0;
    if (rst_cnt[y] > 0) return;
    n_acc0 = sb[1-y].n_accepted;
    good   = m[1-y].rx_flit(e.f, e.t, out[y].init_done);
    if (ct[y]) ctm[y].decided(e.t, sb[1-y].n_accepted != n_acc0);
    if (link_log::verbose > 0)
      link_log::note($sformatf(
                     "%s gets %s seq %0d ack %0d good %0d L %0d seen %0d",
                     y ? "B" : "A",
                     kind_name(
                         link_channel::classify(e.f)
                     ),
                     f_seq(
                         e.f
                     ),
                     f_ack(
                         e.f
                     ),
                     link_crc::good(
                         e.f
                     ),
                     m[1-y].L,
                     f_init_seen(
                         e.f
                     )
                     ));
    if (!good) return;
    k = link_channel::classify(e.f);
    if (k == FK_NACK && !out[y].init_done) begin
      nack_pend[y].push_back(e.t + 2);
      m[y].ack_in(f_ack(e.f), 1'b0, e.t);
    end else begin
      m[y].ack_in(f_ack(e.f), k == FK_NACK, e.t);
    end
    if (k == FK_INIT) begin
      bit    cur;
      bit    far;  // tells of a far-end link reset once initialized
      echo_t er;
      // Current: SEEN = 0, or an echo of this end's EPOCH (protocol page).
      cur = !f_init_seen(e.f) || (f_init_echo_valid(e.f) && (f_init_echo(e.f) == ep_exp[y]));
      er.epoch = f_init_epoch(e.f);
      er.t = e.t;
      echo_rx[y].push_back(er);
      if (cur && init_seen_rcvd_t[y] == NEVER) init_seen_rcvd_t[y] = e.t;
      if (cur && f_init_seen(e.f) && seen1_rcvd_t[y] == NEVER) begin
        seen1_rcvd_t[y] = e.t;
        far_ep[y] = f_init_epoch(e.f);
      end
      far = !f_init_seen(e.f) || (f_init_epoch(e.f) != far_ep[y]);
      if (far && out[y].init_done && !far_hold[y] && !far_pend[y]) begin
        far_pend[y]   = 1'b1;
        far_pend_t[y] = e.t;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Outputs of end y's gys_rx_check and end x's gys_replay
  // ---------------------------------------------------------------------------------------
  function void check_rx(int y);
    end_out_t      o;
    link_ref_model r;
    int unsigned   bound;
    o = out[y];
    r = m[1-y];
    bound = 3 * g.rows + 24;
    r.rx_init_tick(t, o.init_done);
    while (nack_pend[y].size() > 0 && nack_pend[y][0] <= t) begin
      if (o.init_done) begin
        m[y].s_nack_rcvd++;
        m[y].nack_t.push_back(t);
      end
      void'(nack_pend[y].pop_front());
    end
    if (ct[y])
      ctm[y].row(t, in[y].rx_row_valid, in[y].rx_row_data, in[y].rx_row_first, in[y].lanes_up, r.L);
    l2c[y].tick(t, o.slot_valid, o.slot_ctl, o.slot_tag);
    if (o.slot_valid) begin
      if (ct[y]) ctm[y].entry(t, o.slot_tag, o.slot_data, o.slot_ctl);
      else sb[1-y].check_entry(o.slot_tag, o.slot_data, in[y].slot_ready, t);
      if (!in[y].slot_ready) ovf_exp[y]++;
    end
    if (ct[y]) ctm[y].tick(t);
    if (o.local_acc) begin
      link_ref_model::acc_t a;
      if (r.exp_acc.size() == 0)
        link_log::fail($sformatf("end %0d: o_local_acc with no flit to accept", y));
      a = r.exp_acc.pop_front();
      if (o.local_ack != a.seq)
        link_log::fail($sformatf("end %0d: o_local_ack %0d, accepted SEQ %0d", y, o.local_ack, a.seq
                       ));
      c[y].local_acc++;
    end
    if (o.rx_ack_valid && !rx_ackv_off[y]) begin
      link_ref_model::ackv_t a;
      // Flits that may be left out (never CK_INIT) are passed over when the pulse is of a
      // CK_INIT (o_rx_init_valid with it) or carries other values.
      while (r.exp_ackv.size() > 0 && r.exp_ackv[0].opt &&
             (o.rx_init_valid || r.exp_ackv[0].ack != o.rx_ack || r.exp_ackv[0].nack != o.rx_nack))
      void'(r.exp_ackv.pop_front());
      if (r.exp_ackv.size() == 0)
        link_log::fail($sformatf("end %0d: o_rx_ack_valid with no good flit received", y));
      a = r.exp_ackv.pop_front();
      if (a.ack != o.rx_ack || a.nack != o.rx_nack)
        link_log::fail($sformatf(
                       "end %0d: o_rx_ack %0d nack %0d, flit carried %0d nack %0d",
                       y,
                       o.rx_ack,
                       o.rx_nack,
                       a.ack,
                       a.nack
                       ));
    end
    if (o.rx_ack_valid) c[y].rx_ackv++;
    if (o.rx_init_valid) begin
      link_ref_model::init_t a;
      if (r.exp_init.size() == 0)
        link_log::fail($sformatf("end %0d: o_rx_init_valid with no CK_INIT received", y));
      a = r.exp_init.pop_front();
      if (link_log::verbose > 0)
        link_log::note(
            $sformatf(
            "end %0d o_rx_init %h (model %h from %0d)", y, o.rx_init[25:0], a.fields[25:0], a.t));
      if (o.rx_init[25:0] != a.fields[25:0])
        link_log::fail(
            $sformatf(
            "end %0d: o_rx_init %h, CK_INIT carried %h", y, o.rx_init[25:0], a.fields[25:0]));
      c[y].rx_init++;
    end
    if (o.rx_other_valid) c[y].rx_other++;
    if (o.nack_req) begin
      c[y].nack_req++;
      if (c[y].nack_req > r.r_episode)
        link_log::fail(
            $sformatf(
            "end %0d: o_nack_req %0d times, %0d error episodes", y, c[y].nack_req, r.r_episode));
    end
    c[y].rx_data += o.evt_rx_data;
    c[y].rx_ctrl += o.evt_rx_ctrl;
    c[y].crc += o.evt_crc_err;
    c[y].gap += o.evt_seq_gap;
    c[y].dup += o.evt_dup;
    c[y].episode += o.evt_episode;
    c[y].bad_ctrl += o.evt_bad_ctrl;
    c[y].bad_slot += o.evt_bad_slot;
    c[y].ovf += o.evt_slot_overflow;
    // Bad slot codes only where the model has one (TYPE 15 in FEC mode).
    if (o.evt_bad_slot && c[y].bad_slot > r.r_bad_slot)
      link_log::fail($sformatf("end %0d: bad slot code event", y));
    // Liveness of the receive outputs
    if (r.exp_acc.size() > 0 && t > r.exp_acc[0].t + bound)
      link_log::fail(
          $sformatf("end %0d: SEQ %0d accepted by the model, no o_local_acc", y, r.exp_acc[0].seq));
    while (r.exp_ackv.size() > 0 && r.exp_ackv[0].opt && t > r.exp_ackv[0].t + bound)
    void'(r.exp_ackv.pop_front());
    if (r.exp_ackv.size() > 0 && t > r.exp_ackv[0].t + bound) begin
      if (rx_ackv_off[y]) r.exp_ackv.delete();
      else
        link_log::fail(
            $sformatf(
            "end %0d: good flit with ACK %0d received, no o_rx_ack_valid", y, r.exp_ackv[0].ack));
    end
    if (r.exp_init.size() > 0 && t > r.exp_init[0].t + bound)
      link_log::fail($sformatf("end %0d: CK_INIT received, no o_rx_init_valid", y));
    sb[1-y].check_live(t);
    r.prune(t);
  endfunction

  function bit idle(int x);
    return gen[x].idle() && (sb[x].exp_bodies.size() == 0) && !m[x].in_run && !m[x].pend_nack &&
        !m[x].pend_timer && !m[x].pend_resync;
  endfunction

  function bit run_en(int x);
    return lanes_up && !retrain && (init_t[x] != NEVER) && (rst_cnt[x] == 0) && in[x].rst_n;
  endfunction

  // The flit events of end x in this cycle against the flits the channel took whole in the
  // cycle before (their last row): each such flit gives its events, no other does.
  function void match_evt(int x);
    end_out_t o;
    fevt_t    e;
    bit       have;
    string    who;
    o    = out[x];
    who  = (x == 0) ? "A" : "B";
    e    = '{default: 0};
    have = 1'b0;
    if (evt_exp[x].size() > 0 && evt_exp[x][0].t < t) begin
      e = evt_exp[x].pop_front();
      have = 1'b1;
      if (e.t + 1 != t)
        link_log::fail($sformatf("%s: flit whole on the lanes at %0d gave no event", who, e.t));
    end
    if (o.evt_tx_data != e.data || o.evt_tx_ctrl != e.ctrl || o.evt_nack_sent != e.nack ||
        o.evt_ack_sent != e.ack || o.evt_replay_flit != e.replay ||
        o.evt_inj[0] != e.inj_crc || o.evt_inj[1] != e.inj_seq ||
        (o.evt_replay != e.gbn && !(o.evt_replay && e.gbn_amb)))
      link_log::fail($sformatf(
                     {
                       "%s: flit events data %0d ctrl %0d nack %0d ack %0d replay_flit %0d",
                       " replay %0d inj %0d%0d; the lanes carried %s (data %0d ctrl %0d",
                       " nack %0d ack %0d replayed %0d replay start %0d/%0d inj %0d%0d)"
                     },
                     who,
                     o.evt_tx_data,
                     o.evt_tx_ctrl,
                     o.evt_nack_sent,
                     o.evt_ack_sent,
                     o.evt_replay_flit,
                     o.evt_replay,
                     o.evt_inj[0],
                     o.evt_inj[1],
                     have ? "a flit" : "no flit",
                     e.data,
                     e.ctrl,
                     e.nack,
                     e.ack,
                     e.replay,
                     e.gbn,
                     e.gbn_amb,
                     e.inj_crc,
                     e.inj_seq
                     ));
  endfunction

  function void check_tx(int x);
    end_out_t o;
    string    who;
    bit       chk;
    o   = out[x];
    who = (x == 0) ? "A" : "B";
    match_evt(x);
    // The design's next SEQ: its A (the forward ACKs it takes) and its outstanding flits.
    d_next[x] = seq_add(d_ack[x], o.outstanding + 1);
    if (o.rx_ack_valid && (seq_diff(
            o.rx_ack, d_ack[x]
        ) >= 1) && (seq_diff(
            o.rx_ack, d_ack[x]
        ) <= o.outstanding))
      d_ack[x] = o.rx_ack;
    c[x].tx_data += o.evt_tx_data;
    c[x].tx_ctrl += o.evt_tx_ctrl;
    if (link_log::verbose > 1 && (o.evt_replay || o.evt_replay_flit))
      link_log::note($sformatf("%s: replay event %0d flit %0d", who, o.evt_replay, o.evt_replay_flit
                     ));
    c[x].replay += o.evt_replay;
    c[x].replay_flit += o.evt_replay_flit;
    c[x].nack_sent += o.evt_nack_sent;
    c[x].nack_rcvd += o.evt_nack_rcvd;
    c[x].ack_sent += o.evt_ack_sent;
    c[x].inj_crc += o.evt_inj[0];
    c[x].inj_seq += o.evt_inj[1];
    c[x].inj_ack_drop += o.evt_inj[2];
    c[x].inj_nack_drop += o.evt_inj[3];
    if (o.rtt_valid) begin
      c[x].rtt_n++;
      if (o.rtt > c[x].rtt_max) c[x].rtt_max = o.rtt;
    end
    if (o.outstanding > g.depth)
      link_log::fail($sformatf("%s: o_outstanding %0d above the depth", who, o.outstanding));
    chk = run_en(x) && (t > rt_end_t + m[x].lag);
    if (o.evt_timer_expiry) begin
      c[x].timer++;
      m[x].timer_expiry(t, chk);
    end
    // CK_RESYNC at the first framer boundary after the retrain, within the replay bound.
    if (resync_wait[x] && lanes_up && !retrain && (t > rt_end_t + m[x].rep_bound))
      link_log::fail($sformatf("%s: no CK_RESYNC %0d cycles after the retrain", who, t - rt_end_t));
    if (o.retrain_req) begin
      c[x].retrain_req++;
      m[x].retrain_req(t);
      link_log::note($sformatf("%s requests a retrain", who));
      if (auto_retrain) start_retrain();
    end
    m[x].tick(t, run_en(x) && (t > rt_end_t + 4));
    // Link-init handshake
    if (o.init_done && !init_prev[x]) begin
      init_t[x] = t;
      init_check_pend[x] = 1'b1;
      init_wait[x] = 1'b0;
      if (seen1_rcvd_t[x] == NEVER || seen1_rcvd_t[x] > t)
        link_log::fail($sformatf("%s: o_init_done before a CK_INIT with SEEN = 1 was received", who
                       ));
      link_log::note($sformatf("%s initialized", who));
    end
    if (!o.init_done && init_prev[x])
      link_log::fail($sformatf("%s: o_init_done fell without a link reset", who));
    init_prev[x] = o.init_done;
    if (init_check_pend[x]) begin
      if (sent1_t[x] != NEVER) begin
        if (sent1_t[x] > init_t[x] + 1)
          link_log::fail($sformatf("%s: o_init_done before it sent a CK_INIT with SEEN = 1", who));
        init_check_pend[x] = 1'b0;
      end else if (t > init_t[x] + 2 * g.rows * ch[x].pace + 8) begin
        link_log::fail($sformatf("%s: o_init_done, but no CK_INIT with SEEN = 1 sent", who));
      end
    end
    if (init_wait[x] && lanes_up && t > init_wait_t[x] + init_bound)
      link_log::fail($sformatf("%s: not initialized %0d cycles after lanes up", who, init_bound));
    // Credit pulses of this cycle, before a link reset of this end below clears the request.
    cr[x].tick(t, o.credit_flit_sent, o.credit_sent_cum, out[1-x].fe_credit, idle(x), run_en(x
               ) && (init_t[1-x] != NEVER), (rst_cnt[1-x] == 0) && in[1-x].rst_n);
    // Far-end reset
    if (o.far_reset) begin
      c[x].far_reset++;
      if (!far_pend[x] && !far_hold[x])
        link_log::fail($sformatf("%s: o_far_reset without a CK_INIT SEEN = 0 after init", who));
      far_pend[x] = 1'b0;
      link_log::note($sformatf("%s reports a far-end reset", who));
      if (auto_far_reset && !far_hold[x]) begin
        far_hold[x] = 1'b1;
        link_reset(2'(1 << x), 1'b0, 0);
        far_hold[x] = 1'b1;
      end
    end
    if (far_pend[x] && t > far_pend_t[x] + 3 * g.rows + 24)
      link_log::fail($sformatf("%s: CK_INIT SEEN = 0 after init, no o_far_reset", who));
    // Standalone ACK when idle
    if (!idle(x) || !run_en(x) || last_ack_sent[x] == m[1-x].L) ack_pend_t[x] = t;
    else if (t > ack_pend_t[x] + ack_coal_timer + 4 * g.rows * ch[x].pace + 60)
      link_log::fail($sformatf("%s: ACK %0d pending, no standalone ACK flit", who, m[1-x].L));
  endfunction

  // ---------------------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------------------
  function void tick(end_out_t oa, end_out_t ob);
    t = link_log::cyc;
    out[0] = oa;
    out[1] = ob;
    // Generators: transfers of the cycle that ended
    for (int x = 0; x < 2; x++) begin
      if (in[x].rst_n && rst_cnt[x] == 0) gen[x].tick(out[x].body_ready);
      while (gen[x].done_q.size() > 0) sb[x].push_body(gen[x].done_q.pop_front());
    end
    // Channels. The train stand-in below takes the lanes down at the end of a retrain's drain:
    // the rows put out now reach the receivers with the lanes down.
    for (int d = 0; d < 2; d++) begin
      ch[d].lanes_up = lanes_up;
      ch[d].lanes_up_next = !((rt_state == RT_DRAIN) && (rt_cnt == 0)) && !down_pend;
      ch[d].src_reset = !in[d].rst_n;
      ch[d].dst_reset = (rst_cnt[1-d] > 0);
      ch[d].tick(t, out[d].row_valid && in[d].rst_n, out[d].row_data, out[d].row_first);
    end
    for (int d = 0; d < 2; d++)
    while (ch[d].sent_q.size() > 0) on_sent(d, ch[d].sent_q.pop_front());
    for (int d = 0; d < 2; d++)
    if (!fec[d].en) while (ch[d].dlvr_q.size() > 0) on_dlvr(1 - d, ch[d].dlvr_q.pop_front());
    // Design outputs
    for (int x = 0; x < 2; x++) begin
      if (!in[x].rst_n || rst_cnt[x] > 0) begin
        // Events of flits whole on the lanes just before the reset are lost with it.
        init_prev[x] = 1'b0;
        l2c[x].reset(t);
        drop_evt(x);
        continue;
      end
      check_rx(x);
      check_tx(x);
    end
    train_tick();
    // FEC decoder stand-ins: with the lanes and resets of the next cycle known
    for (int d = 0; d < 2; d++) begin
      fec[d].tick(t, ch[d], lanes_up, rst_cnt[1-d] > 0);
      while (fec[d].dlvr_q.size() > 0) on_dlvr(1 - d, fec[d].dlvr_q.pop_front());
    end
    // Inputs of the next cycle
    for (int x = 0; x < 2; x++) begin
      if (rst_cnt[x] > 0) begin
        rst_cnt[x]--;
        in[x].rst_n = 1'b0;
        if (rst_cnt[x] == 0) far_hold[x] = 1'b0;
      end else in[x].rst_n = 1'b1;
      in[x].blk_rst_n = (blk_cnt[x] == 0);
      if (blk_cnt[x] > 0) blk_cnt[x]--;
      in[x].body_valid = gen[x].drv_valid && (rst_cnt[x] == 0);
      in[x].body_data = gen[x].drv_data;
      in[x].body_last = gen[x].drv_last;
      in[x].credit_cum = cr[x].cum();
      in[x].credit_flit_req = cr[x].req;
      in[x].lanes_up = lanes_up;
      in[x].retrain = retrain;
      in[x].row_ready = ch[x].drv_ready;
      in[x].rx_row_valid = fec[1-x].out_valid;
      in[x].rx_row_data = fec[1-x].out_data;
      in[x].rx_row_first = fec[1-x].out_first;
      fin[x] = fec[1-x].vrd;
      in[x].slot_ready = slot_ready[x];
      in[x].rx_mode = ct[x];
      in[x].replay_timer = 16'(replay_timer);
      in[x].replay_limit = 4'(replay_limit);
      in[x].ack_coal_count = 6'(ack_coal_count);
      in[x].ack_coal_timer = 16'(ack_coal_timer);
    end
  endfunction

  // Nothing left in flight, everything delivered and acknowledged, credits settled.
  function bit quiet();
    for (int x = 0; x < 2; x++) begin
      if (!gen[x].idle() || sb[x].exp_bodies.size() != 0 || sb[x].exp_entries.size() != 0)
        return 1'b0;
      if (m[x].outstanding() != 0 || out[x].outstanding != 0) return 1'b0;
      if (m[x].in_run || m[x].pend_nack || m[x].pend_timer || m[x].pend_resync) return 1'b0;
      if (!cr[x].settled(out[1-x].fe_credit) && !cr[x].fe_suspend) return 1'b0;
      if (rst_cnt[x] != 0 || init_t[x] == NEVER) return 1'b0;
    end
    return lanes_up && !retrain;
  endfunction

  function void check_counts(string ph);
    for (int y = 0; y < 2; y++) begin
      link_ref_model r;
      string who;
      r   = m[1-y];
      who = (y == 0) ? "A" : "B";
      expect_unc({who, " CRC errors"}, c[y].crc, r.r_crc, r.r_unc);
      expect_unc({who, " duplicates"}, c[y].dup, r.r_dup, r.r_unc);
      expect_unc({who, " sequence gaps"}, c[y].gap, r.r_gap, r.r_unc);
      expect_unc({who, " error episodes"}, c[y].episode, r.r_episode, r.r_unc);
      expect_unc({who, " NACK requests"}, c[y].nack_req, r.r_episode, r.r_unc);
      expect_unc({who, " bad control flits"}, c[y].bad_ctrl, r.r_bad, r.r_unc);
      expect_unc({who, " bad slot codes"}, c[y].bad_slot, r.r_bad_slot, r.r_unc);
      expect_eq({who, " slot overflows"}, c[y].ovf, ovf_exp[y]);
      expect_eq({who, " accepted flits"}, c[y].local_acc + r.exp_acc.size(), r.r_acc);
      expect_eq({who, " CK_INIT received"}, c[y].rx_init + r.exp_init.size(), r.r_init);
      if (c[y].rx_other > r.r_other + 2 || c[y].rx_other + r.r_preinit + 2 < r.r_other)
        link_log::fail($sformatf(
                       "%s o_rx_other_valid %0d, model %0d (%0d before init)",
                       who,
                       c[y].rx_other,
                       r.r_other,
                       r.r_preinit
                       ));
      expect_unc({who, " NACK flits received"}, c[y].nack_rcvd, m[y].s_nack_rcvd, m[y].s_nack_unc);
      // The flit events are matched flit by flit (match_evt); here their totals against the
      // model's view of the wire, but for the flits whole on the lanes just before a link
      // reset of the end, whose events it loses (one per reset at most).
      expect_eq({who, " data flits sent"}, c[y].tx_data + lost_data[y],
                m[y].s_new + m[y].s_replayed);
      expect_eq({who, " replayed flits"}, c[y].replay_flit + lost_replay[y], m[y].s_replayed);
      if (c[y].replay + lost_gbn[y] < m[y].s_runs ||
          c[y].replay + lost_gbn[y] > m[y].s_runs + m[y].s_runs_amb)
        link_log::fail($sformatf(
                       "%s replays: design %0d, model %0d (%0d ambiguous)",
                       who,
                       c[y].replay,
                       m[y].s_runs,
                       m[y].s_runs_amb
                       ));
      expect_eq({who, " NACK flits sent"}, c[y].nack_sent + lost_nack[y], kinds[y][int'(FK_NACK)]);
      // Every non-null control flit carries all counts and is reported; reports of flits cut
      // before the wire are the only ones without a flit, apart from those whose flits are
      // still on their way to the wire.
      begin
        longint unsigned n_ctrl;
        n_ctrl = kinds[y][int'(FK_CREDIT)] + kinds[y][int'(FK_ACK)] + kinds[y][int'(FK_NACK)] +
            kinds[y][int'(FK_INIT)] + kinds[y][int'(FK_RESYNC)];
        if (cr[y].n_pulses + cr[y].n_rpt_carry < n_ctrl ||
            cr[y].n_pulses > n_ctrl + ch[y].n_cut + 2 * n_flush[y] + cr[y].rpt_q.size() ||
            cr[y].n_rpt_skip > ch[y].n_cut + 2 * n_flush[y])
          link_log::fail($sformatf(
                         "%s o_credit_flit_sent %0d times (%0d unmatched), %0d control flits",
                         who,
                         cr[y].n_pulses,
                         cr[y].n_rpt_skip,
                         n_ctrl
                         ));
      end
    end
  endfunction

  // Equal, but for up to unc events lost by the design in a reset right after them.
  function void expect_unc(string what, int unsigned got, int unsigned exp, int unsigned unc);
    if (got > exp || got + unc < exp)
      link_log::fail($sformatf("%s: design %0d, model %0d (%0d uncertain)", what, got, exp, unc));
  endfunction

  function void expect_eq(string what, int unsigned got, int unsigned exp);
    if (got != exp) link_log::fail($sformatf("%s: design %0d, model %0d", what, got, exp));
  endfunction

  function void report(string ph);
    for (int x = 0; x < 2; x++) begin
      string who;
      who = (x == 0) ? "A" : "B";
      $write("  %s: new %0d replayed %0d runs %0d (nack %0d timer %0d resync %0d) timer %0d", who,
             m[x].s_new, m[x].s_replayed, m[x].s_runs, m[x].s_runs_nack, m[x].s_runs_timer,
             m[x].s_runs_resync, c[x].timer);
      $display(" nack_rcvd %0d retrain_req %0d", c[x].nack_rcvd, c[x].retrain_req);
      $display("  %s rx: acc %0d crc %0d gap %0d dup %0d episodes %0d bad %0d ovf %0d entries %0d",
               who, m[1-x].r_acc, m[1-x].r_crc, m[1-x].r_gap, m[1-x].r_dup, m[1-x].r_episode,
               m[1-x].r_bad, c[x].ovf, sb[1-x].n_entries);
      $write("  %s sent: data %0d ack %0d nack %0d credit %0d init %0d resync %0d null %0d;", who,
             kinds[x][FK_DATA], kinds[x][FK_ACK], kinds[x][FK_NACK], kinds[x][FK_CREDIT],
             kinds[x][FK_INIT], kinds[x][FK_RESYNC], kinds[x][FK_NULL]);
      $display(" evt ack_sent %0d tx_ctrl %0d", c[x].ack_sent, c[x].tx_ctrl);
    end
  endfunction

endclass
