// gys_rx_buf: shared receive buffer, message reassembly and per-VC AXI4-Stream egress.
//
// Function:   RXBUF_BYTES of pages of one row (SPR slots) on NUM_BANKS single-port RAM banks.
//             Ingress: input register, router (grant check, page commit, overrun), per-VC
//             tail-page staging, bank writer, page lists; egress per VC: fetcher, slot queue,
//             realigner, beat register. A VC holding n slots uses at most ceil(n/SPR) pages.
//             Cut-through (i_cut_thru): a TLAST beat leaves once its end is committed; a bad or
//             lost verdict or a link reset with the flit open rolls every VC back (the abort
//             beat ends a begun message). The link reset clears the grant counts; the buffer
//             keeps its whole messages, not the entries offered in it or held in the router
//             through all of it, nor the open messages, which the cut after it drops.
// Latency:    accepting edge to o_m_tvalid: 5 cycles (end in the tail page, staging copy), 8 to
//             9 (one page read). Cut-through: good verdict entry accepted to the TVALID of a
//             TLAST beat waiting for it: 2 cycles.
// Handshakes: i_slot_valid/o_slot_ready (AXI rules; the link reset may withdraw an offered
//             entry). o_slot_ready, from flops through a few gates, is low while a full pending
//             queue would take a page, while a rollback is due or runs (at most NUM_PAGES_FLIT
//             + 2 cycles), and from a link reset's end until the cut is done (3 cycles, at most
//             NUM_VCS x NPM + 3). AXI4-Stream masters per VC, independent. Registered pulses:
//             o_rcvd_slots, o_freed_slots (cut-through: a message's, at its good TLAST), events.
module gys_rx_buf #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned ROW_W = 512,
    parameter int unsigned RXBUF_BYTES = 32768
) (
    // Clock, block reset and link reset (both synchronous, active low, core clock)
    input  logic                                                                   i_clk,
    input  logic                                                                   i_rst_n,
    input  logic                                                                   i_link_rst_n,
    // This end's cumulative grants per VC (gys_credit o_grant_cum)
    input  gys_pkg::credit_t    [              NUM_VCS-1:0]                        i_grant_cum,
    // Slots from the lane-to-core FIFO
    input  logic                                                                   i_slot_valid,
    output logic                                                                   o_slot_ready,
    input  gys_pkg::slot_tag_t  [ROW_W/gys_pkg::SLOT_W-1:0]                        i_slot_tag,
    input  logic                [ROW_W/gys_pkg::SLOT_W-1:0][  gys_pkg::SLOT_W-1:0] i_slot_data,
    input  gys_pkg::entry_ctl_t                                                    i_slot_ctl,
    // Receive mode: cut-through egress rules (stable while the link is up)
    input  logic                                                                   i_cut_thru,
    // Fabric egress: AXI4-Stream master per VC
    output logic                [              NUM_VCS-1:0]                        o_m_tvalid,
    input  logic                [              NUM_VCS-1:0]                        i_m_tready,
    output logic                [              NUM_VCS-1:0][            ROW_W-1:0] o_m_tdata,
    output logic                [              NUM_VCS-1:0][          ROW_W/8-1:0] o_m_tkeep,
    output logic                [              NUM_VCS-1:0]                        o_m_tlast,
    output logic                [              NUM_VCS-1:0]                        o_m_tuser,
    // Credit accounting to gys_credit
    output logic                [              NUM_VCS-1:0][gys_pkg::RX_CNT_W-1:0] o_rcvd_slots,
    output logic                [              NUM_VCS-1:0][gys_pkg::RX_CNT_W-1:0] o_freed_slots,
    // Events
    output logic                [              NUM_VCS-1:0]                        o_evt_msg_out,
    output logic                [              NUM_VCS-1:0]                        o_evt_overrun,
    output logic                [              NUM_VCS-1:0]                        o_evt_len_err,
    output logic                [              NUM_VCS-1:0]                        o_evt_abort
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SLOT_W = gys_pkg::SLOT_W;
  localparam int unsigned SPR = ROW_W / SLOT_W;
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned NUM_PAGES = RXBUF_BYTES / ROW_BYTES;
  localparam int unsigned PAGE_W = $clog2(NUM_PAGES);
  localparam int unsigned NUM_BANKS = 4;
  // Most pages one flit can fill (cut-through page): the page log depth and rollback bound.
  localparam int unsigned NUM_PAGES_FLIT = (gys_pkg::SLOTS_PER_FLIT + NUM_VCS * (SPR - 1) +
      SPR - 1) / SPR;
  // Most pushed pages holding slots of one VC's open message (at most four slots after an end).
  localparam int unsigned NPM = (SPR + gys_pkg::MSG_MAX_SLOTS - 2) / SPR;
  localparam int unsigned NP_W = $clog2(NPM + 1);
  // Pages returned in a cycle: reads and bypasses, a rollback's tentative pages, or the open
  // messages' pages at a link-reset cut.
  localparam int unsigned FREE_MAX0 = (NUM_BANKS + NUM_VCS > NUM_PAGES_FLIT) ?
      NUM_BANKS + NUM_VCS : NUM_PAGES_FLIT;
  localparam int unsigned FREE_MAX = (FREE_MAX0 > NUM_VCS * NPM) ? FREE_MAX0 : NUM_VCS * NPM;
  localparam int unsigned FREE_W = $clog2(FREE_MAX + 1);
  localparam int unsigned DROP_W = $clog2(NUM_PAGES_FLIT + 1);
  localparam int unsigned TOT_W = $clog2(NUM_PAGES + 1);
  localparam int unsigned SEQ_W = $clog2(NUM_PAGES * SPR) + 2;  // per-VC slot counts
  localparam int unsigned FILL_W = (SPR > 1) ? $clog2(SPR) : 1;
  localparam int unsigned CNT_W = $clog2(SPR + 1);
  localparam int unsigned SREC_W = SLOT_W + 2;
  localparam int unsigned PREC_W = SPR * SREC_W;
  localparam int unsigned VCI_W = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1;
  localparam int unsigned LEN_W = gys_pkg::MSG_SLOTS_W;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned FR_W = $clog2(
      ((SPR > gys_pkg::MSG_MAX_SLOTS) ? SPR : gys_pkg::MSG_MAX_SLOTS) + gys_pkg::MSG_MAX_SLOTS
  );

  typedef logic [NUM_VCS-1:0] vvec_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  // Lanes, replay, trace, counter and deskew values are not parameters of this unit: legal
  // stand-ins are passed for them.
  localparam bit CFG_OK = gys_cfg_pkg::params_ok(
      ROW_W / 64, NUM_VCS, ROW_W, 64, RXBUF_BYTES, 64, 8, 16
  );
  // The egress freed count (a message or beat and a cut's open message) has the report's width.
  localparam bit PARAMS_OK = CFG_OK && (NUM_PAGES >= 8 * NUM_BANKS) && (FR_W == gys_pkg::RX_CNT_W);

  if (!PARAMS_OK) begin : g_bad_param
    $error("gys_rx_buf: NUM_VCS, ROW_W or RXBUF_BYTES out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic adv;  // stage 1 advances
  logic stall;
  logic hold;  // a rollback is due or runs
  logic rb_req;
  logic rb_start;
  logic rb_busy;
  logic rb_trunc;
  logic rb_free;
  logic [PAGE_W-1:0] rb_free_page;
  logic [DROP_W-1:0] rb_ret;
  logic [NUM_VCS-1:0][DROP_W-1:0] rb_drop;
  logic [NUM_VCS-1:0][TOT_W-1:0] pl_total;
  vvec_t tent_any;
  gys_pkg::entry_ctl_t in_ctl_r;
  logic s2_tent;  // tentative, not a verdict
  logic s2_verdict;  // good verdict entry
  logic s2_commit;
  logic open2_r;  // flit open in stage 2
  logic app_tent;
  vvec_t pend_tent;
  logic [NUM_VCS-1:0][1:0] pend_tcnt;
  logic [NUM_VCS-1:0][SEQ_W-1:0] st_seq;
  logic [NUM_VCS-1:0][SEQ_W-1:0] cp_seq;
  logic [NUM_VCS-1:0][FILL_W-1:0] cp_fill;
  vvec_t vt;
  vvec_t ends_tent;
  logic [FREE_W-1:0] rb_ret_all;
  logic in_valid_r;
  gys_pkg::slot_tag_t [SPR-1:0] in_tag_r;
  logic [SPR-1:0][SLOT_W-1:0] in_data_r;
  logic [SPR-1:0][SLOT_W-1:0] s2_data_r;
  logic s2_valid;
  logic [NUM_VCS-1:0][SPR-1:0] s2_mask;
  logic [SPR-1:0][FILL_W-1:0] s2_rank;
  logic [NUM_VCS-1:0][FILL_W-1:0] s2_fill;
  logic [NUM_VCS-1:0][FILL_W-1:0] s2_fill_nxt;
  vvec_t s2_cmp;
  logic [SPR-1:0] s2_eom;
  logic [SPR-1:0] s2_poison;
  vvec_t s2_overrun;
  logic s2_fire;
  logic s2_tent_r;
  logic in_drop;
  logic [NUM_VCS-1:0][gys_pkg::RX_CNT_W-1:0] rcvd_row;
  logic [NUM_VCS-1:0][FR_W-1:0] freed_beat;
  vvec_t overrun_r;
  vvec_t overrun_nxt;
  logic [FREE_W-1:0] freed_pages;
  logic [NUM_VCS-1:0][SPR-1:0][SREC_W-1:0] stg;
  logic [NUM_VCS-1:0][FILL_W-1:0] fill;
  vvec_t pend_valid;
  vvec_t pend_full;
  vvec_t pend_empty;
  vvec_t pend_pop;
  vvec_t pend_wr_pop;  // bank writer
  vvec_t pend_take;  // egress copy
  logic [FREE_W-1:0] bank_freed;
  logic [FREE_W-1:0] take_cnt;
  logic [NUM_VCS-1:0][PREC_W-1:0] pend_data;
  logic [NUM_VCS-1:0][CNT_W-1:0] ends;
  logic app_valid;
  logic [VCI_W-1:0] app_vc;
  logic [PAGE_W-1:0] app_page;
  vvec_t hq_valid;
  logic [NUM_VCS-1:0][PAGE_W-1:0] hq_page;
  vvec_t hq_pop;
  vvec_t list_empty;
  vvec_t rd_req;
  logic [NUM_VCS-1:0][PAGE_W-1:0] rd_page;
  vvec_t rd_gnt;
  logic [NUM_BANKS-1:0][PREC_W-1:0] rdata;
  logic freeze;  // rollback or cut: writer, fetchers and page-list moves stopped
  logic cut_due;
  logic cut_hold;
  logic cut_busy;
  logic cut_trunc;
  logic [NUM_VCS-1:0][DROP_W-1:0] cut_drop;
  logic [FREE_W-1:0] cut_ret;
  logic cut_free;
  logic [PAGE_W-1:0] cut_free_page;
  logic bk_rd;
  logic [PAGE_W-1:0] bk_rd_page;
  vvec_t rbk_ld;
  logic [BANK_W-1:0] rbk_bank;
  logic [NUM_VCS-1:0][SEQ_W-1:0] cut_seq;
  logic [NUM_VCS-1:0][FILL_W-1:0] cut_fill;
  logic [NUM_VCS-1:0][LEN_W-1:0] cut_len;
  logic [NUM_VCS-1:0][NP_W-1:0] cut_npw;
  vvec_t cut_rbk;
  logic [NUM_VCS-1:0][1:0] cut_npp;
  logic [NUM_VCS-1:0][PAGE_W-1:0] pl_tail;
  logic [NUM_VCS-1:0][NPM-1:0][PAGE_W-1:0] pl_prev;

  // ---------------------------------------------------------------------------------------
  // Ingress pipeline control: the whole pipeline holds while a VC that fills a page in stage
  // 2 has a full pending queue (the page has nowhere to go). In cut-through stage 1 and the
  // input also hold while a rollback is due or runs; stage 2 then empties, and the rollback
  // starts in the cycle it does (so every entry of the open flit is staged). After a link reset
  // the input and stage 1 also hold until the cut of the open messages is done.
  // ---------------------------------------------------------------------------------------
  assign stall        = s2_valid && ((s2_cmp & pend_full) != '0);
  assign adv          = !stall && !hold && !cut_hold;
  assign freeze       = rb_busy || cut_busy;
  assign o_slot_ready = adv;
  assign s2_fire      = s2_valid && !stall && !rb_busy;
  assign rb_start     = rb_req && !stall;
  assign s2_tent      = s2_tent_r && !s2_verdict;
  assign s2_commit    = s2_fire && s2_verdict;

  // An entry offered while the link reset is applied is taken and dropped (it would meet a
  // zero grant); one the router drops at the end of a link reset leaves the input register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (adv) begin
      in_valid_r <= i_slot_valid && i_link_rst_n;
    end else if (in_drop) begin
      in_valid_r <= 1'b0;
    end
  end

  // Entry tags and control: reset (control for the router); slot data: datapath, qualified by
  // in_valid_r. The entry control is taken only in cut-through.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_tag_r <= '0;
      in_ctl_r <= '0;
    end else if (adv && i_slot_valid) begin
      in_tag_r <= i_slot_tag;
      in_ctl_r <= i_cut_thru ? i_slot_ctl : '0;
    end
  end

  // The flit is open in stage 2 from its first tentative entry staged to its commit or its
  // rollback; while it is not, the stages' checkpoints follow their state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open2_r <= 1'b0;
    end else if (s2_commit || rb_trunc) begin
      open2_r <= 1'b0;
    end else if (s2_fire && s2_tent) begin
      open2_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv && i_slot_valid) begin
      in_data_r <= i_slot_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      s2_data_r <= in_data_r;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: router and page commit
  // ---------------------------------------------------------------------------------------
  gys_rx_buf_route #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES),
      .FREE_W     (FREE_W)
  ) u_route (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_rst_n (i_link_rst_n),
      .i_grant_cum  (i_grant_cum),
      .i_cut_thru   (i_cut_thru),
      .i_adv        (adv),
      .i_valid      (in_valid_r),
      .i_tag        (in_tag_r),
      .i_ctl        (in_ctl_r),
      .i_s2_fire    (s2_fire),
      .o_rb_req     (rb_req),
      .o_hold       (hold),
      .i_rb_busy    (rb_busy),
      .i_rb_trunc   (rb_trunc),
      .i_cut_due    (cut_due),
      .i_cut        (cut_trunc),
      .i_cut_fill   (cut_fill),
      .i_freed_pages(freed_pages),
      .o_drop       (in_drop),
      .o_valid      (s2_valid),
      .o_mask       (s2_mask),
      .o_rank       (s2_rank),
      .o_fill       (s2_fill),
      .o_fill_nxt   (s2_fill_nxt),
      .o_cmp        (s2_cmp),
      .o_eom        (s2_eom),
      .o_poison     (s2_poison),
      .o_overrun    (s2_overrun),
      .o_tent       (s2_tent_r),
      .o_verdict    (s2_verdict),
      .o_rcvd       (rcvd_row)
  );

  assign overrun_nxt = s2_fire ? s2_overrun : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_r <= '0;
    end else begin
      overrun_r <= overrun_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: per-VC tail staging
  // ---------------------------------------------------------------------------------------
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_stage
    gys_rx_buf_stage #(
        .ROW_W(ROW_W),
        .SEQ_W(SEQ_W)
    ) u_stage (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_fire       (s2_fire),
        .i_mask       (s2_mask[v]),
        .i_rank       (s2_rank),
        .i_fill       (s2_fill[v]),
        .i_fill_nxt   (s2_fill_nxt[v]),
        .i_cmp        (s2_cmp[v]),
        .i_eom        (s2_eom),
        .i_poison     (s2_poison),
        .i_data       (s2_data_r),
        .i_tent       (s2_tent),
        .i_ck_en      (i_cut_thru && !open2_r),
        .i_commit     (s2_commit),
        .i_trunc      (rb_trunc),
        .i_cut        (cut_trunc),
        .i_rbk_ld     (rbk_ld[v]),
        .i_rbk_data   (rdata[rbk_bank]),
        .o_cut_seq    (cut_seq[v]),
        .o_cut_fill   (cut_fill[v]),
        .o_cut_len    (cut_len[v]),
        .o_cut_npw    (cut_npw[v]),
        .o_cut_rbk    (cut_rbk[v]),
        .o_cut_npp    (cut_npp[v]),
        .o_stg        (stg[v]),
        .o_fill       (fill[v]),
        .o_pend_valid (pend_valid[v]),
        .i_pend_pop   (pend_pop[v]),
        .o_pend_data  (pend_data[v]),
        .o_pend_full  (pend_full[v]),
        .o_pend_empty (pend_empty[v]),
        .o_pend_tent  (pend_tent[v]),
        .o_pend_tcnt  (pend_tcnt[v]),
        .o_seq        (st_seq[v]),
        .o_cp_seq     (cp_seq[v]),
        .o_cp_fill    (cp_fill[v]),
        .o_vt         (vt[v]),
        .o_ends       (ends[v]),
        .o_ends_tent  (ends_tent[v]),
        .o_evt_len_err(o_evt_len_err[v])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Banks, writer and free list
  // ---------------------------------------------------------------------------------------
  gys_rx_buf_bank #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES),
      .NUM_BANKS  (NUM_BANKS),
      .FREE_W     (FREE_W)
  ) u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pend_valid  (pend_valid),
      .i_pend_full   (pend_full),
      .i_pend_data   (pend_data),
      .i_pend_take   (pend_take),
      .i_pend_tent   (pend_tent),
      .o_pend_pop    (pend_wr_pop),
      .o_app_valid   (app_valid),
      .o_app_vc      (app_vc),
      .o_app_page    (app_page),
      .o_app_tent    (app_tent),
      .i_rd_req      (rd_req),
      .i_rd_page     (rd_page),
      .o_rd_gnt      (rd_gnt),
      .o_rdata       (rdata),
      .o_freed_pages (bank_freed),
      .i_freeze      (freeze),
      .i_rb_free     (rb_free || cut_free),
      .i_rb_free_page(cut_free ? cut_free_page : rb_free_page),
      .i_bk_rd       (bk_rd),
      .i_bk_rd_page  (bk_rd_page)
  );

  // A pending page copied by its egress is popped without a write; its committed page is
  // returned to the router's uncommitted count like a page freed by a read.
  assign pend_pop = pend_wr_pop | pend_take;

  always_comb begin : c_take_cnt
    take_cnt = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      take_cnt = take_cnt + FREE_W'(pend_take[v]);
    end
  end

  // A rollback returns its tentative pages (pending ones and those its page walk frees) to the
  // free count at its truncation, when no page is read or copied.
  always_comb begin : c_rb_ret
    int unsigned t;
    t = int'(rb_ret);
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      t = t + int'(pend_tcnt[v]);
    end
    rb_ret_all = FREE_W'(t);
  end

  assign freed_pages = rb_trunc ? rb_ret_all : (cut_trunc ? cut_ret : (bank_freed + take_cnt));

  // ---------------------------------------------------------------------------------------
  // Rollback sequencer and page log
  // ---------------------------------------------------------------------------------------
  gys_rx_buf_rb #(
      .NUM_VCS  (NUM_VCS),
      .NUM_PAGES(NUM_PAGES),
      .LOG_DEPTH(NUM_PAGES_FLIT)
  ) u_rb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_commit    (s2_commit),
      .i_start     (rb_start),
      .i_app_valid (app_valid),
      .i_app_vc    (app_vc),
      .i_app_page  (app_page),
      .i_app_tent  (app_tent),
      .o_tent_any  (tent_any),
      .i_total     (pl_total),
      .o_drop      (rb_drop),
      .o_ret       (rb_ret),
      .o_busy      (rb_busy),
      .o_trunc     (rb_trunc),
      .o_free_valid(rb_free),
      .o_free_page (rb_free_page)
  );

  // ---------------------------------------------------------------------------------------
  // Link-reset cut of the open messages
  // ---------------------------------------------------------------------------------------
  gys_rx_buf_cut #(
      .NUM_VCS  (NUM_VCS),
      .NUM_PAGES(NUM_PAGES),
      .NUM_BANKS(NUM_BANKS),
      .NPM      (NPM),
      .DROP_W   (DROP_W),
      .FREE_W   (FREE_W)
  ) u_cut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_rst_n(i_link_rst_n),
      .i_s2_valid  (s2_valid),
      .i_rb_hold   (hold),
      .i_open2     (open2_r),
      .i_npw       (cut_npw),
      .i_rbk       (cut_rbk),
      .i_npp       (cut_npp),
      .i_total     (pl_total),
      .i_tail      (pl_tail),
      .i_prev      (pl_prev),
      .o_due       (cut_due),
      .o_hold      (cut_hold),
      .o_busy      (cut_busy),
      .o_trunc     (cut_trunc),
      .o_drop      (cut_drop),
      .o_ret       (cut_ret),
      .o_free_valid(cut_free),
      .o_free_page (cut_free_page),
      .o_bk_rd     (bk_rd),
      .o_bk_rd_page(bk_rd_page),
      .o_rbk_ld    (rbk_ld),
      .o_rbk_bank  (rbk_bank)
  );

  // ---------------------------------------------------------------------------------------
  // Page lists
  // ---------------------------------------------------------------------------------------
  gys_rx_buf_plist #(
      .NUM_VCS  (NUM_VCS),
      .NUM_PAGES(NUM_PAGES),
      .DROP_W   (DROP_W),
      .NPM      (NPM)
  ) u_plist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_app_valid(app_valid),
      .i_app_vc   (app_vc),
      .i_app_page (app_page),
      .o_hq_valid (hq_valid),
      .o_hq_page  (hq_page),
      .i_hq_pop   (hq_pop),
      .o_empty    (list_empty),
      .i_freeze   (freeze),
      .i_trunc    (rb_trunc),
      .i_drop     (rb_drop),
      .i_tent_any (tent_any),
      .o_total    (pl_total),
      .i_cut      (cut_trunc),
      .i_cut_drop (cut_drop),
      .o_tail     (pl_tail),
      .o_prev     (pl_prev)
  );

  // ---------------------------------------------------------------------------------------
  // Egress per VC
  // ---------------------------------------------------------------------------------------
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_egress
    gys_rx_buf_egress #(
        .ROW_W    (ROW_W),
        .NUM_BANKS(NUM_BANKS),
        .PAGE_W   (PAGE_W),
        .SEQ_W    (SEQ_W)
    ) u_egress (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_hq_valid   (hq_valid[v]),
        .i_hq_page    (hq_page[v]),
        .o_hq_pop     (hq_pop[v]),
        .i_list_empty (list_empty[v]),
        .o_rd_req     (rd_req[v]),
        .o_rd_page    (rd_page[v]),
        .i_rd_gnt     (rd_gnt[v]),
        .i_rdata      (rdata),
        .i_stg        (stg[v]),
        .i_fill       (fill[v]),
        .i_pend_empty (pend_empty[v]),
        .i_pend_data  (pend_data[v]),
        .o_pend_take  (pend_take[v]),
        .i_ends       (ends[v]),
        .i_ends_tent  (ends_tent[v]),
        .i_cut_thru   (i_cut_thru),
        .i_commit     (s2_commit),
        .i_freeze     (freeze),
        .i_trunc      (rb_trunc),
        .i_cp_seq     (cp_seq[v]),
        .i_cp_fill    (cp_fill[v]),
        .i_vt         (vt[v]),
        .i_seq        (st_seq[v]),
        .i_cut        (cut_trunc),
        .i_cut_seq    (cut_seq[v]),
        .i_cut_fill   (cut_fill[v]),
        .i_cut_len    (cut_len[v]),
        .o_tvalid     (o_m_tvalid[v]),
        .i_tready     (i_m_tready[v]),
        .o_tdata      (o_m_tdata[v]),
        .o_tkeep      (o_m_tkeep[v]),
        .o_tlast      (o_m_tlast[v]),
        .o_tuser      (o_m_tuser[v]),
        .o_freed      (freed_beat[v]),
        .o_evt_msg_out(o_evt_msg_out[v]),
        .o_evt_abort  (o_evt_abort[v])
    );
  end

  assign o_evt_overrun = overrun_r;

  // Slot counts to gys_credit (the width of the cut-through commit report).
  always_comb begin : c_slot_counts
    for (int v = 0; v < NUM_VCS; v++) begin
      o_rcvd_slots[v]  = rcvd_row[v];
      o_freed_slots[v] = freed_beat[v];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The link reset clears the lane-to-core FIFO, whose valid then falls whatever o_slot_ready.
  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_rst_n)
      i_slot_valid && !o_slot_ready |=> i_slot_valid)
  else $error("gys_rx_buf: slot entry withdrawn before it was taken");

  a_stall_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |-> (pend_valid != '0))
  else $error("gys_rx_buf: stall with no page waiting for the writer");

  a_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pend_wr_pop))
  else $error("gys_rx_buf: two pending pages written in one cycle");

  a_pop_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_wr_pop & pend_take) == '0)
  else $error("gys_rx_buf: a pending page both written and copied");

  a_sf_no_rb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cut_thru |-> !rb_busy && !open2_r)
  else $error("gys_rx_buf: rollback state in store-and-forward");

  // Free count of a rollback. fc_r: pages not committed to a VC (pushes into the pending
  // queues less pages read, copied or returned); fc0_r: its value at the open flit's first
  // entry; eg_r: pages egress freed since that were committed before that entry (per VC the
  // first p0_r ones it frees, since each VC frees its pages in order). Once the rollback is
  // over, the free count is fc0_r + eg_r (the open flit's own pages that egress freed are not
  // returned again), and the router's count of uncommitted pages agrees with it.
  localparam int MAX_CMT = (SPR < NUM_VCS) ? SPR : NUM_VCS;
  int fc_r;
  int fc0_r;
  int eg_r;
  int out_r[NUM_VCS];
  int p0_r[NUM_VCS];
  logic rb_busy_q;
  logic cut_busy_q;
  vvec_t vfree;
  assign vfree = hq_pop | pend_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fc_r       <= int'(NUM_PAGES);
      fc0_r      <= 0;
      eg_r       <= 0;
      rb_busy_q  <= 1'b0;
      cut_busy_q <= 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        out_r[v] <= 0;
        p0_r[v]  <= 0;
      end
    end else begin
      int f;
      int e;
      f = fc_r;
      e = eg_r;
      rb_busy_q  <= rb_busy;
      cut_busy_q <= cut_busy;
      for (int v = 0; v < NUM_VCS; v++) begin
        int o;
        o = out_r[v];
        if (s2_fire && s2_cmp[v]) begin
          o = o + 1;
          f = f - 1;
        end
        if (vfree[v]) begin
          o = o - 1;
          f = f + 1;
        end
        if (rb_trunc) begin
          o = o - int'(rb_drop[v]) - int'(pend_tcnt[v]);
          f = f + int'(rb_drop[v]) + int'(pend_tcnt[v]);
        end
        if (cut_trunc) begin
          o = o - int'(cut_drop[v]) - int'(cut_npp[v]);
          f = f + int'(cut_drop[v]) + int'(cut_npp[v]);
        end
        out_r[v] <= o;
        if (s2_fire && s2_tent && !open2_r) begin
          p0_r[v] <= out_r[v] - int'(vfree[v]);
        end else if (vfree[v] && (p0_r[v] > 0)) begin
          p0_r[v] <= p0_r[v] - 1;
          e = e + 1;
        end
      end
      fc_r <= f;
      if (s2_fire && s2_tent && !open2_r) begin
        fc0_r <= fc_r + $countones(vfree);
        eg_r  <= 0;
      end else begin
        eg_r <= e;
      end
    end
  end

  a_rb_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rb_busy_q && !rb_busy |-> (fc_r == fc0_r + eg_r))
  else
    $error(
        "gys_rx_buf: free count %0d after a rollback, %0d at the first entry, %0d freed since",
        fc_r,
        fc0_r,
        eg_r
    );

  a_rb_um :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rb_busy_q && !rb_busy |-> (int'(u_route.um_r) + MAX_CMT == fc_r))
  else
    $error(
        "gys_rx_buf: router's free page count %0d after a rollback, %0d expected",
        int'(u_route.um_r) + MAX_CMT,
        fc_r
    );

  // After a cut the router's count of uncommitted pages agrees with the pages not committed.
  a_cut_um :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cut_busy_q && !cut_busy |-> (int'(u_route.um_r) + MAX_CMT == fc_r))
  else
    $error(
        "gys_rx_buf: router's free page count %0d after a cut, %0d expected",
        int'(u_route.um_r) + MAX_CMT,
        fc_r
    );

  a_cut_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cut_busy && rb_busy))
  else $error("gys_rx_buf: cut and rollback at once");
`endif

endmodule
