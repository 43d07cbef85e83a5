// gys_rx_buf_plist: per-VC page lists of the receive buffer.
//
// Function:   each VC's written pages form a chain in write order: head and tail registers per
//             VC and a next-page link RAM (one link per page). The chain feeds a short per-VC
//             queue of page numbers (HQ_DEPTH, flops) that the egress fetcher reads, so the
//             fetcher never waits for a link read: a chain of one page moves to the queue
//             without a link read (any number of VCs per cycle), a longer one needs its next
//             link, one link read per cycle, round robin over the VCs; one VC alone moves one
//             page per cycle. Cut-through: i_freeze stops the moves during a rollback; its
//             truncation edge (i_trunc) removes the i_drop youngest pages of each VC, first from
//             the chain, whose tail goes back to the last page appended before the open flit's
//             first tentative page, then from the head queue. Link-reset cut (i_cut): the same
//             for the i_cut_drop youngest pages, the tail going back through a history of the
//             last NPM tails (o_tail and o_prev name the pages removed).
// Latency:    a page appended in cycle t can be in the queue at t+1 and popped from t+2.
// Handshakes: one append per cycle (i_app_valid); o_hq_valid/i_hq_pop is a first-word
//             fall-through queue per VC. o_empty: the VC has no written page not yet popped.
//             o_total: pages of the VC in the chain and the head queue.
module gys_rx_buf_plist #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned NUM_PAGES = 512,
    parameter int unsigned DROP_W = 4,
    parameter int unsigned NPM = 1,
    localparam int unsigned PAGE_W = $clog2(NUM_PAGES),
    localparam int unsigned TOT_W = $clog2(NUM_PAGES + 1),
    localparam int unsigned VCI_W = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1
) (
    // Clock and reset
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Append of a written page
    input  logic                                       i_app_valid,
    input  logic [  VCI_W-1:0]                         i_app_vc,
    input  logic [ PAGE_W-1:0]                         i_app_page,
    // Head queues to the egress fetchers
    output logic [NUM_VCS-1:0]                         o_hq_valid,
    output logic [NUM_VCS-1:0][PAGE_W-1:0]             o_hq_page,
    input  logic [NUM_VCS-1:0]                         i_hq_pop,
    output logic [NUM_VCS-1:0]                         o_empty,
    // Rollback (cut-through): moves stopped, truncation edge, pages to remove, the VC has
    // tentative pages appended (tail checkpoint held), pages held per VC
    input  logic                                       i_freeze,
    input  logic                                       i_trunc,
    input  logic [NUM_VCS-1:0][DROP_W-1:0]             i_drop,
    input  logic [NUM_VCS-1:0]                         i_tent_any,
    output logic [NUM_VCS-1:0][ TOT_W-1:0]             o_total,
    // Link-reset cut: truncation edge, pages to remove; the last page appended per VC and the
    // NPM pages appended before it, youngest first
    input  logic                                       i_cut,
    input  logic [NUM_VCS-1:0][DROP_W-1:0]             i_cut_drop,
    output logic [NUM_VCS-1:0][PAGE_W-1:0]             o_tail,
    output logic [NUM_VCS-1:0][   NPM-1:0][PAGE_W-1:0] o_prev
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned HQ_DEPTH = 4;
  localparam int unsigned HQ_PTR_W = $clog2(HQ_DEPTH);
  localparam int unsigned HQ_LVL_W = $clog2(HQ_DEPTH + 1);
  localparam int unsigned CNT_W = $clog2(NUM_PAGES + 1);

  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [NUM_VCS-1:0] vvec_t;
  typedef logic [HQ_PTR_W-1:0] hptr_t;
  typedef logic [HQ_LVL_W-1:0] hlvl_t;

  localparam cnt_t CNT_ONE = cnt_t'(1);
  localparam hlvl_t HQ_FULL = hlvl_t'(HQ_DEPTH);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_VCS >= 1) && (NUM_PAGES >= 4) && gys_cfg_pkg::is_pow2(NUM_PAGES))) begin : g_bad_param
    $error("gys_rx_buf_plist: NUM_PAGES must be a power of two, at least 4");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  cnt_t [NUM_VCS-1:0] cnt_r;  // pages in the chain, head included
  cnt_t [NUM_VCS-1:0] cnt_nxt;
  page_t [NUM_VCS-1:0] head_r;
  page_t [NUM_VCS-1:0] head_nxt;
  page_t [NUM_VCS-1:0] tail_r;
  page_t [NUM_VCS-1:0] tail_nxt;
  vvec_t head_we;  // head register load: link return or append to an empty chain
  vvec_t tail_we;
  vvec_t head_ok_r;  // head_r holds the head (clear while its link read is out)
  vvec_t head_ok_nxt;
  logic lrd_r;  // a link read is out, for VC lrd_vc_r
  logic [VCI_W-1:0] lrd_vc_r;
  page_t link_rdata;
  page_t [NUM_VCS-1:0] head_eff;  // head this cycle (register or returning link)
  vvec_t head_avail;
  vvec_t hq_ready;
  vvec_t can_move;
  vvec_t need_link;  // chain longer than one page
  vvec_t mv_free;  // moves without a link read
  vvec_t lk_gnt;
  logic [VCI_W-1:0] lk_idx;
  logic lk_valid;
  vvec_t move;
  logic lwr_en;
  page_t lwr_addr;
  hlvl_t [NUM_VCS-1:0] hq_level;
  page_t [NUM_VCS-1:0] tail_ck_r;  // last page appended before the open flit's first tentative
  page_t [NUM_VCS-1:0][NPM-1:0] prev_r;  // tails before the last appends, youngest first
  page_t [NUM_VCS-1:0][NPM-1:0] prev_ck_r;
  page_t [NUM_VCS-1:0][NPM-1:0] prev_nxt;
  vvec_t prev_we;
  logic trunc;  // rollback truncation or link-reset cut
  logic [NUM_VCS-1:0][DROP_W-1:0] drop;
  cnt_t [NUM_VCS-1:0] drop_ch;  // pages removed from the chain at the truncation
  hlvl_t [NUM_VCS-1:0] drop_hq;  // ... and from the head queue

  // History entry of the tail before the d youngest pages (d from 1 to NPM).
  function automatic int unsigned prev_idx(logic [DROP_W-1:0] d);
    return (d > 1 && int'(d) <= NPM) ? int'(d) - 1 : 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Moves from the chain to the head queue
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_head
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      head_avail[v] = head_ok_r[v] || (lrd_r && (lrd_vc_r == VCI_W'(v)));
      head_eff[v]   = head_ok_r[v] ? head_r[v] : link_rdata;
      can_move[v]   = (cnt_r[v] != '0) && head_avail[v] && hq_ready[v] && !i_freeze;
      need_link[v]  = (cnt_r[v] > CNT_ONE);
      mv_free[v]    = can_move[v] && !need_link[v];
    end
  end

  gys_rr_arb #(
      .N(NUM_VCS)
  ) u_lk_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (can_move & need_link),
      .i_take     (lk_valid),
      .o_gnt      (lk_gnt),
      .o_gnt_idx  (lk_idx),
      .o_gnt_valid(lk_valid)
  );

  assign move = mv_free | lk_gnt;

  // ---------------------------------------------------------------------------------------
  // Chain state
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_chain
    lwr_en   = 1'b0;
    lwr_addr = tail_r[i_app_vc];
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      logic app;
      cnt_t left;
      app            = i_app_valid && (i_app_vc == VCI_W'(v));
      left           = cnt_r[v] - cnt_t'(move[v]);
      cnt_nxt[v]     = left + cnt_t'(app);
      head_nxt[v]    = head_eff[v];
      head_ok_nxt[v] = head_avail[v];
      head_we[v]     = head_avail[v] && !head_ok_r[v];
      tail_nxt[v]    = i_app_page;
      tail_we[v]     = app;
      if (lk_gnt[v]) begin
        // The next head comes from the link read issued now.
        head_ok_nxt[v] = 1'b0;
      end else if (mv_free[v]) begin
        head_ok_nxt[v] = 1'b0;
      end
      if (app) begin
        if (left == '0) begin
          head_nxt[v]    = i_app_page;
          head_ok_nxt[v] = 1'b1;
          head_we[v]     = 1'b1;
        end else begin
          lwr_en = 1'b1;
        end
      end
      // Truncation: no move or append comes with it. The head stays (it is older than every
      // page removed); the tail goes back to the checkpoint (rollback) or to the page appended
      // before the removed ones (cut; meaningless when the chain empties).
      if (trunc && (drop_ch[v] != '0)) begin
        cnt_nxt[v]  = cnt_r[v] - drop_ch[v];
        tail_nxt[v] = i_cut ? prev_r[v][prev_idx(drop[v])] : tail_ck_r[v];
        tail_we[v]  = 1'b1;
      end
    end
  end

  // Tail history: shifts at each append; the rollback restores its checkpoint, the cut moves it
  // by the pages removed (the entries shifted in from beyond NPM are never used: a later cut
  // removes only pages appended after this one).
  always_comb begin : c_prev
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      prev_nxt[v] = prev_r[v];
      prev_we[v]  = 1'b0;
      if (i_app_valid && (i_app_vc == VCI_W'(v))) begin
        prev_nxt[v][0] = tail_r[v];
        for (int unsigned j = 1; j < NPM; j++) prev_nxt[v][j] = prev_r[v][j-1];
        prev_we[v] = 1'b1;
      end
      if (i_trunc) begin
        prev_nxt[v] = prev_ck_r[v];
        prev_we[v]  = 1'b1;
      end else if (i_cut && (drop[v] != '0)) begin
        for (int unsigned j = 0; j < NPM; j++) begin
          if (j + int'(drop[v]) < NPM) prev_nxt[v][j] = prev_r[v][j+int'(drop[v])];
        end
        prev_we[v] = 1'b1;
      end
    end
  end

  assign trunc = i_trunc || i_cut;
  assign drop  = i_cut ? i_cut_drop : i_drop;

  always_comb begin : c_drop
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      cnt_t d;
      d = cnt_t'(drop[v]);
      drop_ch[v] = (d > cnt_r[v]) ? cnt_r[v] : d;
      drop_hq[v] = hlvl_t'(d - drop_ch[v]);
      o_total[v] = TOT_W'(cnt_r[v]) + TOT_W'(hq_level[v]);
    end
  end

  // Tail checkpoint: follows the tail (and its history) while the VC has no tentative page
  // appended, so at the first one it holds the tail before it.
  always_ff @(posedge i_clk) begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (!i_tent_any[v]) begin
        tail_ck_r[v] <= tail_r[v];
        prev_ck_r[v] <= prev_r[v];
      end
    end
  end

  // Tail history: datapath like the tail, meaningful for the pages the chain counts.
  always_ff @(posedge i_clk) begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (prev_we[v]) prev_r[v] <= prev_nxt[v];
    end
  end

  assign o_tail = tail_r;
  assign o_prev = prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r     <= '0;
      head_ok_r <= '0;
      lrd_r     <= 1'b0;
      lrd_vc_r  <= '0;
    end else begin
      cnt_r     <= cnt_nxt;
      head_ok_r <= head_ok_nxt;
      lrd_r     <= lk_valid;
      lrd_vc_r  <= lk_idx;
    end
  end

  // Page numbers: datapath, meaningful while the chain count says so.
  always_ff @(posedge i_clk) begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (head_we[v]) head_r[v] <= head_nxt[v];
      if (tail_we[v]) tail_r[v] <= tail_nxt[v];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Link RAM: link[p] is the page after p in its VC's chain
  // ---------------------------------------------------------------------------------------
  gys_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(NUM_PAGES)
  ) u_link (
      .i_clk    (i_clk),
      .i_wr_en  (lwr_en),
      .i_wr_addr(lwr_addr),
      .i_wr_data(i_app_page),
      .i_rd_en  (lk_valid),
      .i_rd_addr(head_eff[lk_idx]),
      .o_rd_data(link_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Head queues
  // ---------------------------------------------------------------------------------------
  // Per VC a first-word fall-through queue of HQ_DEPTH page numbers (flops); the truncation
  // removes its youngest entries. Full means not ready, whatever the pop (as gys_fifo).
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_hq
    page_t hq_mem_r[HQ_DEPTH];
    hptr_t hq_rp_r;
    hlvl_t hq_lvl_r;
    hlvl_t hq_lvl_nxt;
    logic hq_push;
    logic hq_pop;
    hptr_t hq_wp;

    assign hq_ready[v] = (hq_lvl_r != HQ_FULL);
    assign o_hq_valid[v] = (hq_lvl_r != '0);
    assign hq_push = move[v] && hq_ready[v];
    assign hq_pop = i_hq_pop[v] && o_hq_valid[v];
    assign hq_wp = hq_rp_r + hptr_t'(hq_lvl_r);

    always_comb begin : c_hq_lvl
      hq_lvl_nxt = hq_lvl_r + hlvl_t'(hq_push) - hlvl_t'(hq_pop);
      if (trunc) begin
        hq_lvl_nxt = hq_lvl_r - drop_hq[v];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hq_rp_r  <= '0;
        hq_lvl_r <= '0;
      end else begin
        hq_lvl_r <= hq_lvl_nxt;
        if (hq_pop) begin
          hq_rp_r <= hq_rp_r + hptr_t'(1);
        end
      end
    end

    // Page numbers: datapath, read only below the level.
    always_ff @(posedge i_clk) begin
      if (hq_push) begin
        hq_mem_r[hq_wp] <= head_eff[v];
      end
    end

    assign o_hq_page[v] = hq_mem_r[hq_rp_r];
    assign hq_level[v]  = hq_lvl_r;
    assign o_empty[v]   = (cnt_r[v] == '0) && !o_hq_valid[v];
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_move_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (move & ~hq_ready) == '0)
  else $error("gys_rx_buf_plist: move into a full head queue");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_hq_pop & ~o_hq_valid) == '0)
  else $error("gys_rx_buf_plist: pop of an empty head queue");

  a_lrd_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lk_gnt))
  else $error("gys_rx_buf_plist: two link reads in one cycle");

  a_cnt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_app_valid |-> (cnt_r[i_app_vc] < cnt_t'(NUM_PAGES)))
  else $error("gys_rx_buf_plist: chain longer than the buffer");

  a_trunc_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trunc |-> !i_app_valid && (move == '0) && (i_hq_pop == '0) && !(i_trunc && i_cut))
  else $error("gys_rx_buf_plist: truncation with an append, a move or a pop");

  // A head that is not held in the register is always coming back from the link RAM.
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk
    a_hq_level :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(hq_level[v]) <= HQ_DEPTH)
    else $error("gys_rx_buf_plist: head queue level out of range");

    a_drop_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        trunc |-> int'(drop[v]) <= int'(o_total[v]) && (!i_cut || int'(drop[v]) <= NPM))
    else $error("gys_rx_buf_plist: VC %0d truncated by more pages than it holds", v);

    a_head_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (cnt_r[v] != '0) && !head_ok_r[v] |-> lrd_r && (lrd_vc_r == VCI_W'(v)))
    else $error("gys_rx_buf_plist: chain head lost");
  end
`endif

endmodule
