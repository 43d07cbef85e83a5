// rx_scoreboard: egress monitor and scoreboard of the receive-path bench. Per VC it checks the
// AXI4-Stream master rules (valid and payload held until the transfer), the egress framing of
// the protocol page (every beat but the last full, the last beat's TKEEP a nonzero run of whole
// 16-byte groups from byte 0, TUSER zero before the last beat and the poison bit on it), and
// no beat before the model holds its whole message (egress only after the EOM slot is in), and
// compares every delivered message, slot count, bytes and poison, with the head of the
// reference model's queue for that VC: order per VC, exact bytes, and counts (a message
// delivered twice or never fails). A VC marked loose (an overrun stimulus, whose slots the
// buffer may drop) is checked for framing and for delivering only slots it took, in order,
// each once. Cut-through (ct; cut-through page, receive buffer): beats may leave before their
// message is complete, so only the TLAST beat needs the model's committed message; the abort beat
// (TLAST 1, TUSER 1, TKEEP and TDATA zero) ends a message that the scoreboard then drops. An abort
// must follow a beat of its message and a rollback of a flit holding slots of its VC (the
// sender's record: a bad or lost verdict or a link reset) recorded no earlier than rb_win cycles
// before the message's first beat was presented (a presented beat is not withdrawn, so under
// backpressure it transfers long after the rollback), before the abort, and before the message
// at the head of the committed queue was completed (a committed message cannot lose a slot).
// rb_win covers the buffer's pipeline between the port and the rollback: its input register and
// router (2 cycles), the rollback itself (at most NUM_PAGES_FLIT + 2 cycles) and 2 cycles of
// margin.
class rx_scoreboard;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned RW = gys_pkg::MAX_ROW_W;

  virtual rx_path_if vif;
  rx_ref_model ref_m;
  rx_sender snd;  // rollback record (cut-through)
  bit ct;
  int unsigned rb_win;
  int unsigned num_vcs;
  int unsigned spr;
  string err;  // first error seen, empty while all is well

  logic [gys_pkg::SLOT_W-1:0] got[NV][$];  // slots of the message being delivered
  bit loose[NV];
  bit hold[NV];  // valid without ready in the last sampled cycle
  logic [RW-1:0] h_data[NV];
  logic [RW/8-1:0] h_keep[NV];
  logic h_last[NV];
  logic h_user[NV];
  longint n_out[NV];  // messages delivered
  longint n_out_loose[NV];
  longint n_slots_loose[NV];  // slots delivered on a loose VC
  longint n_beats;
  longint n_beats_vc[NV];
  longint n_poison_out[NV];
  longint first_valid_cyc[NV];  // first cycle with TVALID since the last mark
  longint beat0_cyc[NV];  // first beat of the message being delivered (-1: none yet)
  longint pres0_cyc[NV];  // first cycle that beat was presented (TVALID)
  longint last_beat0_cyc[NV];  // first beat of the last message delivered
  longint n_abort[NV];  // abort beats
  longint slots_out[NV];  // slots of the messages delivered
  longint last_tlast_cyc[NV];  // last TLAST transfer of a delivered message

  function new(virtual rx_path_if vif_, rx_ref_model ref_m_, int unsigned num_vcs_,
               int unsigned spr_);
    vif = vif_;
    ref_m = ref_m_;
    num_vcs = num_vcs_;
    spr = spr_;
    err = "";
    ct = 1'b0;
    snd = null;
    // NUM_PAGES_FLIT of the cut-through page: the most pages one flit can fill
    rb_win = (gys_pkg::SLOTS_PER_FLIT + num_vcs * (spr - 1) + spr - 1) / spr + 2 + 4;
    for (int v = 0; v < NV; v++) loose[v] = 1'b0;
    clear();
  endfunction

  function void clear();
    for (int v = 0; v < NV; v++) begin
      got[v].delete();
      hold[v] = 1'b0;
      n_out[v] = 0;
      n_out_loose[v] = 0;
      n_slots_loose[v] = 0;
      n_beats_vc[v] = 0;
      n_poison_out[v] = 0;
      first_valid_cyc[v] = -1;
      beat0_cyc[v] = -1;
      pres0_cyc[v] = -1;
      last_beat0_cyc[v] = -1;
      n_abort[v] = 0;
      slots_out[v] = 0;
      last_tlast_cyc[v] = -1;
    end
    n_beats = 0;
  endfunction

  function void fail(string s);
    if (err == "") err = s;
  endfunction

  function void sample (longint cyc);
    for (int unsigned v = 0; v < num_vcs; v++) sample_vc(v, cyc);
  endfunction

  function void sample_vc(int unsigned v, longint cyc);
    logic [RW-1:0] d;
    logic [RW/8-1:0] k;
    int unsigned groups;
    bit gap;
    if ($isunknown(vif.m_tvalid[v])) begin
      fail($sformatf("VC %0d: TVALID unknown (cycle %0d)", v, cyc));
      return;
    end
    if (hold[v]) begin
      if (!vif.m_tvalid[v]) fail($sformatf("VC %0d: TVALID dropped before TREADY", v));
      else if (vif.m_tdata[v] !== h_data[v] || vif.m_tkeep[v] !== h_keep[v] ||
               vif.m_tlast[v] !== h_last[v] || vif.m_tuser[v] !== h_user[v])
        fail($sformatf("VC %0d: payload changed while TVALID waited for TREADY", v));
    end
    hold[v]   = vif.m_tvalid[v] && !vif.m_tready[v];
    h_data[v] = vif.m_tdata[v];
    h_keep[v] = vif.m_tkeep[v];
    h_last[v] = vif.m_tlast[v];
    h_user[v] = vif.m_tuser[v];
    if (vif.m_tvalid[v] && first_valid_cyc[v] < 0) first_valid_cyc[v] = cyc;
    if (vif.m_tvalid[v] && pres0_cyc[v] < 0) pres0_cyc[v] = cyc;
    if (!(vif.m_tvalid[v] && vif.m_tready[v])) return;
    if ($isunknown(
            vif.m_tkeep[v]
        ) || $isunknown(
            vif.m_tlast[v]
        ) || $isunknown(
            vif.m_tuser[v]
        )) begin
      fail($sformatf("VC %0d: unknown TKEEP, TLAST or TUSER on a beat", v));
      return;
    end
    n_beats++;
    n_beats_vc[v]++;
    if (ct && vif.m_tlast[v] && vif.m_tkeep[v] == '0) begin
      abort_beat(v, cyc);
      return;
    end
    if (beat0_cyc[v] < 0) beat0_cyc[v] = cyc;
    // A message is eligible for egress only once its EOM slot is in (Unit interfaces,
    // gys_rx_buf), so every beat belongs to a message the model has completed. In cut-through
    // only its TLAST beat waits for the commit (checked in end_msg).
    if (!ct && !loose[v] && ref_m.exp_q[v].size() == 0)
      fail($sformatf("VC %0d: beat sent before its message's EOM slot was taken (cycle %0d)", v, cyc
           ));
    d = vif.m_tdata[v];
    k = vif.m_tkeep[v];
    groups = 0;
    gap = 1'b0;
    for (int unsigned g = 0; g < spr; g++) begin
      logic [15:0] kg;
      kg = k[16*g+:16];
      if (kg == 16'hFFFF) begin
        if (gap) fail($sformatf("VC %0d: TKEEP groups not contiguous from byte 0: %h", v, k));
        groups++;
        got[v].push_back(d[128*g+:128]);
      end else if (kg == 16'h0) begin
        gap = 1'b1;
      end else begin
        fail($sformatf("VC %0d: TKEEP not in whole 16-byte groups: %h", v, k));
      end
    end
    for (int unsigned b = spr * 16; b < RW / 8; b++) begin
      if (k[b]) fail($sformatf("VC %0d: TKEEP set above the row width", v));
    end
    if (!vif.m_tlast[v]) begin
      if (groups != spr) fail($sformatf("VC %0d: beat before TLAST not full (TKEEP %h)", v, k));
      if (vif.m_tuser[v]) fail($sformatf("VC %0d: TUSER set on a beat before TLAST", v));
      if (got[v].size() >= gys_pkg::MSG_MAX_SLOTS)
        fail($sformatf("VC %0d: message longer than five slots at egress", v));
      return;
    end
    if (groups == 0) fail($sformatf("VC %0d: last beat with no byte kept", v));
    end_msg(v, vif.m_tuser[v], cyc);
  endfunction

  // The abort beat of cut-through: the message so far is dropped; see the class header for when
  // it may come.
  function void abort_beat(int unsigned v, longint cyc);
    longint head_commit;
    n_abort[v]++;
    if (!vif.m_tuser[v])
      fail($sformatf("VC %0d: TLAST with no byte kept and TUSER 0 (cycle %0d)", v, cyc));
    if (vif.m_tdata[v] != '0) fail($sformatf("VC %0d: abort beat with TDATA not zero", v));
    if (got[v].size() == 0) begin
      fail($sformatf("VC %0d: abort beat with no beat of its message before it (cycle %0d)", v, cyc
           ));
      return;
    end
    head_commit = (ref_m.exp_q[v].size() != 0) ? ref_m.exp_q[v][0].commit_cyc : -1;
    if (snd == null || !snd.take_rb(v, pres0_cyc[v] - longint'(rb_win), cyc, head_commit))
      fail($sformatf(
           "VC %0d: abort beat (cycle %0d) of a message presented from cycle %0d %s",
           v,
           cyc,
           pres0_cyc[v],
           "with no bad or lost verdict of a flit holding its slots after that"
           ));
    got[v].delete();
    beat0_cyc[v] = -1;
    pres0_cyc[v] = -1;
  endfunction

  function void end_msg(int unsigned v, bit poison, longint cyc);
    rx_msg e;
    last_beat0_cyc[v] = beat0_cyc[v];
    beat0_cyc[v] = -1;
    pres0_cyc[v] = -1;
    if (poison) n_poison_out[v]++;
    if (loose[v]) begin
      // Dropped slots may be anywhere, but what is delivered was taken, in order, once.
      foreach (got[v][s]) begin
        while (ref_m.all_q[v].size() != 0 && ref_m.all_q[v][0] !== got[v][s])
        void'(ref_m.all_q[v].pop_front());
        if (ref_m.all_q[v].size() == 0) begin
          fail($sformatf(
               "VC %0d (overrun): delivered slot %h was not taken, or is out of order (cycle %0d)",
               v,
               got[v][s],
               cyc
               ));
          break;
        end
        void'(ref_m.all_q[v].pop_front());
      end
      n_out_loose[v]++;
      n_slots_loose[v] += got[v].size();
      got[v].delete();
      return;
    end
    if (ref_m.exp_q[v].size() == 0) begin
      fail($sformatf(
           "VC %0d: message of %0d slots delivered but none expected (cycle %0d)",
           v,
           got[v].size(),
           cyc
           ));
      got[v].delete();
      return;
    end
    e = ref_m.exp_q[v].pop_front();
    if (e.nslots() != got[v].size()) begin
      fail($sformatf(
           "VC %0d: message %0d delivered with %0d slots, expected %0d (cycle %0d)",
           v,
           n_out[v],
           got[v].size(),
           e.nslots(),
           cyc
           ));
    end else begin
      for (int unsigned s = 0; s < e.nslots(); s++) begin
        if (got[v][s] !== e.data[s]) begin
          fail($sformatf(
               "VC %0d: message %0d slot %0d is %h, expected %h (cycle %0d)",
               v,
               n_out[v],
               s,
               got[v][s],
               e.data[s],
               cyc
               ));
          break;
        end
      end
    end
    if (poison != e.poison)
      fail($sformatf(
           "VC %0d: message %0d TUSER %0d, expected poison %0d (cycle %0d)",
           v,
           n_out[v],
           poison,
           e.poison,
           cyc
           ));
    n_out[v]++;
    slots_out[v] += got[v].size();
    last_tlast_cyc[v] = cyc;
    got[v].delete();
  endfunction

  function longint out_all();
    longint n;
    n = 0;
    for (int v = 0; v < NV; v++) n += n_out[v];
    return n;
  endfunction
endclass
