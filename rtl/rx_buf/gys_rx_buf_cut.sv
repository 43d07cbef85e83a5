// gys_rx_buf_cut: link-reset cut of the receive buffer's open messages (both modes).
//
// Function:   a link reset loses the rest of every VC's open message (slots after its last
//             message end). After each link reset, once the entries taken before it are staged
//             and no flit is open (a rollback runs first), the cut removes those slots: one
//             truncation cycle (o_trunc) in which every unit cuts back to the VC's last message
//             end (stages, router fills, egress queues; o_drop: the open pages held in the page
//             list, the youngest ones) and the pages returned go to the free count (o_ret); then
//             a walk over the dropped pages, one per cycle, returns them to the free lists and
//             reads back a dropped page that also holds slots before the cut point, for its
//             VC's staging row. No search over the buffer's pages: the page list names the last
//             pages appended.
// Latency:    o_hold from the first cycle after the link reset to the end; o_busy (writer,
//             fetchers and page-list moves stopped) from the truncation cycle for 1 + n cycles
//             (n dropped pages), one more after a read-back or with no page to drop (so that
//             the router's free count, two registers behind, has the pages returned when the
//             pipeline moves again).
// Handshakes: o_hold stops stage 1 and the input; the cut starts when stage 2 is empty and no
//             rollback is due or running (i_rb_hold) and no flit is open in stage 2.
module gys_rx_buf_cut #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned NUM_PAGES = 512,
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned NPM = 1,
    parameter int unsigned DROP_W = 4,
    parameter int unsigned FREE_W = 4,
    localparam int unsigned PAGE_W = $clog2(NUM_PAGES),
    localparam int unsigned TOT_W = $clog2(NUM_PAGES + 1),
    localparam int unsigned NP_W = $clog2(NPM + 1),
    localparam int unsigned BANK_W = $clog2(NUM_BANKS)
) (
    // Clock, block reset and link reset (synchronous, active low)
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_link_rst_n,
    // Pipeline state: stage 2 holds an entry, a rollback is due or runs, a flit is open
    input  logic                                       i_s2_valid,
    input  logic                                       i_rb_hold,
    input  logic                                       i_open2,
    // Stages at the truncation: open pages not pending, boundary page to read back, open pages
    // still pending (dropped by the stage)
    input  logic [NUM_VCS-1:0][  NP_W-1:0]             i_npw,
    input  logic [NUM_VCS-1:0]                         i_rbk,
    input  logic [NUM_VCS-1:0][       1:0]             i_npp,
    // Page lists: pages held, last page appended and the pages before it, youngest first
    input  logic [NUM_VCS-1:0][ TOT_W-1:0]             i_total,
    input  logic [NUM_VCS-1:0][PAGE_W-1:0]             i_tail,
    input  logic [NUM_VCS-1:0][   NPM-1:0][PAGE_W-1:0] i_prev,
    // Sequence: due (to the router), hold of stage 1, busy (freeze), truncation edge
    output logic                                       o_due,
    output logic                                       o_hold,
    output logic                                       o_busy,
    output logic                                       o_trunc,
    // Truncation: pages each VC drops from its list; pages returned to the free count
    output logic [NUM_VCS-1:0][DROP_W-1:0]             o_drop,
    output logic [ FREE_W-1:0]                         o_ret,
    // Walk: a dropped page back to the free list; its read-back and the staging load after it
    output logic                                       o_free_valid,
    output logic [ PAGE_W-1:0]                         o_free_page,
    output logic                                       o_bk_rd,
    output logic [ PAGE_W-1:0]                         o_bk_rd_page,
    output logic [NUM_VCS-1:0]                         o_rbk_ld,
    output logic [ BANK_W-1:0]                         o_rbk_bank
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned VCI_W = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1;
  localparam int unsigned K_W = (NPM > 1) ? $clog2(NPM) : 1;

  typedef enum logic [1:0] {
    CT_IDLE  = 2'd0,  // no cut
    CT_TRUNC = 2'd1,  // truncation edge of every unit
    CT_WALK  = 2'd2,  // dropped pages, one per cycle
    CT_END   = 2'd3   // frozen once more: a read-back's load, the free count settles
  } cut_state_e;

  typedef logic [NUM_VCS-1:0] vvec_t;
  typedef logic [DROP_W-1:0] dcnt_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [K_W-1:0] k_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_VCS >= 1) && (NPM >= 1) && (NPM < 2 ** DROP_W) && gys_cfg_pkg::is_pow2(
          NUM_BANKS
      ))) begin : g_bad_param
    $error("gys_rx_buf_cut: NPM or NUM_BANKS out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  cut_state_e st_r;
  cut_state_e st_nxt;
  logic due_r;  // a link reset was applied since the last cut
  logic go;
  dcnt_t [NUM_VCS-1:0] drop;
  vvec_t work_r;  // VCs with dropped pages left to walk
  vvec_t work_nxt;
  vvec_t rbk_r;  // ... whose oldest dropped page is read back
  dcnt_t [NUM_VCS-1:0] nd_r;  // pages dropped per VC
  page_t [NUM_VCS-1:0][NPM-1:0] pg_r;  // dropped pages, youngest first
  k_t k_r;  // page of the current VC in the walk
  logic [VCI_W-1:0] cur;  // VC walked this cycle: the lowest with work left
  logic cur_last;  // its last dropped page
  logic rd_now;
  vvec_t rbk_ld_r;
  logic [BANK_W-1:0] rbk_bank_r;

  // ---------------------------------------------------------------------------------------
  // Start: after a link reset, with stage 2 empty, no rollback due or running, no flit open
  // ---------------------------------------------------------------------------------------
  assign go = due_r && i_link_rst_n && (st_r == CT_IDLE) && !i_s2_valid && !i_rb_hold && !i_open2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r <= 1'b0;
    end else if (!i_link_rst_n) begin
      due_r <= 1'b1;
    end else if (go) begin
      due_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Truncation: each VC drops its open pages that its list still holds (the youngest: a page
  // egress copied or read holds no place in the list and was freed already)
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_drop
    int unsigned t;
    t = 0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      drop[v] = (TOT_W'(i_npw[v]) > i_total[v]) ? dcnt_t'(i_total[v]) : dcnt_t'(i_npw[v]);
      t = t + int'(drop[v]) + int'(i_npp[v]);
    end
    o_ret = FREE_W'(t);
  end

  // Dropped pages and the read-back: latched at the truncation, before the lists move on. The
  // boundary page is the oldest open page; it is held (and so dropped) only if every open page
  // not pending is.
  always_ff @(posedge i_clk) begin
    if (st_r == CT_TRUNC) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        pg_r[v][0] <= i_tail[v];
        for (int unsigned j = 1; j < NPM; j++) pg_r[v][j] <= i_prev[v][j-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nd_r  <= '0;
      rbk_r <= '0;
    end else if (st_r == CT_TRUNC) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        nd_r[v]  <= drop[v];
        rbk_r[v] <= i_rbk[v] && (drop[v] != '0) && (drop[v] == dcnt_t'(i_npw[v]));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Walk: the lowest VC with work, its pages youngest first; the read-back with the last one
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_cur
    cur = '0;
    for (int v = NUM_VCS - 1; v >= 0; v--) begin
      if (work_r[v]) cur = VCI_W'(v);
    end
    cur_last = (dcnt_t'(k_r) + dcnt_t'(1) >= nd_r[cur]);
  end

  assign rd_now = (st_r == CT_WALK) && cur_last && rbk_r[cur];

  always_comb begin : c_work
    work_nxt = work_r;
    if (st_r == CT_TRUNC) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) work_nxt[v] = (drop[v] != '0);
    end else if ((st_r == CT_WALK) && cur_last) begin
      work_nxt[cur] = 1'b0;
    end
  end

  always_comb begin : c_st
    st_nxt = st_r;
    case (st_r)
      CT_IDLE:  if (go) st_nxt = CT_TRUNC;
      CT_TRUNC: st_nxt = (work_nxt != '0) ? CT_WALK : CT_END;
      CT_WALK:  if (work_nxt == '0) st_nxt = rd_now ? CT_END : CT_IDLE;
      default:  st_nxt = CT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_r       <= CT_IDLE;
      work_r     <= '0;
      k_r        <= '0;
      rbk_ld_r   <= '0;
      rbk_bank_r <= '0;
    end else begin
      st_r   <= st_nxt;
      work_r <= work_nxt;
      if ((st_r == CT_WALK) && !cur_last) begin
        k_r <= k_r + k_t'(1);
      end else begin
        k_r <= '0;
      end
      rbk_ld_r <= '0;
      if (rd_now) begin
        rbk_ld_r[cur] <= 1'b1;
        rbk_bank_r    <= o_bk_rd_page[BANK_W-1:0];
      end
    end
  end

  assign o_due        = due_r;
  assign o_hold       = (due_r && i_link_rst_n) || (st_r != CT_IDLE);
  assign o_busy       = (st_r != CT_IDLE);
  assign o_trunc      = (st_r == CT_TRUNC);
  assign o_drop       = drop;
  assign o_free_valid = (st_r == CT_WALK);
  assign o_free_page  = pg_r[cur][k_r];
  assign o_bk_rd      = rd_now;
  assign o_bk_rd_page = pg_r[cur][k_r];
  assign o_rbk_ld     = rbk_ld_r;
  assign o_rbk_bank   = rbk_bank_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_walk_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (st_r == CT_WALK) |-> (work_r != '0))
  else $error("gys_rx_buf_cut: walk with no page left");

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk
    a_npw_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (st_r == CT_TRUNC) |-> int'(i_npw[v]) + int'(i_npp[v]) <= NPM)
    else $error("gys_rx_buf_cut: VC %0d open message over more pages than it fills", v);
  end

  // The cut, its start cycle, the truncation and the last read-back's load included, lasts at
  // most NUM_VCS * NPM + 3 cycles.
  int unsigned len_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_r <= 0;
    end else if (go) begin
      len_r <= 1;
    end else if (o_busy) begin
      len_r <= len_r + 1;
    end
  end

  a_cut_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy |-> (len_r + 1 <= NUM_VCS * NPM + 3))
  else $error("gys_rx_buf_cut: cut longer than its bound");
`endif

endmodule
