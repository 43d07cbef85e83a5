// sb_ref_model: reference model of the sideband bench, written from the unit page.
//
// Remote accesses: every access a register-bus driver issues is recorded with its completion.
// The far end's register-file log must be the issued sequence in order with only failed
// accesses left out (none lost, none done twice); an access that completed without a local
// failure carries the far end's data and status; in a clean run every access succeeds but
// those to offsets the register file answers with err.
// Packets, per direction: the frames seen at the sender's pins are matched, in order, with the
// CRC-good frames seen at the receiver's pins. A sequenced packet sent with a sequence number
// one past the last new one is a new packet, otherwise a resend of the packet that last used
// that number (SYNC restarts the numbering). Lost = sent and never received intact;
// duplicate = received intact again. Every resend repairs a loss or makes a duplicate, so
// resends = lost sequenced packets + duplicates, given that all packets were delivered.
class sb_ref_model;
  typedef struct {
    bit                    write;
    bit [15:0]             addr;    // far end's offset
    bit [31:0]             wdata;
    bit [3:0]              wstrb;
    gys_reg_pkg::reg_rsp_t rsp;
    bit                    done;
    int unsigned           cycles;
  } acc_t;

  typedef struct {
    int unsigned sent;      // frames at the sender
    int unsigned resends;
    int unsigned lost_seq;
    int unsigned lost_any;
    int unsigned dup;
    int unsigned rx_good;
  } wire_cnt_t;

  acc_t        issued[2] [$];
  wire_cnt_t   wc    [2];
  int unsigned errors         = 0;

  function void fail(string msg);
    errors++;
    $display("%0t ERROR: %s", $time, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function void add(int e, acc_t a);
    issued[e].push_back(a);
  endfunction

  // e: requester; lg: register-file log of the far end.
  function void check_accesses(int e, ref sb_regfile::exec_t lg[$], input bit expect_ok);
    int unsigned p;
    p = 0;
    foreach (lg[i]) begin
      int j;
      j = -1;
      for (int k = p; k < issued[e].size(); k++) begin
        acc_t a;
        a = issued[e][k];
        if (a.write == lg[i].write && a.addr[14:2] == lg[i].addr[14:2] &&
            (!a.write || (a.wdata == lg[i].wdata && a.wstrb == lg[i].wstrb))) begin
          j = k;
          break;
        end
      end
      if (j < 0) begin
        fail($sformatf(
             "end %0d: far end served %s 0x%h that was not issued (or twice)",
             e,
             lg[i].write ? "write" : "read",
             lg[i].addr
             ));
        continue;
      end
      for (int k = p; k < j; k++)
      if (!issued[e][k].rsp.err)
        fail($sformatf("end %0d: access %0d completed OK but was never served", e, k));
      if (issued[e][j].done && !issued[e][j].rsp.err) begin
        if (lg[i].err) fail($sformatf("end %0d: access %0d: far err lost", e, j));
        if (!lg[i].write && issued[e][j].rsp.rdata != lg[i].rdata)
          fail($sformatf(
               "end %0d: access %0d: read 0x%h, far end gave 0x%h",
               e,
               j,
               issued[e][j].rsp.rdata,
               lg[i].rdata
               ));
      end
      if (expect_ok && issued[e][j].rsp.err != lg[i].err)
        fail($sformatf(
             "end %0d: access %0d: err %0b, far end's %0b", e, j, issued[e][j].rsp.err, lg[i].err));
      p = j + 1;
    end
    for (int k = p; k < issued[e].size(); k++)
    if (!issued[e][k].rsp.err)
      fail($sformatf("end %0d: access %0d completed OK but was never served", e, k));
    if (expect_ok)
      foreach (issued[e][k])
      if (issued[e][k].rsp.err != sb_regfile::is_err(issued[e][k].addr))
        fail($sformatf(
             "end %0d: access %0d to 0x%h: err %0b not predicted",
             e,
             k,
             issued[e][k].addr,
             issued[e][k].rsp.err
             ));
  endfunction

  // d: direction (0: A to B); tx, rx: the monitors at the sender's and receiver's pins.
  function void account(int d, sb_monitor tx, sb_monitor rx);
    int unsigned next_new;
    int unsigned inst_of  [8];
    int unsigned n_inst;
    int unsigned inst     [$];  // instance per sender frame, or 0 for unsequenced
    bit          got      [int unsigned];
    int unsigned q;
    wire_cnt_t   w;
    w = '{default: 0};
    next_new = 0;
    n_inst = 0;
    foreach (inst_of[i]) inst_of[i] = 0;
    foreach (tx.frames[i]) begin
      bit [47:0] b;
      b = tx.frames[i].body;
      w.sent++;
      if (sb_pkt::ptype(b) == gys_sb_pkg::T_SYNC) next_new = 0;
      if (sb_pkt::sequenced(b)) begin
        if (sb_pkt::seq(b) == next_new) begin
          n_inst++;
          inst_of[sb_pkt::seq(b)] = n_inst;
          next_new = (next_new + 1) % 8;
        end else begin
          w.resends++;
        end
        inst.push_back(inst_of[sb_pkt::seq(b)]);
      end else begin
        inst.push_back(0);
      end
    end
    q = 0;
    foreach (rx.frames[i]) begin
      bit found;
      if (!rx.frames[i].ok) continue;
      w.rx_good++;
      found = 1'b0;
      while (q < tx.frames.size()) begin
        if (tx.frames[q].body == rx.frames[i].body) begin
          found = 1'b1;
          break;
        end
        w.lost_any++;
        if (inst[q] != 0) w.lost_seq++;
        q++;
      end
      if (!found) begin
        fail($sformatf("direction %0d: packet received that was never sent", d));
        break;
      end
      if (inst[q] != 0) begin
        if (got.exists(inst[q])) w.dup++;
        got[inst[q]] = 1'b1;
      end
      q++;
    end
    while (q < tx.frames.size()) begin
      w.lost_any++;
      if (inst[q] != 0) w.lost_seq++;
      q++;
    end
    wc[d] = w;
  endfunction
endclass
