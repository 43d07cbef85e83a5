// gys_rx_buf_route: slot router, grant check and page commit of the receive buffer (stage 1).
//
// Function:   classifies one entry of SPR slot positions: each position's VC, its rank among
//             the entry's slots of that VC, and per VC the slot count and whether the VC's tail
//             page fills (at most one page per VC per entry). Grant check: the slot of rank k
//             is admitted while the VC's remaining grant (i_grant_cum less the slots stored
//             since the link reset) less k is in 1..CREDIT_WINDOW; later slots of the VC are
//             dropped. Each filling page is then committed against the uncommitted free pages,
//             in VC order; a VC whose page fails loses all its slots of the entry (o_overrun,
//             of that VC only). Cut-through: tentative slots are reported at their flit's good
//             verdict entry; a bad or lost verdict, or a link reset or i_cut_due with the flit
//             open, asks for a rollback (o_rb_req), whose truncation (i_rb_trunc) restores fills
//             and grants; i_cut sets the fills to the cut points. Unit page, Ingress pipeline.
// Latency:    one cycle: outputs are registered at the edge where the entry advances, o_rcvd
//             counts the slots stored at that edge. An entry's check uses the grant of the
//             cycle the entry was taken in, and every slot stored before it.
// Handshakes: the entry moves when i_adv is high; stage-2 outputs hold while i_adv is low (stage
//             2 empties when i_s2_fire without i_adv); o_rcvd is a pulse. o_drop: the entry
//             leaves without advancing (the caller clears its valid). o_hold: the entry must
//             not advance (a rollback is due or running).
module gys_rx_buf_route #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned ROW_W = 512,
    parameter int unsigned RXBUF_BYTES = 32768,
    parameter int unsigned FREE_W = 3,
    localparam int unsigned SPR = ROW_W / gys_pkg::SLOT_W,
    localparam int unsigned FILL_W = (SPR > 1) ? $clog2(SPR) : 1,
    localparam int unsigned CNT_W = $clog2(SPR + 1),
    localparam int unsigned RCNT_W = gys_pkg::RX_CNT_W
) (
    // Clock, block reset and link reset (both synchronous, active low)
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_link_rst_n,
    // This end's cumulative grants per VC (gys_credit), cleared by the link reset
    input  gys_pkg::credit_t    [NUM_VCS-1:0]             i_grant_cum,
    // Receive mode: cut-through (stable while the link is up)
    input  logic                                          i_cut_thru,
    // Entry of stage 1
    input  logic                                          i_adv,
    input  logic                                          i_valid,
    input  gys_pkg::slot_tag_t  [    SPR-1:0]             i_tag,
    input  gys_pkg::entry_ctl_t                           i_ctl,
    // Stage 2 fires this cycle (it empties when stage 1 does not advance)
    input  logic                                          i_s2_fire,
    // Rollback: requested, running, truncation edge (cut-through)
    output logic                                          o_rb_req,
    output logic                                          o_hold,
    input  logic                                          i_rb_busy,
    input  logic                                          i_rb_trunc,
    // Link-reset cut: due (a link reset has been applied since the last cut), truncation edge
    // and the fill of each VC at its cut point
    input  logic                                          i_cut_due,
    input  logic                                          i_cut,
    input  logic                [NUM_VCS-1:0][FILL_W-1:0] i_cut_fill,
    // Pages returned to the free list this cycle
    input  logic                [ FREE_W-1:0]             i_freed_pages,
    // The stage-1 entry is dropped at the end of a link reset (the caller clears its valid)
    output logic                                          o_drop,
    // Entry of stage 2 (registered)
    output logic                                          o_valid,
    output logic                [NUM_VCS-1:0][   SPR-1:0] o_mask,
    output logic                [    SPR-1:0][FILL_W-1:0] o_rank,
    output logic                [NUM_VCS-1:0][FILL_W-1:0] o_fill,
    output logic                [NUM_VCS-1:0][FILL_W-1:0] o_fill_nxt,
    output logic                [NUM_VCS-1:0]             o_cmp,
    output logic                [    SPR-1:0]             o_eom,
    output logic                [    SPR-1:0]             o_poison,
    output logic                [NUM_VCS-1:0]             o_overrun,
    output logic                                          o_tent,
    output logic                                          o_verdict,
    // Slots of each VC received at the last edge (registered pulse, to gys_credit)
    output logic                [NUM_VCS-1:0][RCNT_W-1:0] o_rcvd
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned NUM_PAGES = RXBUF_BYTES / ROW_BYTES;
  localparam int unsigned MAX_CMT = (SPR < NUM_VCS) ? SPR : NUM_VCS;  // commits per entry
  localparam int unsigned UM_W = $clog2(NUM_PAGES + 1) + 1;  // signed uncommitted count
  localparam int unsigned PFX_W = $clog2(NUM_VCS + 1);
  localparam int unsigned VCI_W = gys_pkg::VC_W;

  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic signed [UM_W-1:0] um_t;
  typedef logic [PFX_W-1:0] pfx_t;
  typedef gys_pkg::credit_t credit_t;
  typedef logic [RCNT_W-1:0] rcnt_t;

  localparam um_t UM_INIT = um_t'(NUM_PAGES - MAX_CMT);
  localparam pfx_t PFX_MAX = pfx_t'(NUM_VCS);
  localparam cnt_t CNT_SPR = cnt_t'(SPR);
  localparam credit_t ROOM_SPR = credit_t'(SPR);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((SPR >= 1) && (SPR <= 8) && (SPR * gys_pkg::SLOT_W == ROW_W))) begin : g_bad_param
    $error("gys_rx_buf_route: ROW_W must be a multiple of 128 up to 1024");
  end
  if (!((NUM_VCS >= 1) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS))) begin : g_bad_vcs
    $error("gys_rx_buf_route: NUM_VCS out of range");
  end
  if (!(NUM_PAGES > 2 * MAX_CMT)) begin : g_bad_pages
    $error("gys_rx_buf_route: buffer too small for the commit margin");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic [NUM_VCS-1:0][SPR-1:0] match;  // position p holds a slot of VC v
  logic [NUM_VCS-1:0][SPR-1:0] gmatch;  // ... and the grant admits it
  fill_t [SPR-1:0] rank;
  cnt_t [NUM_VCS-1:0] allow;  // slots of VC v the grant admits in this entry
  logic [NUM_VCS-1:0] gdrop;  // a slot of the VC is beyond its grant
  cnt_t [NUM_VCS-1:0] cnt;  // admitted slots of the VC
  cnt_t [NUM_VCS-1:0] kept;  // slots of the VC stored at this edge
  cnt_t [NUM_VCS-1:0] stored;  // ... counted against the grants since the link reset
  logic [NUM_VCS-1:0] need;  // the VC's tail page fills with this entry
  logic [NUM_VCS-1:0] drop;  // no free page for the VC's filling page
  logic [NUM_VCS-1:0] cmp;
  credit_t [NUM_VCS-1:0] rcvd_r;  // slots stored since the link reset but stored_r, mod 2048
  credit_t [NUM_VCS-1:0] rcvd_nxt;
  cnt_t [NUM_VCS-1:0] stored_r;  // slots of the last entry counted against the grants
  cnt_t [NUM_VCS-1:0] stored_nxt;
  credit_t [NUM_VCS-1:0] base;  // remaining grant before this entry's stored slots
  cnt_t [NUM_VCS-1:0][SPR:0] allow_tab;  // grant check of the next entry, per stored count
  cnt_t [NUM_VCS-1:0] allow_r;  // slots the grant admits in this entry (old_r aside)
  cnt_t [NUM_VCS-1:0] allow_nxt;
  logic old_r;  // the stage-1 entry waited through a link reset cycle
  logic old_nxt;
  logic drop_old;  // ... and is still here when the link reset ends
  fill_t [NUM_VCS-1:0] fill_r;
  fill_t [NUM_VCS-1:0] fill_sum;  // (fill + count) mod SPR
  fill_t [NUM_VCS-1:0] fill_nxt;
  pfx_t um_sat_r;  // uncommitted pages less the margin, 0..NUM_VCS
  um_t um_r;
  um_t um_nxt;
  pfx_t cmt_cnt;
  pfx_t cmt_cnt_r;
  logic [FREE_W-1:0] freed_r;
  logic fire;
  pfx_t um_sat_nxt;
  logic s2_valid_r;
  logic [NUM_VCS-1:0][SPR-1:0] s2_mask_r;
  logic [NUM_VCS-1:0][SPR-1:0] s2_mask_nxt;
  fill_t [SPR-1:0] s2_rank_r;
  fill_t [NUM_VCS-1:0] s2_fill_r;
  fill_t [NUM_VCS-1:0] s2_fill_nxt_r;
  logic [NUM_VCS-1:0] s2_cmp_r;
  logic [NUM_VCS-1:0] s2_overrun_r;
  logic [SPR-1:0] s2_eom_r;
  logic [SPR-1:0] s2_eom_nxt;
  logic [SPR-1:0] s2_poison_r;
  logic [SPR-1:0] s2_poison_nxt;
  logic s2_tent_r;
  logic s2_verdict_r;
  gys_pkg::entry_ctl_t ctl;  // the entry's control, zero in store-and-forward
  logic open_r;  // a tentative entry of the open flit has passed
  logic open_nxt;
  logic tgl_r;  // flit_tgl of the open flit
  logic rst_seen_r;  // a link reset cleared the counts in the flit
  logic rst_seen_nxt;
  logic bad;  // bad verdict entry
  logic lost;  // entry of the other flit_tgl while the flit is open
  logic good_own;  // good verdict of the open flit (or of a new one)
  logic rb_need;
  logic drop_ct;  // entry leaves without its slots being admitted
  logic verdict_fire;
  rcnt_t [NUM_VCS-1:0] tcnt_r;  // tentative slots admitted in the open flit
  rcnt_t [NUM_VCS-1:0] tcnt_nxt;
  rcnt_t [NUM_VCS-1:0] rep;  // slots received at this edge
  rcnt_t [NUM_VCS-1:0] rep_r;
  credit_t [NUM_VCS-1:0] undo;  // tentative slots given back at the truncation
  fill_t [NUM_VCS-1:0] fill_ck_r;  // fills at the open flit's first entry

  // ---------------------------------------------------------------------------------------
  // Cut-through flit state and rollback requests. The entry's control is read only in
  // cut-through. A bad verdict or a lost one (a tentative entry of the other flit_tgl) with
  // the flit open, or a link reset (applied, or not yet followed by the cut) with the flit open
  // but for its own good verdict entry here, needs a rollback: the entry holds here until the
  // rollback has run. A bad verdict entry then leaves with nothing admitted, as does a tentative
  // entry during a link reset (its flit can no longer get a verdict).
  // ---------------------------------------------------------------------------------------
  assign ctl = i_cut_thru ? i_ctl : '0;
  assign bad = i_valid && ctl.tentative && ctl.verdict && !ctl.good;
  assign lost = i_valid && ctl.tentative && open_r && (ctl.flit_tgl != tgl_r);
  assign good_own = i_valid && ctl.tentative && ctl.verdict && ctl.good && !lost;
  assign rb_need = open_r && (bad || lost || ((!i_link_rst_n || i_cut_due) && !good_own));
  assign drop_ct = !rb_need && !i_rb_busy &&
      (bad || (!i_link_rst_n && i_valid && ctl.tentative && !ctl.verdict));
  assign o_rb_req = rb_need && !i_rb_busy;
  assign o_hold = rb_need || i_rb_busy;

  assign drop_old = old_r && i_link_rst_n;
  assign fire = i_adv && i_valid && !drop_old && !drop_ct;
  assign verdict_fire = fire && ctl.tentative && ctl.verdict;

  // ---------------------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_match
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      for (int unsigned p = 0; p < SPR; p++) begin
        match[v][p] = i_tag[p].valid && (i_tag[p].vc == VCI_W'(v));
      end
    end
  end

  always_comb begin : c_rank
    for (int unsigned p = 0; p < SPR; p++) begin
      rank[p] = '0;
      for (int unsigned e = 0; e < p; e++) begin
        if (i_tag[e].valid && (i_tag[e].vc == i_tag[p].vc)) begin
          rank[p] = rank[p] + fill_t'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Grant check. The remaining grant of a VC (its grant less its slots stored before this
  // entry) admits the slot of rank k when it less k is in 1..CREDIT_WINDOW: the first
  // min(room, SPR) slots pass, none when the room is above the window. allow_r is that count,
  // worked out one cycle ahead (Grant accounting, below). An entry taken before a link reset
  // that began while it waited here (old_r) belongs to the grants before that reset: it passes
  // unchecked and is not counted against the new grants.
  // ---------------------------------------------------------------------------------------
  function automatic cnt_t allow_of(credit_t room);
    if (room > gys_pkg::CREDIT_WINDOW) begin
      return '0;
    end else if (room >= ROOM_SPR) begin
      return CNT_SPR;
    end
    return cnt_t'(room);
  endfunction

  always_comb begin : c_allow
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      allow[v] = old_r ? CNT_SPR : allow_r[v];
    end
  end

  always_comb begin : c_gmatch
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      for (int unsigned p = 0; p < SPR; p++) begin
        gmatch[v][p] = match[v][p] && (cnt_t'(rank[p]) < allow[v]);
      end
      gdrop[v] = (gmatch[v] != match[v]);
    end
  end

  always_comb begin : c_count
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      int unsigned t;
      cnt[v] = '0;
      for (int unsigned p = 0; p < SPR; p++) begin
        cnt[v] = cnt[v] + cnt_t'(gmatch[v][p]);
      end
      t = int'(fill_r[v]) + int'(cnt[v]);
      need[v] = (t >= SPR);
      if (t >= SPR) t = t - SPR;
      fill_sum[v] = fill_t'(t);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Page commit, in VC order: the k-th filling page needs k+1 uncommitted pages
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_commit
    pfx_t pfx;
    pfx     = '0;
    cmt_cnt = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      drop[v]     = need[v] && (pfx >= um_sat_r);
      cmp[v]      = need[v] && !drop[v];
      pfx         = pfx + pfx_t'(need[v]);
      cmt_cnt     = cmt_cnt + pfx_t'(cmp[v]);
      fill_nxt[v] = drop[v] ? fill_r[v] : fill_sum[v];
    end
    if (!fire) begin
      cmt_cnt = '0;
    end
  end

  // Uncommitted pages less the margin: commits are subtracted one cycle late, frees added one
  // cycle late (both registered counts), so the check never commits a page that is not free.
  always_comb begin : c_um
    um_nxt = um_r - um_t'(cmt_cnt_r) + um_t'(freed_r);
    if (um_nxt <= 0) begin
      um_sat_nxt = '0;
    end else if (um_nxt >= um_t'(NUM_VCS)) begin
      um_sat_nxt = PFX_MAX;
    end else begin
      um_sat_nxt = pfx_t'(um_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      um_r      <= UM_INIT;
      um_sat_r  <= PFX_MAX;
      cmt_cnt_r <= '0;
      freed_r   <= '0;
    end else begin
      um_r      <= um_nxt;
      um_sat_r  <= um_sat_nxt;
      cmt_cnt_r <= cmt_cnt;
      freed_r   <= i_freed_pages;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Grant accounting. Order within a cycle: this entry's stored slots are counted at its
  // edge, so the next entry sees them. The next entry's room is i_grant_cum - rcvd_r -
  // stored_r - stored (plus a rollback's undo): the grant is that of the cycle the next entry
  // is taken in, so no sender can count on a newer one. Only the stored count depends on this
  // entry's decision, and it is at most SPR: base (registers and the grant only) is worked out
  // beside the decision, the check of the next entry for every stored count 0..SPR from it,
  // and the decision only selects one (allow_r). The stored count reaches rcvd_r a cycle later
  // (stored_r), so no wide add follows the decision either. The link reset clears the counts
  // and the room, as it clears G.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_stored
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      kept[v]   = (fire && !drop[v]) ? cnt[v] : '0;
      stored[v] = old_r ? '0 : kept[v];
    end
  end

  // rcvd_r counts the admitted slots, tentative ones included, so that a flit never exceeds
  // the grants; the truncation of a rollback gives the open flit's slots back (unless a link
  // reset has cleared the counts since the flit opened).
  always_comb begin : c_undo
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      undo[v] = (i_rb_trunc && !rst_seen_r) ? credit_t'(tcnt_r[v]) : '0;
    end
  end

  always_comb begin : c_base
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      credit_t gap;
      gap = i_grant_cum[v] - rcvd_r[v];
      base[v] = gap - credit_t'(stored_r[v]) + undo[v];
      for (int unsigned s = 0; s <= SPR; s++) begin
        allow_tab[v][s] = allow_of(base[v] - credit_t'(s));
      end
    end
  end

  // The stored count is the admitted count (the table's index) unless the entry does not
  // store this VC's slots: the page commit comes last, as a two-way select.
  always_comb begin : c_grant
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      cnt_t adm;
      adm = allow_tab[v][0];
      for (int unsigned s = 1; s <= SPR; s++) begin
        if (cnt[v] == cnt_t'(s)) adm = allow_tab[v][s];
      end
      if (!i_link_rst_n) begin
        rcvd_nxt[v]   = '0;
        stored_nxt[v] = '0;
        allow_nxt[v]  = '0;
      end else begin
        rcvd_nxt[v]   = rcvd_r[v] + credit_t'(stored_r[v]) - undo[v];
        stored_nxt[v] = stored[v];
        allow_nxt[v]  = (fire && !drop[v] && !old_r) ? adm : allow_tab[v][0];
      end
    end
  end

  // Tentative count and the report to gys_credit: a committed entry reports its slots at its
  // edge, a tentative one adds them to the count, a good verdict entry reports the count and
  // its own slots (at most SLOTS_PER_FLIT per VC).
  always_comb begin : c_tent
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      tcnt_nxt[v] = tcnt_r[v];
      rep[v]      = rcnt_t'(kept[v]);
      if (i_rb_trunc) begin
        tcnt_nxt[v] = '0;
      end else if (fire && ctl.tentative) begin
        if (ctl.verdict) begin
          tcnt_nxt[v] = '0;
          rep[v]      = tcnt_r[v] + rcnt_t'(kept[v]);
        end else begin
          tcnt_nxt[v] = tcnt_r[v] + rcnt_t'(kept[v]);
          rep[v]      = '0;
        end
      end
    end
  end

  always_comb begin : c_open
    open_nxt = open_r;
    if (i_rb_trunc) begin
      open_nxt = 1'b0;
    end else if (fire && ctl.tentative) begin
      open_nxt = !ctl.verdict;
    end
    rst_seen_nxt = rst_seen_r || (open_r && !i_link_rst_n);
    if (i_rb_trunc || verdict_fire) begin
      rst_seen_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r     <= 1'b0;
      tgl_r      <= 1'b0;
      rst_seen_r <= 1'b0;
      tcnt_r     <= '0;
      rep_r      <= '0;
    end else begin
      open_r     <= open_nxt;
      rst_seen_r <= rst_seen_nxt;
      tcnt_r     <= tcnt_nxt;
      rep_r      <= rep;
      if (fire && ctl.tentative) begin
        tgl_r <= ctl.flit_tgl;
      end
    end
  end

  // Link reset hazard. The credit unit counts a slot from the cycle after its report, and
  // counts the slots reported while the link reset is applied, or in the first grant round
  // after it, before it grants anything. The report is therefore made here, registered at the
  // edge that stores the slots (stage 2, which may stall, comes later), and an entry that the
  // stall keeps here through the whole link reset is dropped in the first cycle after it
  // (drop_old): its report could come at any later cycle, while the new grants count every
  // slot in the buffer. Dropped here, it has committed no page and moved no fill. The entry
  // here in a link reset cycle that does not advance is an old one.
  assign old_nxt = i_valid && !fire && !drop_ct && !i_link_rst_n;
  assign o_drop  = drop_old || drop_ct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcvd_r   <= '0;
      stored_r <= '0;
      allow_r  <= '0;
      old_r    <= 1'b0;
    end else begin
      rcvd_r   <= rcvd_nxt;
      stored_r <= stored_nxt;
      allow_r  <= allow_nxt;
      old_r    <= old_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Fill mirror and stage-2 registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (i_rb_trunc) begin
      fill_r <= fill_ck_r;
    end else if (i_cut) begin
      fill_r <= i_cut_fill;
    end else if (fire) begin
      fill_r <= fill_nxt;
    end
  end

  // Fills at the open flit's first entry: follow the fills while no flit is open.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_ck_r <= '0;
    end else if (i_cut_thru && !open_r) begin
      fill_ck_r <= fill_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (i_adv) begin
      s2_valid_r <= fire;
    end else if (i_s2_fire) begin
      s2_valid_r <= 1'b0;
    end
  end

  always_comb begin : c_s2
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      s2_mask_nxt[v] = drop[v] ? '0 : gmatch[v];
    end
    for (int unsigned p = 0; p < SPR; p++) begin
      s2_eom_nxt[p]    = i_tag[p].eom;
      s2_poison_nxt[p] = i_tag[p].poison;
    end
  end

  // Stage-2 tags: reset, so that nothing in stage 2 depends on the state before the reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_mask_r     <= '0;
      s2_fill_r     <= '0;
      s2_fill_nxt_r <= '0;
      s2_cmp_r      <= '0;
      s2_overrun_r  <= '0;
      s2_rank_r     <= '0;
      s2_eom_r      <= '0;
      s2_poison_r   <= '0;
      s2_tent_r     <= 1'b0;
      s2_verdict_r  <= 1'b0;
    end else if (i_adv) begin
      s2_mask_r     <= s2_mask_nxt;
      s2_fill_r     <= fill_r;
      s2_fill_nxt_r <= fill_nxt;
      s2_cmp_r      <= cmp;
      s2_overrun_r  <= gdrop | drop;
      s2_rank_r     <= rank;
      s2_eom_r      <= s2_eom_nxt;
      s2_poison_r   <= s2_poison_nxt;
      s2_tent_r     <= ctl.tentative;
      s2_verdict_r  <= ctl.tentative && ctl.verdict;
    end
  end

  assign o_valid    = s2_valid_r;
  assign o_mask     = s2_mask_r;
  assign o_rank     = s2_rank_r;
  assign o_fill     = s2_fill_r;
  assign o_fill_nxt = s2_fill_nxt_r;
  assign o_cmp      = s2_cmp_r;
  assign o_eom      = s2_eom_r;
  assign o_poison   = s2_poison_r;
  assign o_overrun  = s2_overrun_r;
  assign o_tent     = s2_tent_r;
  assign o_verdict  = s2_verdict_r;
  assign o_rcvd     = rep_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reference of the grant accounting: every stored slot counted at its edge, the remaining
  // grant registered whole.
  credit_t [NUM_VCS-1:0] rcvd_all;
  credit_t [NUM_VCS-1:0] room_chk_r;

  always_comb begin : c_rcvd_all
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      rcvd_all[v] = rcvd_r[v] + credit_t'(stored_r[v]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (!i_rst_n || !i_link_rst_n) begin
        room_chk_r[v] <= '0;
      end else begin
        room_chk_r[v] <= i_grant_cum[v] - rcvd_all[v] - credit_t'(stored[v]) + undo[v];
      end
    end
  end

  logic bad_vc;
  always_comb begin : c_bad_vc
    bad_vc = 1'b0;
    for (int unsigned p = 0; p < SPR; p++) begin
      if (i_tag[p].valid && (int'(i_tag[p].vc) >= NUM_VCS)) bad_vc = 1'b1;
    end
  end

  a_vc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !bad_vc)
  else $error("gys_rx_buf_route: entry with a slot of a VC at or above NUM_VCS");

  a_um_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) um_r <= UM_INIT)
  else $error("gys_rx_buf_route: more pages freed than committed");

  a_one_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> ($countones(need) <= MAX_CMT))
  else $error("gys_rx_buf_route: more filling pages than one entry can fill");

  a_old_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) old_r |-> i_valid)
  else $error("gys_rx_buf_route: entry of before the link reset lost");

  // Slots of an entry from before a link reset are stored only while the link reset is
  // applied, so their report comes at the latest in the first cycle after it.
  a_old_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fire && old_r) |-> !i_link_rst_n)
  else $error("gys_rx_buf_route: entry of before the link reset stored after it");

  // Only good verdicts pass; a rollback is asked for only with the flit open and none running.
  a_verdict_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) verdict_fire |-> ctl.good)
  else $error("gys_rx_buf_route: bad verdict entry passed");

  a_rb_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rb_req |-> open_r && !i_rb_busy)
  else $error("gys_rx_buf_route: rollback asked for with no open flit");

  a_hold_no_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> !fire)
  else $error("gys_rx_buf_route: entry advanced while a rollback is due");

  a_cut_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cut |-> !fire && !i_rb_trunc && !open_r)
  else $error("gys_rx_buf_route: cut with an entry advancing or a flit open");

  a_sf_no_tent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_cut_thru |-> (tcnt_r == '0) && !open_r)
  else $error("gys_rx_buf_route: tentative state in store-and-forward");

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk
    // The tentative count never exceeds one flit's slots.
    a_tcnt_flit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(tcnt_r[v]) <= gys_pkg::SLOTS_PER_FLIT)
    else $error("gys_rx_buf_route: VC %0d holds more tentative slots than a flit", v);

    // Slots stored since the link reset never exceed the grant: the remaining grant, and the
    // current grant less the stored count, stay within the forward window; the check selected
    // ahead is the one of the remaining grant.
    a_room_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        room_chk_r[v] <= gys_pkg::CREDIT_WINDOW)
    else $error("gys_rx_buf_route: VC %0d stored slots beyond its grant", v);

    a_allow_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) allow_r[v] == allow_of(room_chk_r[v]))
    else $error("gys_rx_buf_route: VC %0d grant check not that of its remaining grant", v);

    a_within_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_link_rst_n |-> (credit_t'(i_grant_cum[v] - rcvd_all[v]) <= gys_pkg::CREDIT_WINDOW))
    else
      $error(
          "gys_rx_buf_route: VC %0d stored %0d slots on a grant of %0d",
          v,
          rcvd_all[v],
          i_grant_cum[v]
      );

    a_stored_in_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (stored[v] != '0) |-> (credit_t'(stored[v]) <= room_chk_r[v]))
    else $error("gys_rx_buf_route: VC %0d stored more slots than its remaining grant", v);
  end
`endif

endmodule
