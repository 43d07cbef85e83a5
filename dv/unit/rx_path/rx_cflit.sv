// rx_cflit: the framer's side of the standalone credit flit (protocol page, Credits; interfaces
// page, gys_credit). It answers o_credit_flit_req with one i_credit_flit_sent pulse after a
// random wait (the next flit boundary where no data flit is ready), with the counts the credit
// flit carried on i_credit_sent_cum (below). With p_other set it also reports, at random, other
// control flits (ACK, NACK, ...), which carry every count too, whether a request is pending or
// not. Checks, per the rule "requested when a VC's unreturned credit (G minus the value carried
// by the last control flit sent) reaches its threshold, or any credit is unreturned when the
// credit timer expires":
// * a request rises only with credit unreturned; one not explained by a threshold comes no
//   earlier than the timer after the last credit flit;
// * a threshold reached, or credit unreturned for the timer plus a margin, is requested;
// * the request is a level that falls after the credit flit is sent;
// * one o_evt_credit_flit_req pulse per rise.
// The framer puts a snapshot of the grants into the credit flit when it builds it, 0 to
// max_wait cycles before the pulse, and returns those counts on i_credit_sent_cum with
// i_credit_flit_sent (Unit interfaces, gys_credit); unreturned credit is G minus them, so
// grants made between the snapshot and the pulse stay unreturned.
class rx_cflit;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned SLACK = 8;  // cycles of pipeline allowed between a cause and the request

  virtual rx_path_if vif;
  int unsigned num_vcs;
  gys_pkg::credit_cfg_t cfg;
  string err;

  gys_pkg::credit_t carried[NV];  // counts carried by the last credit flit sent
  int unsigned snap_lag;  // cycles between the framer's snapshot and its pulse
  gys_pkg::credit_t snap[NV];  // the counts the framer put into the credit flit
  gys_pkg::credit_t ghist[$][NV];  // grants of the last cycles, newest last
  int countdown;
  int unsigned max_wait;  // largest framer wait, cycles
  int unsigned p_other;  // per mille per cycle: a report of another control flit
  bit sent_now;
  bit req_prev;
  longint last_sent;
  longint first_unret;
  longint thr_since;
  longint drop_due;  // cycle by which the request must have fallen after a sent
  bit dropped;
  longint n_rise;
  longint n_evt;
  longint n_sent;
  longint n_other;
  longint n_rise_thr;
  longint n_rise_timer;
  longint min_timer_delay;
  longint max_timer_delay;
  // Bench self-test: thresh reads the thresholds doubled; carried returns the grants of the
  // pulse's cycle instead of the counts the flit carried.
  string mutate;

  function new(virtual rx_path_if vif_, int unsigned num_vcs_);
    vif = vif_;
    num_vcs = num_vcs_;
    err = "";
    max_wait = 12;
    p_other = 0;
    snap_lag = 0;
    mutate = "";
    reset(0);
  endfunction

  function void fail(string s);
    if (err == "") err = s;
  endfunction

  function void reset(longint cyc);
    for (int v = 0; v < NV; v++) begin
      carried[v] = '0;
      snap[v] = '0;
    end
    ghist.delete();
    vif.credit_sent_cum = '0;
    countdown = -1;
    sent_now = 1'b0;
    req_prev = 1'b0;
    last_sent = cyc;
    first_unret = -1;
    thr_since = -1;
    drop_due = -1;
    dropped = 1'b1;
    n_rise = 0;
    n_evt = 0;
    n_sent = 0;
    n_other = 0;
    n_rise_thr = 0;
    n_rise_timer = 0;
    min_timer_delay = -1;
    max_timer_delay = -1;
  endfunction

  // G of VC v as sampled n cycles ago (zero before the history starts: a reset clears G).
  function gys_pkg::credit_t g_ago(int unsigned n, int unsigned v);
    if (ghist.size() <= n) return '0;
    return ghist[ghist.size()-1-n][v];
  endfunction

  function void drive();
    bit other;
    int unsigned lag;
    other = (p_other != 0) && (($urandom % 1000) < p_other);
    sent_now = (countdown == 0) || other;
    lag = (countdown == 0) ? snap_lag : ($urandom % 4);
    vif.credit_flit_sent = sent_now;
    if (sent_now) begin
      if (other && countdown != 0) n_other++;
      for (int unsigned v = 0; v < NV; v++) begin
        snap[v] = (v < num_vcs) ? g_ago(lag, v) : '0;
        vif.credit_sent_cum[v] = (mutate == "carried") ? g_ago(0, v) : snap[v];
      end
    end
  endfunction

  function void sample (longint cyc, bit active);
    bit req;
    bit any;
    bit thr;
    gys_pkg::credit_t g_now[NV];
    longint thr_v;
    longint start;
    if (!active) begin
      reset(cyc);
      return;
    end
    req = vif.credit_flit_req;
    if ($isunknown(req)) begin
      fail($sformatf("credit-flit request unknown (cycle %0d)", cyc));
      return;
    end
    if (vif.evt_credit_flit_req) n_evt++;
    for (int v = 0; v < NV; v++) g_now[v] = (v < num_vcs) ? vif.grant_cum[v] : '0;
    ghist.push_back(g_now);
    if (ghist.size() > 256) void'(ghist.pop_front());
    if (sent_now) begin
      for (int unsigned v = 0; v < num_vcs; v++) begin
        carried[v] = snap[v];
      end
      last_sent   = cyc;
      first_unret = -1;
      thr_since   = -1;
      countdown   = -1;
      n_sent++;
      drop_due = cyc + SLACK;
      dropped  = 1'b0;
    end else if (countdown > 0) begin
      countdown--;
    end
    any = 1'b0;
    thr = 1'b0;
    for (int unsigned v = 0; v < num_vcs; v++) begin
      gys_pkg::credit_t u;
      u = vif.grant_cum[v] - carried[v];
      thr_v = (cfg.thresh_slots[v] == 0) ? 1 : longint'(cfg.thresh_slots[v]);
      if (mutate == "thresh") thr_v = 2 * thr_v;
      if (u != 0) any = 1'b1;
      if (longint'(u) >= thr_v) thr = 1'b1;
    end
    if (any && first_unret < 0) first_unret = cyc;
    if (thr && thr_since < 0) thr_since = cyc;
    if (!thr) thr_since = -1;
    // A rise must have a cause (checked against the counts before a report of this cycle).
    if (req && !req_prev) n_rise++;
    if (req && !req_prev && !sent_now) begin
      if (cyc - last_sent > 3) begin
        if (!any)
          fail($sformatf("credit flit requested with no credit unreturned (cycle %0d)", cyc));
        else if (thr) n_rise_thr++;
        else begin
          n_rise_timer++;
          if (cyc - last_sent + SLACK < longint'(cfg.credit_timer))
            fail($sformatf(
                 "credit flit requested without threshold %0d cycles after the last, timer %0d",
                 cyc - last_sent,
                 cfg.credit_timer
                 ));
          if (min_timer_delay < 0 || cyc - last_sent < min_timer_delay)
            min_timer_delay = cyc - last_sent;
          if (cyc - last_sent > max_timer_delay) max_timer_delay = cyc - last_sent;
        end
      end
    end
    // The request falls after a credit flit is sent, unless a new cause is already there.
    if (!dropped) begin
      if (!req) dropped = 1'b1;
      else if (cyc >= drop_due && !thr) begin
        fail($sformatf(
             "credit-flit request held %0d cycles after the credit flit was sent", cyc - last_sent
             ));
        dropped = 1'b1;
      end else if (cyc >= drop_due) dropped = 1'b1;
    end
    // Causes must be requested.
    if (!req && countdown < 0 && cyc - last_sent > SLACK) begin
      if (thr && cyc - thr_since > SLACK)
        fail($sformatf(
             "unreturned credit at its threshold for %0d cycles, no request (cycle %0d)",
             cyc - thr_since,
             cyc
             ));
      start = (first_unret > last_sent) ? first_unret : last_sent;
      if (any && cyc - start > longint'(cfg.credit_timer) + 2 * SLACK)
        fail($sformatf(
             "credit unreturned for %0d cycles with timer %0d, no request (cycle %0d)",
             cyc - start,
             cfg.credit_timer,
             cyc
             ));
    end
    // The framer answers at a later flit boundary.
    if (req && countdown < 0 && !sent_now && cyc > last_sent + 1) begin
      countdown = 1 + int'($urandom % max_wait);
      snap_lag  = int'($urandom % (countdown + 1));
    end
    req_prev = req;
  endfunction
endclass
