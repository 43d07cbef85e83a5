// c2c_ct_check: the abort check of the cut-through receive mode (Cut-through receive with late
// poison). The egress monitors report each abort beat (TLAST, TUSER, TKEEP zero) with the beats
// of the message that had transferred before it; the aborted message is dropped from the
// received record (the model keeps it expected: it must come again whole and in order). An
// abort is allowed only in a direction whose receiving end runs in cut-through, only after a
// beat of the message has transferred, and only if a flit holding part of the message failed
// after its egress began. That is decided from the bench's own record, never from the design:
// the lane model's flits by number, the flits each message of a VC spans (from the slot codes
// entering the channel), the receiver view's verdict of every copy (CRC error placed by the
// channel, sequence gap, duplicate), and the times of the faults the lane model cannot place
// in a flit (random and one-shot word flips, data-block flips, dead lanes, trainings), which
// allow an abort on any VC of either direction while they last (a retrain cuts the open flits
// of both directions).
// Each abort is counted per direction and VC (the model's count for the counter check of the
// RXB_ABORT events) and sampled in the abort covergroup.
class c2c_ct_check;
  localparam int unsigned MAX_VCS = gys_cfg_pkg::MAX_VCS;
  localparam real LANE_PERIOD_PS = 2560.0;
  localparam int unsigned WORD_W = 66;
  // Lane cycles from a failed copy's first block entering the channel to the last moment its
  // rollback can meet a message that has not begun egress: the rest of the flit at the
  // narrowest width (32 lane cycles), the channel's delay, and the receive path up to the
  // buffer's rollback (front end, receive check, crossing, rollback: under 40 lane cycles at
  // the stage budgets), with the same again as margin.
  localparam int unsigned FLIT_MAX_LANE = 32;
  localparam int unsigned RX_PATH_LANE = 80;
  localparam int unsigned UNTRACKED_MERGE = 4;  // lane cycles: fault times merged into spans
  localparam int CT_V_DUP = 3;  // c2c_lane_if's verdict code of a duplicate
  localparam int LOOK_AHEAD = 8;  // expected messages of a VC an abort's data is matched against

  virtual c2c_lane_if lane[2];
  c2c_ref_model model;
  c2c_coverage cov;
  int unsigned num_vcs;
  int unsigned row_bytes;
  bit ct_rx[2];  // direction d is received in cut-through (by end 1-d)
  longint unsigned aborts[2][MAX_VCS];
  longint unsigned aborts_head[2];  // of them, of a message the model expects on the VC
  longint unsigned aborts_other[2];  // of a copy or a mis-tagged run (its data not the head's)
  longint unsigned aborts_untracked[2];  // allowed by a fault the lane model cannot place
  longint unsigned aborts_stalled[2];  // with TREADY low while TVALID was high in the message
  // Aborts of the message that straddles into each placed flit (c2c_lane_if ct_placed_*);
  // deliveries of such a message (its good TLAST beat), and of them those whose first beat was
  // presented before the placed flit's first resend entered the channel: its egress had begun
  // and it waited for the replay to complete.
  longint unsigned straddle_aborted[2];
  longint unsigned straddle_done[2];
  longint unsigned straddle_waited[2];
  // Aborts of the message that straddles out of each placed flit (c2c_lane_if ct_placed_out_*),
  // and of them those at a middle beat with no backpressure; aborts of an expected message at a
  // middle beat with no backpressure (any message)
  longint unsigned out_aborted[2];
  longint unsigned out_mid_free[2];
  longint unsigned aborts_mid_free[2];
  // Spans of faults the lane model cannot place in a flit, per direction
  realtime unt_t0[2][$];
  realtime unt_t1[2][$];
  longint unsigned unt_base[2];
  longint unsigned hits_base[2];
  longint unsigned train_base[2];

  function new(int unsigned num_vcs, int unsigned row_bytes, c2c_ref_model model,
               virtual c2c_lane_if lane_ab, virtual c2c_lane_if lane_ba);
    this.num_vcs = num_vcs;
    this.row_bytes = row_bytes;
    this.model = model;
    lane[0] = lane_ab;
    lane[1] = lane_ba;
    ct_rx[0] = 0;
    ct_rx[1] = 0;
    clear();
  endfunction

  // A block reset of both ends: the lane models' records and the counts start again.
  function void clear();
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < MAX_VCS; v++) aborts[d][v] = 0;
      aborts_head[d] = 0;
      aborts_other[d] = 0;
      aborts_untracked[d] = 0;
      aborts_stalled[d] = 0;
      straddle_aborted[d] = 0;
      straddle_done[d] = 0;
      straddle_waited[d] = 0;
      out_aborted[d] = 0;
      out_mid_free[d] = 0;
      aborts_mid_free[d] = 0;
      unt_t0[d].delete();
      unt_t1[d].delete();
      lane[d].ct_clear_req = 1'b1;
      unt_base[d] = lane[d].faults_untracked;
      hits_base[d] = lane[d].data_block_hits;
      train_base[d] = lane[d].trainings_seen;
    end
  endfunction

  function longint unsigned total(int unsigned d);
    longint unsigned n;
    n = 0;
    for (int v = 0; v < int'(num_vcs); v++) n += aborts[d][v];
    return n;
  endfunction

  // Once per lane cycle: the times of the faults the lane model cannot place in a flit.
  task automatic watch(virtual c2c_probe_if clk);
    forever begin
      @(posedge clk.clk_lane);
      for (int d = 0; d < 2; d++) begin
        bit f;
        f = (lane[d].faults_untracked != unt_base[d]) || (lane[d].data_block_hits != hits_base[d])
            || (lane[d].trainings_seen != train_base[d]);
        unt_base[d] = lane[d].faults_untracked;
        hits_base[d] = lane[d].data_block_hits;
        train_base[d] = lane[d].trainings_seen;
        if (!f) continue;
        if ((unt_t1[d].size() != 0) &&
            ($realtime - unt_t1[d][$] <= UNTRACKED_MERGE * LANE_PERIOD_PS)) begin
          unt_t1[d][$] = $realtime;
        end else begin
          unt_t0[d].push_back($realtime);
          unt_t1[d].push_back($realtime);
        end
      end
    end
  endtask

  // The window before a first beat in which a failed copy can still abort the message.
  function realtime lead(int unsigned d);
    int unsigned chan;
    chan = 0;
    for (int p = 0; p < int'(gys_pkg::MAX_PHY); p++) begin
      int unsigned k;
      k = (lane[d].skew_bits[p] + WORD_W * lane[d].delay_words + WORD_W - 1) / WORD_W;
      if (k > chan) chan = k;
    end
    return real'(FLIT_MAX_LANE + chan + 1 + RX_PATH_LANE) * LANE_PERIOD_PS;
  endfunction

  // A fault the lane model cannot place in a flit between t0 and t1, in either direction: a
  // fault that retrains the link (a dying lane, a lost alignment) takes the lanes of both
  // directions down, and a flit cut short by the lanes going down gets the verdict 0
  // (cut-through page, slot stream), so the open flit of the direction without the fault may
  // roll back as well.
  function bit untracked_in(realtime t0, realtime t1);
    for (int k = 0; k < 2; k++) begin
      foreach (unt_t0[k][i]) begin
        if ((unt_t1[k][i] >= t0) && (unt_t0[k][i] <= t1)) return 1;
      end
    end
    return 0;
  endfunction

  // A failed copy in direction d between t0 and t1: of a flit numbered f0 to f1 of kind CRC
  // error or sequence gap (f0 < 0: any flit, any kind).
  function bit failed_in(int unsigned d, int f0, int f1, realtime t0, realtime t1);
    foreach (lane[d].ct_bad_ord[i]) begin
      if ((lane[d].ct_bad_t[i] < t0) || (lane[d].ct_bad_t[i] > t1)) continue;
      if (f0 < 0) return 1;
      if (lane[d].ct_bad_kind[i] == CT_V_DUP) continue;
      if ((int'(lane[d].ct_bad_ord[i]) >= f0) && (int'(lane[d].ct_bad_ord[i]) <= f1)) return 1;
    end
    return 0;
  endfunction

  // A duplicate copy in direction d between t0 and t1 with slots of VC v (its tentative slots
  // make a copy of messages already taken, whose first bytes may be the expected message's).
  function bit dup_in(int unsigned d, int unsigned v, realtime t0, realtime t1);
    foreach (lane[d].ct_bad_ord[i]) begin
      if ((lane[d].ct_bad_t[i] < t0) || (lane[d].ct_bad_t[i] > t1)) continue;
      if ((lane[d].ct_bad_kind[i] == CT_V_DUP) && lane[d].ct_bad_vcs[i][v]) return 1;
    end
    return 0;
  endfunction

  // An abort beat on VC v of direction d, after the beats (data) that transferred of the
  // message since t_first (its first beat presented: a beat presented when the rollback comes
  // transfers before the abort beat, however long TREADY stays low); stalled: TREADY was low
  // while TVALID was high during the message.
  function void aborted(int unsigned d, int unsigned v, byte unsigned data[$], int unsigned beats,
                        bit stalled, realtime t_first);
    c2c_msg m;
    bit head;
    realtime t0;
    string what;
    int pos;
    int span;
    int k;
    bit out;
    if (!ct_rx[d]) begin
      $fatal(1, "dir %0d vc %0d: abort beat, but the receiving end runs in store-and-forward", d,
             v);
    end
    if (beats == 0) begin
      $fatal(1, "dir %0d vc %0d: abort beat of a message that had not begun egress", d, v);
    end
    if (model.expected[d][v].size() == 0) begin
      $fatal(1, "dir %0d vc %0d: abort beat after %0d beats, no message expected on the VC", d, v,
             beats);
    end
    // The message whose first bytes the beats so far are: the head of the VC, or one of the
    // next few (the head rolled back before its egress began, a later message's slots taken
    // from a flit after the failed one)
    head = 0;
    k = 0;
    for (int j = 0; (j < model.expected[d][v].size()) && (j < LOOK_AHEAD) && !head; j++) begin
      m = model.expected[d][v][j];
      k = j;
      head = (data.size() < m.nbytes);
      for (int i = 0; (i < data.size()) && head; i++) if (data[i] != m.data[i]) head = 0;
    end
    if (!head) m = model.expected[d][v][0];
    t0   = t_first - lead(d);
    what = "";
    span = 0;
    out  = 0;
    if (head) begin
      int unsigned n;
      int f0;
      int f1;
      n = int'(model.delivered[d][v]) + k;
      if (n >= lane[d].ct_msg_f0[v].size()) begin
        $fatal(1, "dir %0d vc %0d: abort of message %0d of the VC (%s), whose slots %s", d, v, n,
               m.sprint(), "the lane model never saw enter the channel");
      end
      f0   = int'(lane[d].ct_msg_f0[v][n]);
      f1   = int'(lane[d].ct_msg_f1[v][n]);
      span = f1 - f0 + 1;
      if (failed_in(d, f0, f1, t0, $realtime)) what = "failed flit";
      else if (dup_in(d, v, t0, $realtime)) what = "duplicate";
      else if (untracked_in(t0, $realtime)) what = "untracked";
      if (what == "") begin
        $fatal(1, "dir %0d vc %0d: %s aborted after %0d beats (first at %0t): %s %0d to %0d %s", d,
               v, m.sprint(), beats, t_first, "no failed copy of its flits", f0, f1,
               "and no other fault since shortly before its egress began");
      end
      for (int i = 0; i < lane[d].ct_placed_ord.size(); i++) begin
        if ((lane[d].ct_placed_vc[i] == int'(v)) && (lane[d].ct_placed_msg[i] == int'(n))) begin
          straddle_aborted[d]++;
          $display("[%0t] dir %0d vc %0d: message %0d, %0d slots before placed flit %0d: %s",
                   $time, d, v, n, lane[d].ct_placed_lead[i], lane[d].ct_placed_ord[i], "aborted");
          break;
        end
      end
      for (int i = 0; i < lane[d].ct_placed_ord.size(); i++) begin
        if ((lane[d].ct_placed_out_vc[i] == int'(v)) && (lane[d].ct_placed_out_msg[i] == int'(n)))
        begin
          out = 1;
          out_aborted[d]++;
          $display("[%0t] dir %0d vc %0d: message %0d, %0d slots in placed flit %0d, %s", $time, d,
                   v, n, lane[d].ct_placed_out_n[i], lane[d].ct_placed_ord[i],
                   "the rest in the next flit: aborted");
          break;
        end
      end
      aborts_head[d]++;
    end else begin
      // No expected message's first bytes: slots of a duplicate or of a header with wrong tags
      // taken tentatively, or a message's committed first part continued with the tentative
      // slots of a later flit after a rollback; any failed copy or fault of the direction in
      // the window allows it.
      if (failed_in(d, -1, -1, t0, $realtime)) what = "failed flit";
      else if (untracked_in(t0, $realtime)) what = "untracked";
      if (what == "") begin
        $fatal(1, "dir %0d vc %0d: abort after %0d beats of no expected message (head %s), %s", d,
               v, beats, m.sprint(), "with no failed copy or fault since shortly before");
      end
      aborts_other[d]++;
    end
    if (what == "untracked") aborts_untracked[d]++;
    if (stalled) aborts_stalled[d]++;
    aborts[d][v]++;
    model.note_abort(d, v);
    // Cover: the beat the abort replaces (after the first, a middle or the last data beat),
    // backpressure, and the flits the message spans
    pos = CT_POS_MIDDLE;
    if (head) begin
      int unsigned nbeats;
      nbeats = (m.nbytes + row_bytes - 1) / row_bytes;
      if (beats >= nbeats) begin
        $fatal(1, "dir %0d vc %0d: %s aborted after %0d beats: its last beat had transferred", d,
               v, m.sprint(), beats);
      end
      if (beats + 1 == nbeats) pos = CT_POS_LAST;
      else if (beats == 1) pos = CT_POS_FIRST;
    end else if (beats == 1) begin
      pos = CT_POS_FIRST;
    end
    if (head && (pos == CT_POS_MIDDLE) && !stalled) begin
      aborts_mid_free[d]++;
      if (out) out_mid_free[d]++;
    end
    if (cov != null) cov.sample_abort(pos, stalled, span);
    $display("[%0t] dir %0d vc %0d: abort after %0d beats (%s, %s%s), allowed by: %s", $time, d, v,
             beats, head ? m.sprint() : "not an expected message's first bytes",
             stalled ? "back-pressured" : "no backpressure", head ? $sformatf(", %0d flits", span)
             : "", what);
  endfunction

  // A message of VC v of direction d delivered whole (its good TLAST beat; t_first: its first
  // beat presented), before the model takes it: the delivery of a message that straddles into
  // a placed flit.
  function void delivered(int unsigned d, int unsigned v, realtime t_first);
    int n;
    n = int'(model.delivered[d][v]);
    for (int i = 0; i < lane[d].ct_placed_ord.size(); i++) begin
      string when;
      if ((lane[d].ct_placed_vc[i] != int'(v)) || (lane[d].ct_placed_msg[i] != n)) continue;
      when = "";
      straddle_done[d]++;
      if ((lane[d].ct_placed_rt[i] != 0.0) && (t_first < lane[d].ct_placed_rt[i])) begin
        straddle_waited[d]++;
        when = ", before its resend";
      end
      $display("[%0t] dir %0d vc %0d: message %0d, %0d slots before placed flit %0d: %s %0.1f %s%s",
               $time, d, v, n, lane[d].ct_placed_lead[i], lane[d].ct_placed_ord[i],
               "delivered, first beat presented", (t_first - lane[d].ct_placed_t[i]) / 1000.0,
               "ns after the flit", when);
      break;
    end
  endfunction

  function string summary(int unsigned d);
    return $sformatf(
        "%0d aborts (%0d of an expected message, %0d other, %0d by untracked %s",
        total(
            d
        ),
        aborts_head[d],
        aborts_other[d],
        aborts_untracked[d],
        $sformatf(
            "faults, %0d back-pressured, %0d of a message straddling into a placed flit; %s",
            aborts_stalled[d],
            straddle_aborted[d],
            $sformatf(
                "%0d such messages delivered, %0d of them begun before the resend)",
                straddle_done[d],
                straddle_waited[d]
            )
        )
    );
  endfunction
endclass
