// fv_credit_rx: formal harness of gys_credit_rx, the receiver's grants (SymbiYosys,
// credit_rx.sby).
//
// Reference counts from the ports, per VC: resident slots (received less freed, kept across a
// link reset) and outstanding credit (the cumulative grant o_grant_cum less the slots received
// since the link reset, modulo 2048). Properties: the committed slots of all VCs (resident plus
// outstanding) fit the usable pages with page rounding and one partial page per VC counted,
// the rule of the unit page: sum over the VCs holding slots of ceil(c / SPR) + 1 <= USABLE;
// the resident slots fit the buffer; the outstanding credit never exceeds the VC's cap.
// Assumptions (interface rules of the unit): the reset is asserted in the first cycle; the
// tuning values are steady (the unit page: "Tuning values are taken as steady"); the buffer
// reports a slot received only within the outstanding credit (a sender keeping the rule and
// the buffer's grant check), and during a link reset and in the LATE_CYCLES cycles after it
// only slots still outstanding from before it (slots the buffer accepted before the reset and
// reports late: gys_rx_buf reports them up to the first cycle after it, the credit unit counts
// them up to its first apply phase); it frees only resident slots. Slots outstanding from
// before a link reset and not reported by then are never reported.
module fv_credit_rx #(
    parameter  int unsigned NUM_VCS     = 2,
    parameter  int unsigned ROW_W       = 128,
    parameter  int unsigned RXBUF_BYTES = 2048,
    localparam int unsigned CNT_W       = $clog2(ROW_W / 128 + 1)
) (
    // Clock and resets
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic                                       i_link_rst_n,
    // Free inputs of the receiver side
    input logic [gys_cfg_pkg::MAX_VCS-1:0][      9:0] i_reserve_pages,
    input logic [gys_cfg_pkg::MAX_VCS-1:0][     10:0] i_cap_slots,
    input logic [             NUM_VCS-1:0][CNT_W-1:0] i_rcvd_slots,
    input logic [             NUM_VCS-1:0][CNT_W-1:0] i_freed_slots
);

  import gys_pkg::*;

  localparam int unsigned SPR = ROW_W / SLOT_W;
  localparam int unsigned SH = (SPR > 1) ? $clog2(SPR) : 0;
  localparam int unsigned NUM_PAGES = RXBUF_BYTES / (ROW_W / 8);
  localparam int unsigned MAX_CMT = (SPR < NUM_VCS) ? SPR : NUM_VCS;
  localparam int unsigned USABLE = NUM_PAGES - (2 * MAX_CMT + 2 * NUM_VCS);
  localparam int unsigned W = 16;  // wide enough for every sum below
  localparam int unsigned LATE_CYCLES = 4;  // the first grant round after a link reset

  typedef logic [W-1:0] n_t;
  typedef logic signed [W-1:0] s_t;

  localparam s_t RET_MARGIN = s_t'(2 * SPR);
  localparam s_t BORROW_ALL = s_t'(4 * NUM_VCS);  // pool pages that serve every borrower

  credit_t [NUM_VCS-1:0] grant_cum;
  logic init_r = 1'b1;  // first cycle (formal initial value)
  logic [gys_cfg_pkg::MAX_VCS-1:0][9:0] rsv_cfg_r;  // tuning values of the first cycle
  logic [gys_cfg_pkg::MAX_VCS-1:0][10:0] cap_cfg_r;
  logic link_up_q;  // the link was up in the previous cycle
  logic [2:0] rel_r;  // cycles since the link reset ended, saturating at LATE_CYCLES
  logic late;  // a report of slots from before the link reset may come (reset or after it)
  logic trk_q;  // old_r holds the slots outstanding from before the link reset
  n_t [NUM_VCS-1:0] res_r;  // resident slots
  credit_t [NUM_VCS-1:0] rcvd_cum_r;  // slots received since the link reset
  n_t [NUM_VCS-1:0] out;  // outstanding credit
  n_t [NUM_VCS-1:0] old_r;  // slots outstanding from before a link reset
  n_t [NUM_VCS-1:0] old;
  n_t [NUM_VCS-1:0] cap;  // effective cap
  n_t [NUM_VCS-1:0] cmt;  // committed slots, as the unit counts them
  n_t pages_cmt;
  n_t pages_res;
  logic [1:0] age_r;  // cycles since the block reset, saturating at 3
  s_t [NUM_VCS-1:0] h_c;  // the unit's committed slots (resident + outstanding)
  s_t [NUM_VCS-1:0] h_es;  // slots the entitlement covers, (E - 1) * SPR
  s_t [NUM_VCS-1:0] h_capr;  // cap less outstanding
  s_t [NUM_VCS-1:0] h_c0_r;  // the three at the sample phase of the round
  s_t [NUM_VCS-1:0] h_es0_r;
  s_t [NUM_VCS-1:0] h_capr0_r;
  s_t h_lent_sum;

  // The unit takes counts of gys_pkg::RX_CNT_W bits (a cut-through commit reports up to a
  // flit's slots at once); the proof drives at most SPR per cycle, as store-and-forward does.
  logic [NUM_VCS-1:0][RX_CNT_W-1:0] rcvd_dut;
  logic [NUM_VCS-1:0][RX_CNT_W-1:0] freed_dut;

  always_comb begin : c_dut_counts
    for (int v = 0; v < NUM_VCS; v++) begin
      rcvd_dut[v]  = RX_CNT_W'(i_rcvd_slots[v]);
      freed_dut[v] = RX_CNT_W'(i_freed_slots[v]);
    end
  end

  gys_credit_rx #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_rst_n   (i_link_rst_n),
      .i_reserve_pages(i_reserve_pages),
      .i_cap_slots    (i_cap_slots),
      .i_rcvd_slots   (rcvd_dut),
      .i_freed_slots  (freed_dut),
      .o_grant_cum    (grant_cum),
      .o_held_slots   ()
  );

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (init_r) begin
      rsv_cfg_r <= i_reserve_pages;
      cap_cfg_r <= i_cap_slots;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------------------
  assign late = !i_link_rst_n || (rel_r < 3'(LATE_CYCLES));

  always_comb begin : c_ref
    pages_cmt = '0;
    pages_res = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      out[v] = n_t'(credit_t'(grant_cum[v] - rcvd_cum_r[v]));
      // Outstanding from before the link reset: taken in its first cycle.
      old[v] = trk_q ? old_r[v] : out[v];
      cmt[v] = res_r[v] + (late ? old[v] : out[v]);
      cap[v] = (int'(i_cap_slots[v]) > 1023) ? n_t'(1023) : n_t'(i_cap_slots[v]);
      if (cmt[v] != '0) pages_cmt += ((cmt[v] + n_t'(SPR - 1)) >> SH) + n_t'(1);
      pages_res += (res_r[v] + n_t'(SPR - 1)) >> SH;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r     <= '0;
      old_r     <= '0;
      link_up_q <= 1'b0;
      trk_q     <= 1'b0;
    end else begin
      link_up_q <= i_link_rst_n;
      trk_q     <= late;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        res_r[v] <= res_r[v] + n_t'(i_rcvd_slots[v]) - n_t'(i_freed_slots[v]);
        old_r[v] <= late ? old[v] - n_t'(i_rcvd_slots[v]) : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      rel_r <= '0;
    end else if (rel_r != 3'(LATE_CYCLES)) begin
      rel_r <= rel_r + 3'd1;
    end
  end

  // Slots received since the link reset: the late reports of older slots are not among them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      rcvd_cum_r <= '0;
    end else if (!late) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        rcvd_cum_r[v] <= rcvd_cum_r[v] + credit_t'(i_rcvd_slots[v]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------------------
  always_comb begin : m_reset_first
    assume (!init_r || !i_rst_n);
  end

  always_comb begin : m_cfg_steady
    assume (init_r || ((i_reserve_pages == rsv_cfg_r) && (i_cap_slots == cap_cfg_r)));
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    always_comb begin : m_rcvd_granted
      assume (!i_rst_n || (n_t'(i_rcvd_slots[v]) <= (late ? old[v] : out[v])));
    end

    always_comb begin : m_freed_resident
      assume (!i_rst_n || (n_t'(i_freed_slots[v]) <= res_r[v] + n_t'(i_rcvd_slots[v])));
    end

    // -------------------------------------------------------------------------------------
    // Properties
    // -------------------------------------------------------------------------------------
    always_comb begin : a_out_cap
      assert (!i_rst_n || (out[v] <= cap[v]));
    end
  end

  always_comb begin : a_committed_fit
    assert (!i_rst_n || (pages_cmt <= n_t'(USABLE)));
  end

  always_comb begin : a_resident_fit
    assert (!i_rst_n || (pages_res <= n_t'(NUM_PAGES)));
  end

  // ---------------------------------------------------------------------------------------
  // Invariants over the internal state, for the induction step (proved as well): the round
  // of the unit page. The unit's counts are the reference counts; committed slots stay within
  // the entitlement; from the sample phase on, committed slots only fall and room and cap
  // headroom only grow until the apply; the room, grant and return flag of each phase are
  // those of the sample; the pool never lends beyond the pages not reserved.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_h
    h_lent_sum = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      h_c[v] = s_t'(u_dut.res_r[v]) + s_t'(u_dut.out_r[v]);
      h_es[v] = (s_t'(u_dut.rsv_r[v]) + s_t'(u_dut.lent_r[v]) - s_t'(1)) <<< SH;
      h_capr[v] = s_t'(u_dut.cap_r[v]) - s_t'(u_dut.out_r[v]);
      h_lent_sum += s_t'(u_dut.lent_r[v]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (age_r != 2'd3) begin
      age_r <= age_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (u_dut.phase_r == 2'd0) begin
      h_c0_r    <= h_c;
      h_es0_r   <= h_es;
      h_capr0_r <= h_capr;
    end
  end

  always_comb begin : a_h_start
    assert (!i_rst_n || (age_r == 2'd3) ||
                   ((u_dut.phase_r <= age_r) && (u_dut.lent_r == '0) && (u_dut.out_r == '0) &&
                    (u_dut.lent_tot_r == '0)));
  end

  always_comb begin : a_h_age0
    assert (!i_rst_n || (age_r != 2'd0) ||
                   ((u_dut.cap_r == '0) && (u_dut.rsv_r == '0) && (u_dut.res_r == '0) &&
                    (u_dut.sumres_r == '0) && (u_dut.phase_r == '0)));
  end

  // The round advances only while the link is up.
  always_comb begin : a_h_phase
    assert (!i_rst_n || (age_r == 2'd0) || (u_dut.phase_r == 2'd0) || link_up_q);
  end

  // The first round after a block or link reset covers the late reports and grants nothing.
  always_comb begin : a_h_first
    assert (!i_rst_n || ((rel_r <= 3'(LATE_CYCLES)) &&
                         (u_dut.first_r == (rel_r < 3'(LATE_CYCLES))) &&
                         ((rel_r >= 3'(LATE_CYCLES)) || (u_dut.phase_r == rel_r[1:0])) &&
                         (!u_dut.first_r || ((u_dut.g_r == '0) && (u_dut.out_r == '0)))));
  end

  always_comb begin : a_h_rsv
    assert (!i_rst_n || (age_r == 2'd0) || (u_dut.rsv_r == u_dut.rsv_nxt));
  end

  always_comb begin : a_h_sumres
    assert (!i_rst_n || (age_r < 2'd2) || (u_dut.sumres_r == u_dut.rsv_sum));
  end

  always_comb begin : a_h_lent
    assert (!i_rst_n || ((s_t'(u_dut.lent_tot_r) == h_lent_sum) &&
                   ((age_r < 2'd2) || (s_t'(u_dut.sumres_r) + h_lent_sum <= s_t'(USABLE)))));
  end

  always_comb begin : a_h_pool
    assert (!i_rst_n || (age_r != 2'd3) || (u_dut.phase_r != 2'd3) ||
                   ((s_t'(u_dut.pool_free_r) == s_t'(USABLE) - s_t'(u_dut.sumres_r) - h_lent_sum)
                    && (u_dut.all_ok_r == (s_t'(USABLE) - s_t'(u_dut.sumres_r) - h_lent_sum >=
                                           BORROW_ALL))));
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_h
    always_comb begin : a_h_counts
      assert (!i_rst_n || ((s_t'(u_dut.res_r[v]) == s_t'(res_r[v])) &&
                     (s_t'(u_dut.out_r[v]) == s_t'(out[v])) && (u_dut.g_r[v] == grant_cum[v]) &&
                     (u_dut.lent_r[v] >= 0) && ((age_r == 2'd0) ||
                                                (s_t'(u_dut.cap_r[v]) == s_t'(cap[v])))));
    end

    always_comb begin : a_h_bounds
      assert (!i_rst_n || ((u_dut.res_r[v] >= 0) && (old_r[v] <= n_t'(1023))));
    end

    // The sample of the round is in range: committed slots, entitlement and cap headroom.
    always_comb begin : a_h_snap
      assert (!i_rst_n || (u_dut.phase_r == 2'd0) ||
              ((h_c0_r[v] >= 0) && (h_c0_r[v] <= s_t'(NUM_PAGES * SPR + 1023)) &&
               (h_es0_r[v] >= -s_t'(SPR)) && (h_es0_r[v] <= s_t'(USABLE * SPR)) &&
               (h_capr0_r[v] >= 0) && (h_capr0_r[v] <= s_t'(1023))));
    end

    always_comb begin : a_h_within
      assert (!i_rst_n || (cmt[v] == '0) || (s_t'(cmt[v]) <= h_es[v]));
    end

    // A late report in the first round may raise the committed slots; that round grants
    // nothing.
    always_comb begin : a_h_monotone
      assert (!i_rst_n || (u_dut.phase_r == 2'd0) || u_dut.first_r ||
                     ((h_c[v] <= h_c0_r[v]) && (h_es[v] >= h_es0_r[v]) &&
                      (h_capr[v] >= h_capr0_r[v])));
    end

    always_comb begin : a_h_sample
      assert (!i_rst_n || (u_dut.phase_r != 2'd1) ||
                     ((s_t'(u_dut.c_r[v]) == h_c0_r[v]) && (s_t'(u_dut.es_r[v]) == h_es0_r[v]) &&
                      (s_t'(u_dut.capr_r[v]) == h_capr0_r[v])));
    end

    always_comb begin : a_h_room
      assert (!i_rst_n || (u_dut.phase_r != 2'd2) ||
                     ((s_t'(u_dut.room1_r[v]) == h_es0_r[v] - h_c0_r[v]) &&
                      (s_t'(u_dut.capr1_r[v]) == h_capr0_r[v])));
    end

    always_comb begin : a_h_size
      assert (!i_rst_n || (u_dut.phase_r != 2'd3) ||
                     ((u_dut.dl_r[v] >= 0) && ((u_dut.dl_r[v] == 0) ||
                      ((s_t'(u_dut.dl_r[v]) <= h_es0_r[v] - h_c0_r[v]) &&
                       (s_t'(u_dut.dl_r[v]) <= h_capr0_r[v]))) &&
                      (!u_dut.ret_ok_r[v] ||
                       (h_es0_r[v] - h_c0_r[v] - s_t'(u_dut.dl_r[v]) >= RET_MARGIN))));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------------------
  c_granted :
  cover property (@(posedge i_clk) i_rst_n && (grant_cum[0] != '0) && (grant_cum[NUM_VCS-1] != '0));

  c_link_reset_late :
  cover property (@(posedge i_clk) i_rst_n && !i_link_rst_n && (old[0] != '0) &&
                  (i_rcvd_slots[0] != '0));

  // A slot from before the link reset reported after it has ended.
  c_after_reset_late :
  cover property (@(posedge i_clk) i_rst_n && i_link_rst_n && trk_q && (old[0] != '0) &&
                  (i_rcvd_slots[0] != '0));

  c_regrant :
  cover property (@(posedge i_clk) i_rst_n && (res_r[0] != '0) && (i_freed_slots[0] != '0) &&
                  (out[0] != '0) && (rcvd_cum_r[0] != '0));

  // The entitlement fully committed: the fit bound is met with equality.
  c_at_limit :
  cover property (@(posedge i_clk) i_rst_n && (cmt[0] != '0) && (s_t'(cmt[0]) == h_es[0]));

  // A page lent from the pool.
  c_borrow :
  cover property (@(posedge i_clk) i_rst_n && (u_dut.lent_r[0] != '0));

endmodule
