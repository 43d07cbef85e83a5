// gys_rx_buf_bank: page RAM banks (single port: one access per bank per cycle), their schedule.
//
// Function:   page p lives in bank p mod NUM_BANKS at index p / NUM_BANKS. Reads come first:
//             each bank grants one of the VCs that ask for one of its pages (round robin).
//             The writer takes one full page per cycle from the VCs' pending queues (round
//             robin, full queues first, skipping a VC whose egress copies its pending page) and
//             writes it to a bank that no VC reads this cycle and that has a free page (round
//             robin over banks); the page comes from that bank's free list and is appended to
//             the VC's page list. A page read is freed into its bank's list in the same cycle
//             (its data leaves on o_rdata the next cycle, before the page can be rewritten). If
//             every bank with a free page is being read, the write waits; the cycle after a
//             write waited, it takes its bank regardless of readers, whose reads wait one cycle.
//             Cut-through: i_freeze stops the writer during a rollback, whose page walk returns
//             the open flit's unread pages through i_rb_free (no read is made meanwhile);
//             o_app_tent marks a written page that holds tentative slots. The link-reset cut reads
//             a page back (i_bk_rd, banks idle; its data on o_rdata the next cycle, no free).
// Latency:    read data on o_rdata[bank] the cycle after the grant (held until the next read of
//             that bank); a written page is appended to its list at the write edge.
// Handshakes: i_rd_req/o_rd_gnt per VC (request held until granted); o_pend_pop pops a VC's
//             pending queue in the cycle of the write.
module gys_rx_buf_bank #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned ROW_W = 512,
    parameter int unsigned RXBUF_BYTES = 32768,
    parameter int unsigned NUM_BANKS = 4,
    localparam int unsigned SPR = ROW_W / gys_pkg::SLOT_W,
    localparam int unsigned PREC_W = SPR * (gys_pkg::SLOT_W + 2),
    localparam int unsigned NUM_PAGES = RXBUF_BYTES / (ROW_W / 8),
    localparam int unsigned PAGE_W = $clog2(NUM_PAGES),
    parameter int unsigned FREE_W = $clog2(NUM_BANKS + NUM_VCS + 1),
    localparam int unsigned VCI_W = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1
) (
    // Clock and reset
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Pending full pages of each VC
    input  logic [  NUM_VCS-1:0]             i_pend_valid,
    input  logic [  NUM_VCS-1:0]             i_pend_full,
    input  logic [  NUM_VCS-1:0][PREC_W-1:0] i_pend_data,
    input  logic [  NUM_VCS-1:0]             i_pend_take,
    input  logic [  NUM_VCS-1:0]             i_pend_tent,
    output logic [  NUM_VCS-1:0]             o_pend_pop,
    // Append of the written page to its VC's page list
    output logic                             o_app_valid,
    output logic [    VCI_W-1:0]             o_app_vc,
    output logic [   PAGE_W-1:0]             o_app_page,
    output logic                             o_app_tent,
    // Page reads of the egress fetchers
    input  logic [  NUM_VCS-1:0]             i_rd_req,
    input  logic [  NUM_VCS-1:0][PAGE_W-1:0] i_rd_page,
    output logic [  NUM_VCS-1:0]             o_rd_gnt,
    output logic [NUM_BANKS-1:0][PREC_W-1:0] o_rdata,
    // Pages returned to the free list by reads this cycle
    output logic [   FREE_W-1:0]             o_freed_pages,
    // Rollback (cut-through): writer stopped, page returned by the page walk
    input  logic                             i_freeze,
    input  logic                             i_rb_free,
    input  logic [   PAGE_W-1:0]             i_rb_free_page,
    // Link-reset cut: read-back of a page (writer and readers stopped)
    input  logic                             i_bk_rd,
    input  logic [   PAGE_W-1:0]             i_bk_rd_page
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BANK_DEPTH = NUM_PAGES / NUM_BANKS;
  localparam int unsigned IDX_W = $clog2(BANK_DEPTH);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [NUM_BANKS-1:0] bvec_t;
  typedef logic [NUM_VCS-1:0] vvec_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  localparam bit BANKS_POW2 = gys_cfg_pkg::is_pow2(NUM_BANKS);
  localparam bit PAGES_POW2 = gys_cfg_pkg::is_pow2(NUM_PAGES);
  localparam bit PARAMS_OK = BANKS_POW2 && (NUM_BANKS >= 2) && (BANK_DEPTH >= 2) && PAGES_POW2;

  if (!PARAMS_OK) begin : g_bad_param
    $error("gys_rx_buf_bank: need a power-of-two page count and two or more banks");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  bvec_t                            has_free;
  idx_t  [NUM_BANKS-1:0]            free_idx;
  bvec_t                            busy;  // some VC asks to read the bank
  bvec_t                            wb_req;
  bvec_t                            wb_gnt;
  bank_t                            wb_idx;
  logic                             wb_valid;
  vvec_t                            wv_req;
  vvec_t                            wv_gnt;
  logic  [    VCI_W-1:0]            wv_idx;
  logic                             wv_valid;
  logic                             wr_fire;
  logic                             starve_r;  // a write waited last cycle
  logic                             starve_nxt;
  logic  [   PREC_W-1:0]            wr_data;
  bvec_t                            rd_fire;
  idx_t  [NUM_BANKS-1:0]            rd_idx;
  vvec_t [NUM_BANKS-1:0]            rb_gnt;
  logic  [NUM_BANKS-1:0]            rb_valid;
  vvec_t [NUM_BANKS-1:0]            rb_req;
  logic  [NUM_BANKS-1:0][VCI_W-1:0] rb_idx;
  bvec_t                            fl_free;  // frees into the free list: reads, page walk
  idx_t  [NUM_BANKS-1:0]            fl_idx;
  bvec_t                            walk_free;

  // ---------------------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------------------
  gys_rx_buf_free #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_free (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_has_free(has_free),
      .o_page_idx(free_idx),
      .i_alloc   (wr_fire ? wb_gnt : '0),
      .i_free    (fl_free),
      .i_free_idx(fl_idx)
  );

  // The page walk of a rollback runs while no read is made, so each bank takes one free.
  always_comb begin : c_fl_free
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      walk_free[b] = i_rb_free && (i_rb_free_page[BANK_W-1:0] == bank_t'(b));
      fl_free[b]   = rd_fire[b] || walk_free[b];
      fl_idx[b]    = walk_free[b] ? i_rb_free_page[PAGE_W-1:BANK_W] : rd_idx[b];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read requests per bank
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_rd_req
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        rb_req[b][v] = i_rd_req[v] && (i_rd_page[v][BANK_W-1:0] == bank_t'(b));
      end
      busy[b] = (rb_req[b] != '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Writer: VC choice (full pending queues first), then bank choice
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_wv_req
    vvec_t full;
    vvec_t avail;
    avail  = i_freeze ? '0 : (i_pend_valid & ~i_pend_take);
    full   = avail & i_pend_full;
    wv_req = (full != '0) ? full : avail;
  end

  gys_rr_arb #(
      .N(NUM_VCS)
  ) u_wv_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (wv_req),
      .i_take     (wr_fire),
      .o_gnt      (wv_gnt),
      .o_gnt_idx  (wv_idx),
      .o_gnt_valid(wv_valid)
  );

  assign wb_req = has_free & (starve_r ? '1 : ~busy);

  gys_rr_arb #(
      .N(NUM_BANKS)
  ) u_wb_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (wb_req),
      .i_take     (wr_fire),
      .o_gnt      (wb_gnt),
      .o_gnt_idx  (wb_idx),
      .o_gnt_valid(wb_valid)
  );

  assign wr_fire = wv_valid && wb_valid;

  always_comb begin : c_wr_data
    wr_data = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      wr_data |= wv_gnt[v] ? i_pend_data[v] : '0;
    end
  end

  assign starve_nxt = (wv_req != '0) && !wr_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_r <= 1'b0;
    end else begin
      starve_r <= starve_nxt;
    end
  end

  assign o_pend_pop  = wr_fire ? wv_gnt : '0;
  assign o_app_valid = wr_fire;
  assign o_app_vc    = wv_idx;
  assign o_app_page  = {free_idx[wb_idx], wb_idx};
  assign o_app_tent  = |(wv_gnt & i_pend_tent);

  // ---------------------------------------------------------------------------------------
  // Banks: read arbiter and RAM
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic wr_here;
    logic bk_here;
    idx_t addr;

    assign wr_here = wr_fire && wb_gnt[b];
    assign bk_here = i_bk_rd && (i_bk_rd_page[BANK_W-1:0] == bank_t'(b));

    gys_rr_arb #(
        .N(NUM_VCS)
    ) u_rb_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (rb_req[b]),
        .i_take     (rd_fire[b]),
        .o_gnt      (rb_gnt[b]),
        .o_gnt_idx  (rb_idx[b]),
        .o_gnt_valid(rb_valid[b])
    );

    assign rd_fire[b] = rb_valid[b] && !wr_here;

    assign rd_idx[b] = i_rd_page[rb_idx[b]][PAGE_W-1:BANK_W];

    assign addr = wr_here ? free_idx[b] : (bk_here ? i_bk_rd_page[PAGE_W-1:BANK_W] : rd_idx[b]);

    gys_ram_sp #(
        .WIDTH(PREC_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_req  (wr_here || rd_fire[b] || bk_here),
        .i_we   (wr_here),
        .i_addr (addr),
        .i_wdata(wr_data),
        .o_rdata(o_rdata[b])
    );
  end

  always_comb begin : c_rd_gnt
    o_rd_gnt = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      o_rd_gnt |= rd_fire[b] ? rb_gnt[b] : '0;
    end
  end

  always_comb begin : c_freed
    o_freed_pages = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      o_freed_pages = o_freed_pages + FREE_W'(rd_fire[b]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_wr_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pend_pop))
  else $error("gys_rx_buf_bank: more than one page written in a cycle");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pend_pop & ~i_pend_valid) == '0)
  else $error("gys_rx_buf_bank: pop of an empty pending queue");

  a_gnt_to_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_gnt & ~i_rd_req) == '0)
  else $error("gys_rx_buf_bank: read grant without a request");

  a_rd_wr_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_fire & (wr_fire ? wb_gnt : '0)) == '0)
  else $error("gys_rx_buf_bank: bank read and written in one cycle");

  a_walk_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_fire & walk_free) == '0)
  else $error("gys_rx_buf_bank: page walk free and read of one bank in a cycle");

  a_freeze_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_freeze |-> !wr_fire && (rd_fire == '0))
  else $error("gys_rx_buf_bank: write or read during a rollback");

  a_bk_rd_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bk_rd |-> i_freeze)
  else $error("gys_rx_buf_bank: read-back with the writer or readers running");

  // The writer waits at most one cycle in a row for a bank while a page is free somewhere.
  a_wr_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      starve_r && (wv_req != '0) && (has_free != '0) |-> wr_fire)
  else $error("gys_rx_buf_bank: writer waited two cycles with a free page");
`endif

endmodule
