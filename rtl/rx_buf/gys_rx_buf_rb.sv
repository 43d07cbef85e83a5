// gys_rx_buf_rb: rollback sequencer and page log of the receive buffer in cut-through.
//
// Function:   logs every page the bank writer writes with tentative slots of the open flit (VC,
//             page number and its rank among the VC's tentative pages; at most NUM_PAGES_FLIT,
//             the most pages one flit can fill) and counts them per VC; a commit clears the
//             log. A rollback (i_start, in the cycle the last entry of the open flit leaves
//             stage 2) runs as: one truncation cycle (o_trunc), in which every unit cuts its
//             tentative state back and each VC drops its min(logged, held) youngest pages
//             from its page list (o_drop: a logged page not in the list was read, and freed,
//             by egress), then the walk of the log, one entry per cycle, that returns the
//             dropped pages to the free list (o_free_*). No loop or search over the buffer's
//             pages: the log holds the pages the flit took.
// Latency:    o_busy from the cycle after i_start for 1 + max(n, 1) cycles (n pages logged):
//             with the i_start cycle at most NUM_PAGES_FLIT + 2 cycles; o_ret (pages the
//             rollback returns, for the free count) at the truncation cycle.
// Handshakes: i_start only while not busy and with no commit; no append while busy (the writer
//             is stopped by o_busy).
module gys_rx_buf_rb #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned NUM_PAGES = 512,
    parameter int unsigned LOG_DEPTH = 10,
    localparam int unsigned PAGE_W = $clog2(NUM_PAGES),
    localparam int unsigned TOT_W = $clog2(NUM_PAGES + 1),
    localparam int unsigned DROP_W = $clog2(LOG_DEPTH + 1),
    localparam int unsigned VCI_W = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1
) (
    // Clock and reset
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Commit of the open flit; start of a rollback
    input  logic                           i_commit,
    input  logic                           i_start,
    // Pages written (bank writer); o_tent_any: the VC has a tentative page logged
    input  logic                           i_app_valid,
    input  logic [  VCI_W-1:0]             i_app_vc,
    input  logic [ PAGE_W-1:0]             i_app_page,
    input  logic                           i_app_tent,
    output logic [NUM_VCS-1:0]             o_tent_any,
    // Page lists: pages held per VC; pages to drop at the truncation
    input  logic [NUM_VCS-1:0][ TOT_W-1:0] i_total,
    output logic [NUM_VCS-1:0][DROP_W-1:0] o_drop,
    output logic [ DROP_W-1:0]             o_ret,
    // Sequence: rollback running, truncation cycle
    output logic                           o_busy,
    output logic                           o_trunc,
    // Page walk: a dropped page back to the free list
    output logic                           o_free_valid,
    output logic [ PAGE_W-1:0]             o_free_page
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned IDX_W = (LOG_DEPTH > 1) ? $clog2(LOG_DEPTH) : 1;

  typedef enum logic [1:0] {
    RB_IDLE  = 2'd0,  // no rollback
    RB_TRUNC = 2'd1,  // truncation edge of every unit
    RB_WALK  = 2'd2   // log walk, one entry per cycle
  } rb_state_e;

  typedef logic [DROP_W-1:0] dcnt_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [VCI_W-1:0] vci_t;

  typedef struct packed {
    vci_t  vc;
    page_t page;
    dcnt_t rank;  // tentative pages of the VC logged before it
  } log_t;

  localparam dcnt_t DEPTH_END = dcnt_t'(LOG_DEPTH);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_VCS >= 1) && (LOG_DEPTH >= 1) && (NUM_PAGES >= 2 * LOG_DEPTH))) begin : g_bad_param
    $error("gys_rx_buf_rb: LOG_DEPTH out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  rb_state_e                 st_r;
  rb_state_e                 st_nxt;
  log_t      [LOG_DEPTH-1:0] log_r;
  dcnt_t                     n_r;  // entries logged
  dcnt_t                     n_nxt;
  dcnt_t     [  NUM_VCS-1:0] ta_r;  // tentative pages logged per VC
  dcnt_t     [  NUM_VCS-1:0] ta_nxt;
  dcnt_t     [  NUM_VCS-1:0] th_r;  // ranks below this were read by egress
  dcnt_t     [  NUM_VCS-1:0] drop;
  idx_t                      wi_r;  // walk index
  logic                      log_app;
  logic                      walk_last;
  log_t                      cur;

  assign log_app = i_app_valid && i_app_tent && !i_commit;

  // ---------------------------------------------------------------------------------------
  // Page log and per-VC counts
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_log
    n_nxt  = n_r;
    ta_nxt = ta_r;
    if (i_commit || (st_r == RB_TRUNC)) begin
      ta_nxt = '0;
    end else if (log_app) begin
      ta_nxt[i_app_vc] = ta_r[i_app_vc] + dcnt_t'(1);
    end
    if (i_commit || ((st_r == RB_WALK) && walk_last)) begin
      n_nxt = '0;
    end else if (log_app) begin
      n_nxt = n_r + dcnt_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_r  <= '0;
      ta_r <= '0;
    end else begin
      n_r  <= n_nxt;
      ta_r <= ta_nxt;
    end
  end

  // Log entries: datapath, read only below the count.
  always_ff @(posedge i_clk) begin
    if (log_app) begin
      log_r[idx_t'(n_r)] <= '{vc: i_app_vc, page: i_app_page, rank: ta_r[i_app_vc]};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Truncation: each VC drops the youngest of its logged pages that its list still holds
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_drop
    o_ret = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      drop[v] = (TOT_W'(ta_r[v]) > i_total[v]) ? dcnt_t'(i_total[v]) : ta_r[v];
      o_ret   = o_ret + drop[v];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      th_r <= '0;
    end else if (st_r == RB_TRUNC) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        th_r[v] <= ta_r[v] - drop[v];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sequence: truncation, then the walk (at least one cycle, so that the free count has
  // taken the returned pages when stage 1 moves again)
  // ---------------------------------------------------------------------------------------
  assign walk_last = (dcnt_t'(wi_r) + dcnt_t'(1) >= n_r);

  always_comb begin : c_st
    st_nxt = st_r;
    case (st_r)
      RB_IDLE:  if (i_start) st_nxt = RB_TRUNC;
      RB_TRUNC: st_nxt = RB_WALK;
      RB_WALK:  if (walk_last) st_nxt = RB_IDLE;
      default:  st_nxt = RB_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_r <= RB_IDLE;
      wi_r <= '0;
    end else begin
      st_r <= st_nxt;
      if (st_r == RB_WALK) begin
        wi_r <= wi_r + idx_t'(1);
      end else begin
        wi_r <= '0;
      end
    end
  end

  assign cur          = log_r[wi_r];
  assign o_busy       = (st_r != RB_IDLE);
  assign o_trunc      = (st_r == RB_TRUNC);
  assign o_drop       = drop;
  assign o_free_valid = (st_r == RB_WALK) && (dcnt_t'(wi_r) < n_r) && (cur.rank >= th_r[cur.vc]);
  assign o_free_page  = cur.page;

  always_comb begin : c_tent_any
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      o_tent_any[v] = (ta_r[v] != '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_app |-> (n_r < DEPTH_END))
  else $error("gys_rx_buf_rb: more tentative pages than one flit can fill");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy && !i_commit)
  else $error("gys_rx_buf_rb: rollback started while one runs or with a commit");

  a_no_app_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> !i_app_valid)
  else $error("gys_rx_buf_rb: page written during a rollback");

  // Rollback length: the i_start cycle and the busy cycles, at most NUM_PAGES_FLIT + 2.
  int unsigned len_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_r <= 0;
    end else if (i_start) begin
      len_r <= 1;
    end else if (o_busy) begin
      len_r <= len_r + 1;
    end
  end

  a_rb_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> (len_r + 1 <= LOG_DEPTH + 2))
  else $error("gys_rx_buf_rb: rollback longer than NUM_PAGES_FLIT + 2 cycles");

  // The walk returns exactly the pages the truncation dropped.
  int unsigned ret_r;
  int unsigned freed_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_r   <= 0;
      freed_r <= 0;
    end else if (o_trunc) begin
      ret_r   <= int'(o_ret);
      freed_r <= 0;
    end else if (o_free_valid) begin
      freed_r <= freed_r + 1;
    end
  end

  a_walk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (st_r == RB_WALK) && walk_last |=> (freed_r == ret_r))
  else $error("gys_rx_buf_rb: page walk freed %0d pages, %0d dropped", freed_r, ret_r);
`endif

endmodule
