// c2c_vc_monitor: the egress AXI4-Stream masters of one gys_c2c. Drives TREADY per VC with a
// programmable chance of backpressure (one process per VC samples the handshake of the edge and
// then chooses TREADY for the next), checks the egress beat rules (a beat presented stays,
// unchanged, until its handshake; full beats but the last, TKEEP in whole 16-byte groups from
// byte 0, TUSER only on TLAST), rebuilds each message and hands it to the reference model for
// the delivery check. In cut-through an abort beat (TLAST,
// TUSER, TKEEP all zero, TDATA zero) ends the message in progress: its beats are dropped from
// the received record and reported to the abort check (c2c_ct_check), the model still
// expecting the message.
class c2c_vc_monitor;
  virtual c2c_vc_if vif;
  c2c_ref_model model;
  int unsigned dir;
  int unsigned num_vcs;
  int unsigned row_bytes;
  int unsigned stall_pct;  // chance of TREADY low in a cycle
  int unsigned received[gys_cfg_pkg::MAX_VCS];
  longint unsigned beats;
  int unsigned epoch;  // advanced by abort(): a message in progress is forgotten
  bit muted;  // between abort() and resume()
  c2c_ct_check ct;  // the abort check (set by the environment)

  function new(virtual c2c_vc_if vif, c2c_ref_model model, int unsigned dir, int unsigned num_vcs,
               int unsigned row_bytes);
    this.vif = vif;
    this.model = model;
    this.dir = dir;
    this.num_vcs = num_vcs;
    this.row_bytes = row_bytes;
    stall_pct = 0;
    beats = 0;
    epoch = 0;
    muted = 0;
    foreach (received[v]) received[v] = 0;
  endfunction

  // Block reset: the message in progress is forgotten, and beats are ignored until resume()
  // (the design may present the rest of a message until its reset takes effect).
  function void abort();
    epoch++;
    muted = 1;
  endfunction

  function void resume();
    muted = 0;
  endfunction

  task automatic run();
    for (int v = 0; v < int'(num_vcs); v++) begin
      fork
        automatic int vv = v;
        watch_vc(vv);
      join_none
    end
  endtask

  // A beat presented without its handshake must stay presented and unchanged (TDATA, TKEEP,
  // TLAST, TUSER) at the next edge: a rollback never withdraws it.
  function automatic void check_held(
      int v, logic valid, logic last, logic user, bit took, inout bit held,
      inout logic [gys_pkg::MAX_ROW_W/8-1:0] held_keep,
      inout logic [gys_pkg::MAX_ROW_W-1:0] held_data, inout logic [1:0] held_flags);
    logic [gys_cfg_pkg::MAX_VCS-1:0][gys_pkg::MAX_ROW_W/8-1:0] kv;
    logic [gys_cfg_pkg::MAX_VCS-1:0][  gys_pkg::MAX_ROW_W-1:0] dv;
    if (!valid) begin
      if (held) $fatal(1, "egress dir %0d vc %0d: TVALID withdrawn before the handshake", dir, v);
      return;
    end
    kv = vif.cb.m_tkeep;
    dv = vif.cb.m_tdata;
    if (held && ((kv[v] != held_keep) || (dv[v] != held_data) ||
                 ({last, user} != held_flags))) begin
      $fatal(1, "egress dir %0d vc %0d: a presented beat changed before its handshake", dir, v);
    end
    held = !took;
    held_keep = kv[v];
    held_data = dv[v];
    held_flags = {last, user};
  endfunction

  task automatic watch_vc(int v);
    byte unsigned buffer[$];
    realtime t_first;
    bit in_msg;
    bit ready;  // TREADY driven for the edge that comes next
    int unsigned nbeats;  // beats of the message in progress that transferred
    bit stalled;  // TVALID high with TREADY low during the message in progress
    bit held;  // a beat was presented at the last edge without its handshake
    logic [gys_pkg::MAX_ROW_W/8-1:0] held_keep;
    logic [gys_pkg::MAX_ROW_W-1:0] held_data;
    logic [1:0] held_flags;  // TLAST, TUSER
    int unsigned my_epoch;
    in_msg = 0;
    ready = 1'b0;
    nbeats = 0;
    stalled = 0;
    held = 0;
    my_epoch = epoch;
    vif.m_tready[v] <= 1'b0;
    forever begin
      bit took;
      logic [gys_cfg_pkg::MAX_VCS-1:0] tvalid;
      logic [gys_cfg_pkg::MAX_VCS-1:0] tlast;
      logic [gys_cfg_pkg::MAX_VCS-1:0] tuser;
      @(vif.cb);
      // Vectors sampled whole, then indexed: a select on a clocking-block input is not
      // reliable in Verilator.
      tvalid = vif.cb.m_tvalid;
      tlast  = vif.cb.m_tlast;
      tuser  = vif.cb.m_tuser;
      took   = ready && tvalid[v];
      if (tvalid[v] && !ready) stalled = 1;
      if (!muted && (my_epoch == epoch))
        check_held(v, tvalid[v], tlast[v], tuser[v], took, held, held_keep, held_data, held_flags);
      ready = (stall_pct == 0) || ($urandom_range(99, 0) >= stall_pct);
      vif.m_tready[v] <= ready;
      if ((my_epoch != epoch) || muted) begin
        my_epoch = epoch;
        buffer.delete();
        in_msg  = 0;
        nbeats  = 0;
        stalled = 0;
        held    = 0;
        continue;
      end
      if (tvalid[v] && !in_msg) begin
        in_msg  = 1;
        t_first = $realtime;
      end
      if (took) begin
        logic [gys_cfg_pkg::MAX_VCS-1:0][gys_pkg::MAX_ROW_W/8-1:0] kv;
        logic [gys_cfg_pkg::MAX_VCS-1:0][gys_pkg::MAX_ROW_W-1:0] dv;
        logic [gys_pkg::MAX_ROW_W/8-1:0] k;
        int unsigned kept;
        kv = vif.cb.m_tkeep;
        dv = vif.cb.m_tdata;
        k = kv[v];
        kept = 0;
        beats++;
        if (tlast[v] && tuser[v] && (k[gys_pkg::MAX_ROW_W/8-1:0] == '0)) begin
          // Abort beat: TDATA zero too; the beats before it are dropped
          for (int i = 0; i < int'(row_bytes); i++) begin
            if (dv[v][8*i+:8] != 8'h00) begin
              $fatal(1, "egress dir %0d vc %0d: abort beat with TDATA byte %0d = %02h", dir, v, i,
                     dv[v][8*i+:8]);
            end
          end
          // A link reset under traffic may end a message in store-and-forward too (the model's
          // lossy mode); in cut-through the abort check takes every abort beat.
          if (model.lossy && ((ct == null) || !ct.ct_rx[dir])) begin
            model.lossy_abort(dir, v, buffer);
          end else begin
            if (ct == null)
              $fatal(1, "egress dir %0d vc %0d: abort beat with no abort check", dir, v);
            ct.aborted(dir, v, buffer, nbeats, stalled, t_first);
          end
          buffer.delete();
          in_msg  = 0;
          nbeats  = 0;
          stalled = 0;
          continue;
        end
        nbeats++;
        for (int i = 0; i < int'(row_bytes); i++) begin
          if (k[i]) begin
            if (kept != i) $fatal(1, "egress dir %0d vc %0d: TKEEP %h not contiguous", dir, v, k);
            buffer.push_back(dv[v][8*i+:8]);
            kept++;
          end
        end
        if (!tlast[v] && (kept != row_bytes)) begin
          $fatal(1, "egress dir %0d vc %0d: partial beat without TLAST", dir, v);
        end
        if ((kept == 0) || (kept % 16 != 0)) begin
          $fatal(1, "egress dir %0d vc %0d: TKEEP %h not in 16-byte groups", dir, v, k);
        end
        if (tuser[v] && !tlast[v]) begin
          $fatal(1, "egress dir %0d vc %0d: TUSER set without TLAST", dir, v);
        end
        if (tlast[v]) begin
          c2c_msg m;
          bit poison;
          // Through a one-bit variable: Verilator passes a variable-index select to a bit
          // argument without truncating it.
          poison = tuser[v];
          m = new(v, buffer.size(), poison);
          foreach (buffer[i]) m.data[i] = buffer[i];
          m.t_valid = t_first;
          m.t_last  = $realtime;
          buffer.delete();
          in_msg  = 0;
          nbeats  = 0;
          stalled = 0;
          received[v]++;
          if (ct != null) ct.delivered(dir, v, t_first);
          model.received(dir, m);
        end
      end
    end
  endtask
endclass
