// gys_rx_buf: shared receive buffer, message reassembly and per-VC AXI4-Stream egress.
//
// Function:   RXBUF_BYTES of pages of one row (SPR slots), on NUM_BANKS single-port RAM banks.
//             Ingress pipeline: input register, router (VC, rank, per-VC grant check against
//             i_grant_cum, page commit against the free pages, overrun drop), per-VC tail-page
//             staging (slots packed contiguously; a full page goes to a two-page pending queue),
//             bank writer (one page per cycle to a bank nobody reads), per-VC page lists (link
//             RAM). Egress per VC: fetcher (pages from the RAM, the partial tail page from
//             staging), slot queue, realigner, beat register. A VC holding n slots uses at most
//             ceil(n/SPR) pages (the tail page is in flops, pages are freed when read).
// Latency:    from the edge that accepts an entry to o_m_tvalid: 5 cycles for a message whose
//             end is in the partial tail page (staging copy), 8 to 9 for one read from the RAM.
// Handshakes: i_slot_valid/o_slot_ready (AXI rules; the link reset may withdraw an offered
//             entry, it clears the lane-to-core FIFO). o_slot_ready falls only while a VC whose
//             pending queue is full fills another page; it is driven from flops through a few
//             gates. AXI4-Stream masters per VC, independent. o_rcvd_slots (at the router's
//             decision), o_freed_slots and the events are single-cycle registered outputs. The
//             link reset clears the grant check's counts; the buffer keeps and delivers what it
//             holds, but for entries offered during the link reset and an entry that a stall
//             keeps in the router through all of it (both dropped, never reported).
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
  localparam int unsigned FREE_W = $clog2(NUM_BANKS + NUM_VCS + 1);  // reads and bypasses
  localparam int unsigned FILL_W = (SPR > 1) ? $clog2(SPR) : 1;
  localparam int unsigned CNT_W = $clog2(SPR + 1);
  localparam int unsigned SREC_W = SLOT_W + 2;
  localparam int unsigned PREC_W = SPR * SREC_W;
  localparam int unsigned VCI_W = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1;

  typedef logic [NUM_VCS-1:0] vvec_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  // Lanes, replay, trace, counter and deskew values are not parameters of this unit: legal
  // stand-ins are passed for them.
  localparam bit CFG_OK = gys_cfg_pkg::params_ok(
      ROW_W / 64, NUM_VCS, ROW_W, 64, RXBUF_BYTES, 64, 8, 16
  );
  localparam bit PARAMS_OK = CFG_OK && (NUM_PAGES >= 8 * NUM_BANKS);

  if (!PARAMS_OK) begin : g_bad_param
    $error("gys_rx_buf: NUM_VCS, ROW_W or RXBUF_BYTES out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                                                       adv;  // the ingress pipeline advances
  logic                                                       stall;
  logic                                                       in_valid_r;
  gys_pkg::slot_tag_t [      SPR-1:0]                         in_tag_r;
  logic               [      SPR-1:0][SLOT_W-1:0]             in_data_r;
  logic               [      SPR-1:0][SLOT_W-1:0]             s2_data_r;
  logic                                                       s2_valid;
  logic               [  NUM_VCS-1:0][   SPR-1:0]             s2_mask;
  logic               [      SPR-1:0][FILL_W-1:0]             s2_rank;
  logic               [  NUM_VCS-1:0][FILL_W-1:0]             s2_fill;
  logic               [  NUM_VCS-1:0][FILL_W-1:0]             s2_fill_nxt;
  vvec_t                                                      s2_cmp;
  logic               [      SPR-1:0]                         s2_eom;
  logic               [      SPR-1:0]                         s2_poison;
  vvec_t                                                      s2_overrun;
  logic                                                       s2_fire;
  logic                                                       in_drop;
  logic               [  NUM_VCS-1:0][ CNT_W-1:0]             rcvd_row;
  logic               [  NUM_VCS-1:0][ CNT_W-1:0]             freed_beat;
  vvec_t                                                      overrun_r;
  vvec_t                                                      overrun_nxt;
  logic               [   FREE_W-1:0]                         freed_pages;
  logic               [  NUM_VCS-1:0][   SPR-1:0][SREC_W-1:0] stg;
  logic               [  NUM_VCS-1:0][FILL_W-1:0]             fill;
  vvec_t                                                      pend_valid;
  vvec_t                                                      pend_full;
  vvec_t                                                      pend_empty;
  vvec_t                                                      pend_pop;
  vvec_t                                                      pend_wr_pop;  // bank writer
  vvec_t                                                      pend_take;  // egress copy
  logic               [   FREE_W-1:0]                         bank_freed;
  logic               [   FREE_W-1:0]                         take_cnt;
  logic               [  NUM_VCS-1:0][PREC_W-1:0]             pend_data;
  logic               [  NUM_VCS-1:0][ CNT_W-1:0]             ends;
  logic                                                       app_valid;
  logic               [    VCI_W-1:0]                         app_vc;
  logic               [   PAGE_W-1:0]                         app_page;
  vvec_t                                                      hq_valid;
  logic               [  NUM_VCS-1:0][PAGE_W-1:0]             hq_page;
  vvec_t                                                      hq_pop;
  vvec_t                                                      list_empty;
  vvec_t                                                      rd_req;
  logic               [  NUM_VCS-1:0][PAGE_W-1:0]             rd_page;
  vvec_t                                                      rd_gnt;
  logic               [NUM_BANKS-1:0][PREC_W-1:0]             rdata;

  // ---------------------------------------------------------------------------------------
  // Ingress pipeline control: the whole pipeline holds while a VC that fills a page in stage
  // 2 has a full pending queue (the page has nowhere to go)
  // ---------------------------------------------------------------------------------------
  assign stall        = s2_valid && ((s2_cmp & pend_full) != '0);
  assign adv          = !stall;
  assign o_slot_ready = adv;
  assign s2_fire      = s2_valid && adv;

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

  // Entry tags: reset (control for the router); slot data: datapath, qualified by in_valid_r.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_tag_r <= '0;
    end else if (adv && i_slot_valid) begin
      in_tag_r <= i_slot_tag;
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
      .i_adv        (adv),
      .i_valid      (in_valid_r),
      .i_tag        (in_tag_r),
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
        .ROW_W(ROW_W)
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
        .o_stg        (stg[v]),
        .o_fill       (fill[v]),
        .o_pend_valid (pend_valid[v]),
        .i_pend_pop   (pend_pop[v]),
        .o_pend_data  (pend_data[v]),
        .o_pend_full  (pend_full[v]),
        .o_pend_empty (pend_empty[v]),
        .o_ends       (ends[v]),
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
      .NUM_BANKS  (NUM_BANKS)
  ) u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pend_valid (pend_valid),
      .i_pend_full  (pend_full),
      .i_pend_data  (pend_data),
      .i_pend_take  (pend_take),
      .o_pend_pop   (pend_wr_pop),
      .o_app_valid  (app_valid),
      .o_app_vc     (app_vc),
      .o_app_page   (app_page),
      .i_rd_req     (rd_req),
      .i_rd_page    (rd_page),
      .o_rd_gnt     (rd_gnt),
      .o_rdata      (rdata),
      .o_freed_pages(bank_freed)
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

  assign freed_pages = bank_freed + take_cnt;

  // ---------------------------------------------------------------------------------------
  // Page lists
  // ---------------------------------------------------------------------------------------
  gys_rx_buf_plist #(
      .NUM_VCS  (NUM_VCS),
      .NUM_PAGES(NUM_PAGES)
  ) u_plist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_app_valid(app_valid),
      .i_app_vc   (app_vc),
      .i_app_page (app_page),
      .o_hq_valid (hq_valid),
      .o_hq_page  (hq_page),
      .i_hq_pop   (hq_pop),
      .o_empty    (list_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Egress per VC
  // ---------------------------------------------------------------------------------------
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_egress
    gys_rx_buf_egress #(
        .ROW_W    (ROW_W),
        .NUM_BANKS(NUM_BANKS),
        .PAGE_W   (PAGE_W)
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
        .o_tvalid     (o_m_tvalid[v]),
        .i_tready     (i_m_tready[v]),
        .o_tdata      (o_m_tdata[v]),
        .o_tkeep      (o_m_tkeep[v]),
        .o_tlast      (o_m_tlast[v]),
        .o_tuser      (o_m_tuser[v]),
        .o_freed      (freed_beat[v]),
        .o_evt_msg_out(o_evt_msg_out[v])
    );
  end

  assign o_evt_overrun = overrun_r;

  // Slot counts to gys_credit at the width of the cut-through commit report.
  always_comb begin : c_slot_counts
    for (int v = 0; v < NUM_VCS; v++) begin
      o_rcvd_slots[v]  = gys_pkg::RX_CNT_W'(rcvd_row[v]);
      o_freed_slots[v] = gys_pkg::RX_CNT_W'(freed_beat[v]);
    end
  end

  // Cut-through is not built yet: entries are taken as committed, no abort beat.
  logic unused_ct;

  assign unused_ct   = ^{i_slot_ctl, i_cut_thru};
  assign o_evt_abort = '0;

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
`endif

endmodule
