// gys_credit_rx: receiver-side grants of gys_credit (this end's G per VC).
//
// Function:   per VC: resident slots (received less freed; kept across a link reset), credit
//             outstanding (granted less received; cleared at link reset), the cumulative grant
//             G, and the VC's page entitlement E = reserve + pages lent from the shared pool.
//             Rule: committed slots c = resident + outstanding stay within (E - 1) * SPR, i.e.
//             ceil(c / SPR) + 1 <= E, and outstanding within the cap; since the sum of all E is
//             at most the page count, the buffer holds everything granted, page rounding and one
//             partial page per VC counted. The pool lends to VCs that deliver to the fabric:
//             freed slots earn growth credit, one page per SPR freed slots, up to BORROW_MAX
//             pages per round, only while the entitlement (not the cap) limits the VC; a VC
//             whose cap limits it returns a page per round when it has two spare.
// Latency:    a four-cycle round: sample (0), room (1), grant size (2), apply (3). Between the
//             sample and the apply the room only grows (receipts keep c, frees lower it), so a
//             grant computed from the sample is safe. The first round after a link reset grants
//             nothing: slots the buffer took before the reset and reports in it are resident
//             by the next sample. A freed slot is re-granted 4 to 8 cycles later.
// Handshakes: none. Tuning values are taken as steady; a smaller reserve or cap takes effect
//             within two rounds and never revokes credit already granted.
module gys_credit_rx #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned ROW_W = 512,
    parameter int unsigned RXBUF_BYTES = 32768,
    localparam int unsigned CNT_W = gys_pkg::RX_CNT_W
) (
    // Clock, block reset and link reset
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_link_rst_n,
    // Tuning values (reserve_pages and cap_slots of gys_pkg::credit_cfg_t)
    input  logic             [gys_cfg_pkg::MAX_VCS-1:0][      9:0] i_reserve_pages,
    input  logic             [gys_cfg_pkg::MAX_VCS-1:0][     10:0] i_cap_slots,
    // Slots written and freed in the receive buffer
    input  logic             [             NUM_VCS-1:0][CNT_W-1:0] i_rcvd_slots,
    input  logic             [             NUM_VCS-1:0][CNT_W-1:0] i_freed_slots,
    // Grants and status
    output gys_pkg::credit_t [             NUM_VCS-1:0]            o_grant_cum,
    output logic             [             NUM_VCS-1:0][     10:0] o_held_slots
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SPR = ROW_W / gys_pkg::SLOT_W;
  localparam int unsigned SH = (SPR > 1) ? $clog2(SPR) : 0;
  localparam int unsigned NUM_PAGES = RXBUF_BYTES / (ROW_W / 8);
  // The receive buffer (gys_rx_buf_route) stores a VC's slots only within its grant G, and
  // commits pages with a margin of the most pages one entry can fill (MAX_CMT), missing up to
  // NUM_VCS frees of the last cycle. Grants leave more than those pages free (COMMIT_MARGIN),
  // so a sender keeping the rule never meets the commit check. Every reserve is at least
  // GUARD_PAGES, so each VC starts with a share of the buffer whatever the tuning values.
  localparam int unsigned MAX_CMT = (SPR < NUM_VCS) ? SPR : NUM_VCS;
  localparam int unsigned COMMIT_MARGIN = 2 * MAX_CMT + 2 * NUM_VCS;
  localparam int unsigned PAGES_USABLE = NUM_PAGES - COMMIT_MARGIN;
  localparam int unsigned GUARD_PAGES = PAGES_USABLE / (2 * NUM_VCS);
  localparam int unsigned CAP_MAX = int'(gys_pkg::CREDIT_WINDOW);  // 1023 slots
  localparam int unsigned S_W = $clog2(NUM_PAGES * SPR + CAP_MAX + 1) + 2;  // signed slots
  localparam int unsigned PG_W = $clog2(NUM_PAGES + 1) + 1;  // signed pages
  localparam int unsigned SUM_W = PG_W + 4;
  localparam int unsigned BORROW_MAX = 4;  // pages one VC borrows per round
  localparam int unsigned HYST = 1;  // spare pages a capped VC keeps before returning one
  localparam int unsigned MIN_PAGES = (gys_pkg::MSG_MAX_SLOTS + SPR - 1) / SPR + 1;
  localparam int unsigned GC_MAX = BORROW_MAX * SPR;
  localparam int unsigned GC_W = $clog2(GC_MAX + SPR + 1);
  localparam int unsigned HELD_MAX = 2047;
  localparam int unsigned VCI_W = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1;

  typedef logic signed [S_W-1:0] sl_t;
  typedef logic signed [PG_W-1:0] pg_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [GC_W-1:0] gc_t;
  typedef logic [1:0] phase_t;

  localparam phase_t PH_SAMPLE = 2'd0;
  localparam phase_t PH_ROOM = 2'd1;
  localparam phase_t PH_SIZE = 2'd2;
  localparam phase_t PH_APPLY = 2'd3;
  localparam sl_t RET_MARGIN = sl_t'(SPR * (1 + HYST));
  localparam pg_t PER_VC = pg_t'(PAGES_USABLE / NUM_VCS);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  localparam bit PAGES_POW2 = gys_cfg_pkg::is_pow2(NUM_PAGES);
  localparam bit PARAMS_OK = (NUM_VCS >= 1) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS) && (SPR >= 1) &&
      (SPR <= 4) && PAGES_POW2 && (PAGES_USABLE >= NUM_VCS * MIN_PAGES) &&
      (PAGES_USABLE / NUM_VCS >= GUARD_PAGES);

  if (!PARAMS_OK) begin : g_bad_param
    $error("gys_credit_rx: buffer too small for the VCs, or ROW_W out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  phase_t                         phase_r;
  phase_t                         phase_nxt;
  logic                           first_r;  // the first round after a link reset
  logic                           first_nxt;
  logic                           apply;
  pg_t              [NUM_VCS-1:0] rsv_r;  // effective reserve, pages
  sum_t                           sumres_r;
  sum_t                           lent_tot_r;
  sum_t                           lent_tot_nxt;
  sum_t                           pool_free_r;
  logic                           all_ok_r;  // the pool can serve every borrower at once
  logic                           press_r;  // the pool is short and a VC waits to borrow
  sum_t                           fair_r;  // a VC's equal share of the pool, pages
  logic             [NUM_VCS-1:0] shrink;  // the VC holds more than its share under pressure
  pg_t              [NUM_VCS-1:0] rsv_nxt;
  sl_t              [NUM_VCS-1:0] cap_nxt;
  sum_t                           pool_free_nxt;
  logic                           all_ok_nxt;
  logic                           press_nxt;
  sum_t                           fair_nxt;
  sl_t              [NUM_VCS-1:0] c_nxt;
  sl_t              [NUM_VCS-1:0] es_nxt;
  sl_t              [NUM_VCS-1:0] capr_nxt;
  logic             [NUM_VCS-1:0] boot_nxt;
  sl_t              [NUM_VCS-1:0] room1_nxt;
  sl_t              [NUM_VCS-1:0] dl_nxt;
  logic             [NUM_VCS-1:0] lim_nxt;
  logic             [NUM_VCS-1:0] ret_ok_nxt;
  sl_t              [NUM_VCS-1:0] cap_r;  // effective cap, slots
  sl_t              [NUM_VCS-1:0] res_r;  // resident slots
  sl_t              [NUM_VCS-1:0] res_nxt;
  sl_t              [NUM_VCS-1:0] out_r;  // outstanding credit
  sl_t              [NUM_VCS-1:0] out_nxt;
  gys_pkg::credit_t [NUM_VCS-1:0] g_r;
  gys_pkg::credit_t [NUM_VCS-1:0] g_nxt;
  pg_t              [NUM_VCS-1:0] lent_r;
  pg_t              [NUM_VCS-1:0] lent_nxt;
  gc_t              [NUM_VCS-1:0] gc_r;  // growth credit: slots freed while limited
  gc_t              [NUM_VCS-1:0] gc_nxt;
  sl_t              [NUM_VCS-1:0] c_r;  // committed slots (sampled)
  sl_t              [NUM_VCS-1:0] es_r;  // slots the entitlement covers (sampled)
  sl_t              [NUM_VCS-1:0] capr_r;  // cap less outstanding (sampled)
  logic             [NUM_VCS-1:0] boot_r;  // entitlement below one longest message
  sl_t              [NUM_VCS-1:0] room1_r;
  sl_t              [NUM_VCS-1:0] capr1_r;
  sl_t              [NUM_VCS-1:0] dl_r;  // grant of this round
  logic             [NUM_VCS-1:0] lim_r;  // the entitlement limits the VC
  logic             [NUM_VCS-1:0] ret_ok_r;  // a page can go back to the pool
  logic             [NUM_VCS-1:0] cand;
  pg_t              [NUM_VCS-1:0] want;
  pg_t              [NUM_VCS-1:0] borrow;
  logic             [NUM_VCS-1:0] ret;
  logic             [NUM_VCS-1:0] b_gnt;
  logic             [  VCI_W-1:0] b_idx;
  logic                           b_valid;
  logic                           b_take;

  assign apply = (phase_r == PH_APPLY) && i_link_rst_n && !first_r;

  // ---------------------------------------------------------------------------------------
  // Round phase: held at the sample phase during link reset. The first round after it
  // applies nothing. Hazard: the buffer reports the slots it took before the link reset up to
  // the first cycle after it, and a receipt beyond the (cleared) outstanding credit raises
  // c; one in the cycles of a round's sample to its apply would not be in the sample. Reports
  // up to the first apply phase are resident at the second round's sample, whose grant is
  // the first.
  // ---------------------------------------------------------------------------------------
  assign phase_nxt = phase_r + phase_t'(1);  // two-bit count: wraps from the apply phase
  assign first_nxt = first_r && (phase_r != PH_APPLY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      phase_r <= PH_SAMPLE;
      first_r <= 1'b1;
    end else begin
      phase_r <= phase_nxt;
      first_r <= first_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tuning values: effective reserve (at least the buffer's per-VC guarantee, each VC clamped
  // to an equal share when the reserves together exceed the buffer) and cap (at most 1023)
  // ---------------------------------------------------------------------------------------
  int unsigned rsv_raw     [NUM_VCS];
  int unsigned rsv_raw_sum;
  sum_t        rsv_sum;

  always_comb begin : c_rsv_sum
    rsv_raw_sum = 0;
    rsv_sum     = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      rsv_raw[v] = (int'(i_reserve_pages[v]) < GUARD_PAGES) ? GUARD_PAGES :
          int'(i_reserve_pages[v]);
      rsv_raw_sum += rsv_raw[v];
      rsv_sum = rsv_sum + sum_t'(rsv_r[v]);
    end
  end

  always_comb begin : c_cfg
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if ((rsv_raw_sum > PAGES_USABLE) && (rsv_raw[v] > int'(PER_VC))) begin
        rsv_nxt[v] = PER_VC;
      end else begin
        rsv_nxt[v] = pg_t'(rsv_raw[v]);
      end
      cap_nxt[v] = (int'(i_cap_slots[v]) > CAP_MAX) ? sl_t'(CAP_MAX) : sl_t'(i_cap_slots[v]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_r    <= '0;
      cap_r    <= '0;
      sumres_r <= '0;
    end else begin
      rsv_r    <= rsv_nxt;
      cap_r    <= cap_nxt;
      sumres_r <= rsv_sum;
    end
  end

  // Pool state, refreshed every cycle from the reserves and the pages lent.
  always_comb begin : c_pool
    sum_t f;
    f             = sum_t'(PAGES_USABLE) - sumres_r - lent_tot_r;
    pool_free_nxt = (f < 0) ? '0 : f;
    all_ok_nxt    = (f >= sum_t'(NUM_VCS * BORROW_MAX));
    press_nxt     = (f < sum_t'(BORROW_MAX)) && (cand != '0);
    fair_nxt      = (sum_t'(PAGES_USABLE) - sumres_r) >>> $clog2(NUM_VCS);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_free_r <= '0;
      all_ok_r    <= 1'b0;
      press_r     <= 1'b0;
      fair_r      <= '0;
    end else begin
      pool_free_r <= pool_free_nxt;
      all_ok_r    <= all_ok_nxt;
      press_r     <= press_nxt;
      fair_r      <= fair_nxt;
    end
  end

  // Under pressure a VC above its equal share of the pool stops granting and gives pages back
  // as its slots drain, so a VC that has grown alone cannot keep the pool from the others.
  always_comb begin : c_shrink
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      shrink[v] = press_r && (sum_t'(lent_r[v]) > fair_r);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Counts: resident, outstanding, cumulative grant
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_counts
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      sl_t o;
      sl_t r;
      r          = res_r[v] + sl_t'(i_rcvd_slots[v]) - sl_t'(i_freed_slots[v]);
      res_nxt[v] = (r < 0) ? '0 : r;
      o          = out_r[v] + (apply ? dl_r[v] : '0) - sl_t'(i_rcvd_slots[v]);
      out_nxt[v] = (o < 0) ? '0 : o;
      g_nxt[v]   = g_r[v] + (apply ? gys_pkg::credit_t'(dl_r[v]) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r <= '0;
    end else begin
      res_r <= res_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      out_r <= '0;
      g_r   <= '0;
    end else begin
      out_r <= out_nxt;
      g_r   <= g_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Round: sample (free running), room (phase 1), grant size (phase 2)
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_sample
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      pg_t e;
      e           = rsv_r[v] + lent_r[v];
      c_nxt[v]    = res_r[v] + out_r[v];
      es_nxt[v]   = (sl_t'(e) - sl_t'(1)) <<< SH;
      capr_nxt[v] = cap_r[v] - out_r[v];
      boot_nxt[v] = (e < pg_t'(MIN_PAGES));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_r    <= '0;
      es_r   <= '0;
      capr_r <= '0;
      boot_r <= '0;
    end else begin
      c_r    <= c_nxt;
      es_r   <= es_nxt;
      capr_r <= capr_nxt;
      boot_r <= boot_nxt;
    end
  end

  always_comb begin : c_size
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      sl_t d;
      sl_t m;
      room1_nxt[v] = es_r[v] - c_r[v];
      d            = room1_r[v] - capr1_r[v];
      m            = (d < 0) ? room1_r[v] : capr1_r[v];
      if (shrink[v]) begin
        dl_nxt[v]     = '0;
        lim_nxt[v]    = 1'b0;
        ret_ok_nxt[v] = (room1_r[v] >= RET_MARGIN);
      end else begin
        dl_nxt[v]     = (m < 0) ? '0 : m;
        lim_nxt[v]    = (d < 0) && (capr1_r[v] > 0);
        ret_ok_nxt[v] = (d >= RET_MARGIN);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room1_r  <= '0;
      capr1_r  <= '0;
      dl_r     <= '0;
      lim_r    <= '0;
      ret_ok_r <= '0;
    end else begin
      if (phase_r == PH_ROOM) begin
        room1_r <= room1_nxt;
        capr1_r <= capr_r;
      end
      if (phase_r == PH_SIZE) begin
        dl_r     <= dl_nxt;
        lim_r    <= lim_nxt;
        ret_ok_r <= ret_ok_nxt;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pool: borrowing (growth credit earned by freed slots) and returns, at the apply phase
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_want
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      int unsigned k;
      k = int'(gc_r[v]) >> SH;
      if (k > BORROW_MAX) k = BORROW_MAX;
      if (boot_r[v]) k = 1;
      want[v] = pg_t'(k);
      cand[v] = lim_r[v] && (k != 0);
    end
  end

  assign b_take = apply && !all_ok_r && (pool_free_r != '0) && b_valid;

  gys_rr_arb #(
      .N(NUM_VCS)
  ) u_b_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (cand),
      .i_take     (b_take),
      .o_gnt      (b_gnt),
      .o_gnt_idx  (b_idx),
      .o_gnt_valid(b_valid)
  );

  always_comb begin : c_borrow
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      borrow[v] = '0;
      ret[v]    = apply && ret_ok_r[v] && (lent_r[v] != '0);
      if (apply && cand[v]) begin
        if (all_ok_r) begin
          borrow[v] = want[v];
        end else if (b_take && (b_idx == VCI_W'(v))) begin
          borrow[v] = (sum_t'(want[v]) > pool_free_r) ? pg_t'(pool_free_r) : want[v];
        end
      end
    end
  end

  always_comb begin : c_lent
    lent_tot_nxt = lent_tot_r;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      lent_nxt[v]  = lent_r[v] + borrow[v] - pg_t'(ret[v]);
      lent_tot_nxt = lent_tot_nxt + sum_t'(borrow[v]) - sum_t'(ret[v]);
    end
  end

  always_comb begin : c_gc
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      int unsigned g;
      g = int'(gc_r[v]) + int'(i_freed_slots[v]);
      if (g > GC_MAX) g = GC_MAX;
      if (apply) begin
        if (!lim_r[v]) begin
          g = 0;
        end else if (g >= (int'(borrow[v]) << SH)) begin
          g = g - (int'(borrow[v]) << SH);
        end else begin
          g = 0;
        end
      end
      gc_nxt[v] = gc_t'(g);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lent_r     <= '0;
      lent_tot_r <= '0;
    end else begin
      lent_r     <= lent_nxt;
      lent_tot_r <= lent_tot_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      gc_r <= '0;
    end else begin
      gc_r <= gc_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_out
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      o_grant_cum[v]  = g_r[v];
      o_held_slots[v] = (c_r[v] > sl_t'(HELD_MAX)) ? 11'(HELD_MAX) : 11'(c_r[v]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions: credit conservation
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [3:0] up_cnt_r;  // cycles since the link reset ended, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      up_cnt_r <= '0;
    end else if (up_cnt_r != '1) begin
      up_cnt_r <= up_cnt_r + 4'd1;
    end
  end

  int unsigned pages_committed;
  int unsigned pages_resident;
  int unsigned lent_sum;
  always_comb begin : c_chk_sum
    pages_committed = 0;
    pages_resident  = 0;
    lent_sum        = 0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      int unsigned c;
      c = int'(res_r[v]) + int'(out_r[v]);
      if (c != 0) pages_committed += ((c + SPR - 1) >> SH) + 1;
      pages_resident += (int'(res_r[v]) + SPR - 1) >> SH;
      lent_sum += int'(lent_r[v]);
    end
  end

  // Conservation: G = outstanding + received since the link reset (modulo 2048), less the
  // slots clipped where a receipt found no outstanding credit (slots accepted before the link
  // reset, or a sender breaking the rule, which broken_r records).
  gys_pkg::credit_t [NUM_VCS-1:0] rcvd_cum_r;
  gys_pkg::credit_t [NUM_VCS-1:0] clip_cum_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      rcvd_cum_r <= '0;
      clip_cum_r <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        sl_t o;
        o = out_r[v] + (apply ? dl_r[v] : '0) - sl_t'(i_rcvd_slots[v]);
        rcvd_cum_r[v] <= rcvd_cum_r[v] + gys_pkg::credit_t'(i_rcvd_slots[v]);
        clip_cum_r[v] <= clip_cum_r[v] + ((o < 0) ? gys_pkg::credit_t'(-o) : '0);
      end
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_cons
    a_conservation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_rst_n)
        g_r[v] == gys_pkg::credit_t'(out_r[v]) + rcvd_cum_r[v] - clip_cum_r[v])
    else $error("gys_credit_rx: VC %0d granted differs from outstanding plus received", v);
  end

  // A far end breaking the credit rule (slots received beyond the outstanding credit, the
  // first cycles after a link reset excepted, where slots accepted before it drain) is legal
  // stimulus: the buffer drops what it cannot hold (gys_rx_buf overrun). It is recorded here,
  // until the next block reset, because the fit checks below assume a sender keeping the rule.
  logic [NUM_VCS-1:0] broken_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      broken_r <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (i_link_rst_n && (up_cnt_r == '1) && (sl_t'(i_rcvd_slots[v]) > out_r[v])) begin
          broken_r[v] <= 1'b1;
        end
      end
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk
    a_freed_resident :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sl_t'(i_freed_slots[v]) <= res_r[v] + sl_t'(i_rcvd_slots[v]))
    else $error("gys_credit_rx: VC %0d freed more slots than resident", v);

    a_out_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_rst_n) out_r[v] <= cap_r[v])
    else $error("gys_credit_rx: VC %0d outstanding credit above its cap", v);
  end

  // The first round after a block or link reset grants nothing.
  a_first_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_r |-> (g_r == '0) && (out_r == '0))
  else $error("gys_credit_rx: grant in the first round after a link reset");

  a_b_gnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid |-> b_gnt[b_idx])
  else $error("gys_credit_rx: borrow grant index and one-hot grant differ");

  // Resident and granted slots always fit the buffer, page rounding counted.
  a_committed_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || (broken_r != '0))
      pages_committed <= PAGES_USABLE)
  else $error("gys_credit_rx: granted and resident slots exceed the buffer");

  a_resident_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || (broken_r != '0))
      pages_resident <= NUM_PAGES)
  else $error("gys_credit_rx: resident slots exceed the buffer");

  a_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(lent_tot_r) == lent_sum) && (int'(sumres_r) + lent_sum <= PAGES_USABLE))
  else $error("gys_credit_rx: pool lent beyond the pages not reserved");
`endif

endmodule
