// rx_ref_model: reference model of the receive buffer's reassembly, written from the
// specification (interfaces page, gys_rx_buf; flit page, receiver checks). It takes every slot
// entry the buffer accepts, in order, and predicts the messages of each VC: a message is the
// VC's slots up to its EOM slot, delivered with the poison of that slot; a fifth slot without
// EOM ends the message, which is then delivered poisoned and counted as a length error. A link
// reset loses the rest of every VC's open message (protocol page, link reset; messages and
// framing: two messages are never delivered as one), so the model drops each VC's open message
// once the entries taken before the reset are in (cut_open): it is never delivered as good, and
// the VC's next slot starts a new message. The whole messages stay, so only a block reset clears
// the queues. In cut-through it is fed only the committed slots (the entries of a flit with a
// good verdict, at the verdict), so that its queues are the messages the buffer must complete.
class rx_ref_model;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned SPRM = gys_pkg::MAX_ROW_W / gys_pkg::SLOT_W;

  int unsigned num_vcs;
  int unsigned spr;
  rx_msg exp_q[NV][$];
  rx_msg cur[NV];
  longint n_exp[NV];  // messages predicted since the last block reset
  longint n_len_err[NV];  // length errors predicted
  longint n_slots_in[NV];  // slots accepted by the buffer
  longint n_cut[NV];  // open messages dropped at a link reset
  longint n_cut_slots[NV];  // ... and their slots
  longint next_id;
  longint now;  // cycle of the entry being taken, stamped on the messages it completes
  string mutate;  // bench self-test: data, poison or drop corrupts one prediction
  // VCs whose sender breaks the credit rule: every slot the buffer takes is also kept in order,
  // since the buffer may drop any of them (the scoreboard checks a subsequence)
  bit track_all[NV];
  logic [gys_pkg::SLOT_W-1:0] all_q[NV][$];

  function new(int unsigned num_vcs_, int unsigned spr_);
    num_vcs = num_vcs_;
    spr = spr_;
    next_id = 0;
    now = 0;
    mutate = "";
    for (int v = 0; v < NV; v++) track_all[v] = 1'b0;
    clear();
  endfunction

  function void clear();
    for (int v = 0; v < NV; v++) begin
      exp_q[v].delete();
      all_q[v].delete();
      cur[v] = null;
      n_exp[v] = 0;
      n_len_err[v] = 0;
      n_slots_in[v] = 0;
      n_cut[v] = 0;
      n_cut_slots[v] = 0;
    end
  endfunction

  // A link reset: every VC's open message is lost; returns the VCs that had one.
  function logic [NV-1:0] cut_open();
    logic [NV-1:0] hit;
    hit = '0;
    for (int v = 0; v < NV; v++) begin
      if (cur[v] == null) continue;
      hit[v] = 1'b1;
      n_cut[v]++;
      n_cut_slots[v] += cur[v].nslots();
      cur[v] = null;
    end
    return hit;
  endfunction

  // One entry accepted by the buffer (valid and ready at the same edge).
  function void take_entry(gys_pkg::slot_tag_t [SPRM-1:0] tag,
                           logic [SPRM-1:0][gys_pkg::SLOT_W-1:0] data);
    for (int p = 0; p < spr; p++) begin
      int unsigned v;
      if (!tag[p].valid) continue;
      v = tag[p].vc;
      if (cur[v] == null) begin
        cur[v] = new(v, 1'b0, next_id);
        next_id++;
      end
      cur[v].data.push_back(data[p]);
      if (track_all[v]) all_q[v].push_back(data[p]);
      n_slots_in[v]++;
      if (mutate == "data" && v == 0 && n_slots_in[v] == 50) cur[v].data[$][7] ^= 1'b1;
      if (tag[p].eom) begin
        cur[v].poison = tag[p].poison;
        finish(v);
      end else if (cur[v].nslots() == gys_pkg::MSG_MAX_SLOTS) begin
        cur[v].poison = 1'b1;
        n_len_err[v]++;
        finish(v);
      end
    end
  endfunction

  function void finish(int unsigned v);
    if (mutate == "poison" && v == 0 && n_exp[v] == 20) cur[v].poison ^= 1'b1;
    cur[v].commit_cyc = now;
    if (mutate != "drop" || v != 0 || n_exp[v] != 30) exp_q[v].push_back(cur[v]);
    n_exp[v]++;
    cur[v] = null;
  endfunction

  function int unsigned pending(int unsigned v);
    return exp_q[v].size();
  endfunction
endclass
