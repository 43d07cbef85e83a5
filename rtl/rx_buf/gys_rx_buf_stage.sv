// gys_rx_buf_stage: tail-page staging and message framing of one VC (receive buffer stage 2).
//
// Function:   takes this VC's slots of one entry (positions selected by i_mask, in position
//             order, rank i_rank) and packs them behind the VC's partial tail page held in
//             flops. The slot at staging position (fill + rank) mod SPR lands there; when the
//             tail page fills, the full page (old staged slots below the old fill, new slots
//             above) is pushed into a two-page pending queue for the bank writer, and the
//             remaining slots start the next tail page. Message framing: a slot ends its message
//             on EOM or when it is the fifth slot (length rule: poisoned, o_evt_len_err).
//             Each stored slot keeps its end and poison bits beside its data.
// Latency:    staging and pending queue update at the edge of i_fire; o_ends and o_evt_len_err
//             are registered and pulse the cycle after.
// Handshakes: i_fire must not push a page while the pending queue is full (the caller stalls
//             the entry, see o_pend_full); o_pend_valid/i_pend_pop is a first-word fall-through
//             queue read by the bank writer.
module gys_rx_buf_stage #(
    parameter int unsigned ROW_W = 512,
    localparam int unsigned SPR = ROW_W / gys_pkg::SLOT_W,
    localparam int unsigned FILL_W = (SPR > 1) ? $clog2(SPR) : 1,
    localparam int unsigned CNT_W = $clog2(SPR + 1),
    localparam int unsigned SREC_W = gys_pkg::SLOT_W + 2,
    localparam int unsigned PREC_W = SPR * SREC_W
) (
    // Clock and reset
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Entry of stage 2 (from the router)
    input  logic                                   i_fire,
    input  logic [   SPR-1:0]                      i_mask,
    input  logic [   SPR-1:0][         FILL_W-1:0] i_rank,
    input  logic [FILL_W-1:0]                      i_fill,
    input  logic [FILL_W-1:0]                      i_fill_nxt,
    input  logic                                   i_cmp,
    input  logic [   SPR-1:0]                      i_eom,
    input  logic [   SPR-1:0]                      i_poison,
    input  logic [   SPR-1:0][gys_pkg::SLOT_W-1:0] i_data,
    // Partial tail page, read by the egress fetcher
    output logic [   SPR-1:0][         SREC_W-1:0] o_stg,
    output logic [FILL_W-1:0]                      o_fill,
    // Pending full pages, read by the bank writer
    output logic                                   o_pend_valid,
    input  logic                                   i_pend_pop,
    output logic [PREC_W-1:0]                      o_pend_data,
    output logic                                   o_pend_full,
    output logic                                   o_pend_empty,
    // Counts and events (registered pulses)
    output logic [ CNT_W-1:0]                      o_ends,
    output logic                                   o_evt_len_err
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PEND_DEPTH = 2;  // full pages waiting for the bank writer
  localparam int unsigned LEN_W = gys_pkg::MSG_SLOTS_W;
  localparam int unsigned LAST_POS = gys_pkg::MSG_MAX_SLOTS - 1;  // fifth slot ends a message

  typedef struct packed {
    logic                       poison;  // with last: the message is poisoned
    logic                       last;    // last slot of its message
    logic [gys_pkg::SLOT_W-1:0] data;
  } srec_t;

  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [LEN_W-1:0] len_t;

  localparam len_t LEN_LAST = len_t'(LAST_POS);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((SPR >= 1) && (SPR <= 4) && (SPR * gys_pkg::SLOT_W == ROW_W))) begin : g_bad_param
    $error("gys_rx_buf_stage: ROW_W must be 128, 256 or 512");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  srec_t [                 SPR-1:0] stg_r;
  srec_t [                 SPR-1:0] stg_nxt;
  srec_t [                 SPR-1:0] page;  // full page pushed when the tail page fills
  srec_t [                 SPR-1:0] pos_rec;  // each position's slot with its framing bits
  fill_t                            fill_r;
  len_t                             len_r;  // slots of this VC's open message
  len_t                             len_nxt;
  cnt_t                             ends;
  logic                             len_err;
  cnt_t                             ends_r;
  logic                             len_err_r;
  cnt_t                             ends_nxt;
  logic                             len_err_nxt;
  logic                             pend_wr_ready;
  logic                             pend_rd_valid;
  logic  [$clog2(PEND_DEPTH+1)-1:0] pend_level;

  // Staging position of a slot of rank k behind fill f: (f + k) mod SPR.
  function automatic fill_t stg_pos(fill_t f, fill_t k);
    int unsigned t;
    t = int'(f) + int'(k);
    if (t >= SPR) t = t - SPR;
    return fill_t'(t);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Message framing: a serial walk over the positions of this VC (at most SPR steps)
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_frame
    len_t l;
    l       = len_r;
    ends    = '0;
    len_err = 1'b0;
    for (int unsigned p = 0; p < SPR; p++) begin
      pos_rec[p].data   = i_data[p];
      pos_rec[p].last   = i_eom[p] || (l == LEN_LAST);
      pos_rec[p].poison = (i_eom[p] && i_poison[p]) || (!i_eom[p] && (l == LEN_LAST));
      if (i_mask[p]) begin
        if (pos_rec[p].last) begin
          ends = ends + cnt_t'(1);
          l    = '0;
        end else begin
          l = l + len_t'(1);
        end
        if (pos_rec[p].last && !i_eom[p]) begin
          len_err = 1'b1;
        end
      end
    end
    len_nxt = l;
  end

  // ---------------------------------------------------------------------------------------
  // Packing: new staging row and the full page
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_pack
    stg_nxt = stg_r;
    for (int unsigned q = 0; q < SPR; q++) begin
      for (int unsigned p = 0; p < SPR; p++) begin
        if (i_mask[p] && (stg_pos(i_fill, i_rank[p]) == fill_t'(q))) begin
          stg_nxt[q] = pos_rec[p];
        end
      end
    end
  end

  // Positions below the old fill keep the old staged slots; positions at or above it hold the
  // new slots of the first page (a slot for a position at or above the fill cannot belong to
  // the next page, because an entry carries at most SPR slots).
  always_comb begin : c_page
    for (int unsigned q = 0; q < SPR; q++) begin
      page[q] = (fill_t'(q) < i_fill) ? stg_r[q] : stg_nxt[q];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      len_r  <= '0;
    end else if (i_fire) begin
      fill_r <= i_fill_nxt;
      len_r  <= len_nxt;
    end
  end

  // Staged slot data: datapath, no reset (positions at or above the fill are unused).
  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      stg_r <= stg_nxt;
    end
  end

  // Counts of this entry, zero when no entry fires.
  assign ends_nxt    = i_fire ? ends : '0;
  assign len_err_nxt = i_fire && len_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_r    <= '0;
      len_err_r <= 1'b0;
    end else begin
      ends_r    <= ends_nxt;
      len_err_r <= len_err_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pending full pages
  // ---------------------------------------------------------------------------------------
  gys_fifo #(
      .WIDTH(PREC_W),
      .DEPTH(PEND_DEPTH)
  ) u_pend (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (1'b0),
      .i_wr_valid(i_fire && i_cmp),
      .o_wr_ready(pend_wr_ready),
      .i_wr_data (page),
      .o_rd_valid(pend_rd_valid),
      .i_rd_ready(i_pend_pop),
      .o_rd_data (o_pend_data),
      .o_level   (pend_level)
  );

  assign o_pend_valid  = pend_rd_valid;
  assign o_pend_full   = !pend_wr_ready;
  assign o_pend_empty  = !pend_rd_valid;
  assign o_stg         = stg_r;
  assign o_fill        = fill_r;
  assign o_ends        = ends_r;
  assign o_evt_len_err = len_err_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire && i_cmp |-> pend_wr_ready)
  else $error("gys_rx_buf_stage: full page pushed into a full pending queue");

  a_fill_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire |-> (i_fill == fill_r))
  else $error("gys_rx_buf_stage: router fill differs from the staging fill");

  int unsigned mask_cnt;  // slots of this VC in the entry
  assign mask_cnt = $countones(i_mask);

  a_cmp_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fire |-> (i_cmp == ((int'(i_fill) + mask_cnt) >= SPR)))
  else $error("gys_rx_buf_stage: page completion does not match the slot count");

  a_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) len_r <= LEN_LAST)
  else $error("gys_rx_buf_stage: open message longer than four slots");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pend_pop |-> pend_rd_valid)
  else $error("gys_rx_buf_stage: pop of an empty pending queue");

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(pend_level) <= PEND_DEPTH)
  else $error("gys_rx_buf_stage: pending level out of range");
`endif

endmodule
