// gys_rx_buf_stage: tail-page staging and message framing of one VC (receive buffer stage 2).
//
// Function:   packs this VC's slots of one entry (positions i_mask, ranks i_rank) behind the
//             VC's partial tail page held in flops: the slot of rank k lands at staging
//             position (fill + k) mod SPR; when the tail page fills, the full page is pushed
//             into a two-page pending queue for the bank writer and the remaining slots start
//             the next tail page. Framing: a slot ends its message on EOM or as the fifth slot
//             (poisoned, o_evt_len_err); each stored slot keeps its end and poison bits.
//             Cut-through: a checkpoint follows the state while no flit is open (i_ck_en);
//             i_commit commits every slot, i_trunc restores the checkpoint and drops the
//             tentative pending pages. Link-reset cut (i_cut): fill and slot count go back to
//             the cut point (o_cut_*), the open message's pending pages are dropped and the
//             staging row takes the boundary page (pending, or i_rbk_ld). Unit page, Ingress.
// Latency:    staging and pending queue update at the edge of i_fire; o_ends and o_evt_len_err
//             are registered and pulse the cycle after (o_ends_tent: the ends were tentative;
//             committed length errors of one commit pulse in consecutive cycles).
// Handshakes: i_fire must not push a page while the pending queue is full (see o_pend_full);
//             o_pend_valid/i_pend_pop is a first-word fall-through queue for the bank writer.
//             i_trunc and i_cut never come with i_fire or i_pend_pop; o_cut_* are one cycle
//             old, so i_cut must follow a cycle without i_fire.
module gys_rx_buf_stage #(
    parameter int unsigned ROW_W = 512,
    localparam int unsigned SPR = ROW_W / gys_pkg::SLOT_W,
    localparam int unsigned FILL_W = (SPR > 1) ? $clog2(SPR) : 1,
    localparam int unsigned CNT_W = $clog2(SPR + 1),
    localparam int unsigned SREC_W = gys_pkg::SLOT_W + 2,
    localparam int unsigned PREC_W = SPR * SREC_W,
    localparam int unsigned LEN_W = gys_pkg::MSG_SLOTS_W,
    // Most pushed pages that hold slots of an open message (at most four slots after an end)
    localparam int unsigned NPM = (SPR + gys_pkg::MSG_MAX_SLOTS - 2) / SPR,
    localparam int unsigned NP_W = $clog2(NPM + 1),
    parameter int unsigned SEQ_W = 13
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
    // Cut-through: the entry is tentative (not a verdict entry), checkpoint follows, commit,
    // rollback truncation
    input  logic                                   i_tent,
    input  logic                                   i_ck_en,
    input  logic                                   i_commit,
    input  logic                                   i_trunc,
    // Link-reset cut: truncation edge; boundary page read back from the RAM (cycle after read)
    input  logic                                   i_cut,
    input  logic                                   i_rbk_ld,
    input  logic [PREC_W-1:0]                      i_rbk_data,
    // Cut point: slot count, fill and length of the open message (one cycle old); at i_cut the
    // open pages not in the pending queue (written or copied) and whether the boundary page
    // among them must be read back (it holds slots before the open message)
    output logic [ SEQ_W-1:0]                      o_cut_seq,
    output logic [FILL_W-1:0]                      o_cut_fill,
    output logic [ LEN_W-1:0]                      o_cut_len,
    output logic [  NP_W-1:0]                      o_cut_npw,
    output logic                                   o_cut_rbk,
    output logic [       1:0]                      o_cut_npp,
    // Partial tail page, read by the egress fetcher
    output logic [   SPR-1:0][         SREC_W-1:0] o_stg,
    output logic [FILL_W-1:0]                      o_fill,
    // Pending full pages, read by the bank writer
    output logic                                   o_pend_valid,
    input  logic                                   i_pend_pop,
    output logic [PREC_W-1:0]                      o_pend_data,
    output logic                                   o_pend_full,
    output logic                                   o_pend_empty,
    output logic                                   o_pend_tent,
    output logic [       1:0]                      o_pend_tcnt,
    // Commit point: slots staged since reset, and at the open flit's first entry with its fill
    output logic [ SEQ_W-1:0]                      o_seq,
    output logic [ SEQ_W-1:0]                      o_cp_seq,
    output logic [FILL_W-1:0]                      o_cp_fill,
    output logic                                   o_vt,
    // Counts and events (registered pulses)
    output logic [ CNT_W-1:0]                      o_ends,
    output logic                                   o_ends_tent,
    output logic                                   o_evt_len_err
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PEND_DEPTH = 2;  // full pages waiting for the bank writer
  localparam int unsigned SPR_SH = (SPR > 1) ? $clog2(SPR) : 0;
  localparam int unsigned LEQ_W = 3;  // length errors waiting (tentative ones, committed ones)
  localparam int unsigned LAST_POS = gys_pkg::MSG_MAX_SLOTS - 1;  // fifth slot ends a message

  typedef struct packed {
    logic                       poison;  // with last: the message is poisoned
    logic                       last;    // last slot of its message
    logic [gys_pkg::SLOT_W-1:0] data;
  } srec_t;

  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [1:0] lvl_t;
  typedef logic [NP_W-1:0] np_t;
  typedef logic [LEQ_W-1:0] leq_t;

  localparam len_t LEN_LAST = len_t'(LAST_POS);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((SPR >= 1) && (SPR <= 8) && (SPR * gys_pkg::SLOT_W == ROW_W) && gys_cfg_pkg::is_pow2(
          SPR
      ))) begin : g_bad_param
    $error("gys_rx_buf_stage: ROW_W must be 128 times a power of two up to 1024");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  srec_t [       SPR-1:0]          stg_r;
  srec_t [       SPR-1:0]          stg_nxt;
  srec_t [       SPR-1:0]          page;  // full page pushed when the tail page fills
  srec_t [       SPR-1:0]          pos_rec;  // each position's slot with its framing bits
  fill_t                           fill_r;
  len_t                            len_r;  // slots of this VC's open message
  len_t                            len_nxt;
  cnt_t                            ends;
  logic                            len_err;
  cnt_t                            ends_r;
  cnt_t                            ends_nxt;
  leq_t                            le_tent_r;  // length errors of tentative slots staged
  leq_t                            le_tent_nxt;
  leq_t                            le_out_r;  // committed length errors not yet pulsed
  leq_t                            le_out_nxt;
  logic                            pend_wr_ready;
  logic                            pend_rd_valid;
  lvl_t                            pend_level;
  lvl_t                            pend_level_nxt;
  lvl_t                            pend_tcnt_r;  // tentative pages, the youngest ones
  lvl_t                            pend_tcnt_nxt;
  logic                            pend_hd_r;  // index of the head entry
  logic                            pend_push;
  logic                            pend_pop;
  srec_t [PEND_DEPTH-1:0][SPR-1:0] pend_mem_r;
  srec_t [       SPR-1:0]          stg_ck_r;  // checkpoint of the open flit's first entry
  fill_t                           fill_ck_r;
  len_t                            len_ck_r;
  seq_t                            seq_r;  // slots staged since reset
  seq_t                            seq_ck_r;
  logic                            vt_r;  // tentative slots staged in the open flit
  logic                            ends_tent_r;
  logic  [     CNT_W-1:0]          mask_cnt_c;
  seq_t                            cut_seq_nxt;
  seq_t                            cut_seq_r;  // cut point: slot count at the last end
  fill_t                           cut_fill_r;
  len_t                            cut_len_r;
  np_t                             cut_np_r;  // pushed pages holding open slots
  np_t                             cut_npp;  // ... of them still pending
  logic                            cut_stg;  // the boundary page is pending: restore from it
  logic                            cut_idx;  // its pending entry

  // Staging position of a slot of rank k behind fill f: (f + k) mod SPR.
  function automatic fill_t stg_pos(fill_t f, fill_t k);
    int unsigned t;
    t = int'(f) + int'(k);
    if (t >= SPR) t = t - SPR;
    return fill_t'(t);
  endfunction

  // Pushed pages holding slots of an open message of l slots behind fill f (SPR a power of
  // two: the division is a shift).
  function automatic np_t cut_pages(fill_t f, len_t l);
    int unsigned t;
    t = (int'(l) > int'(f)) ? ((int'(l) - int'(f) + SPR - 1) >> SPR_SH) : 0;
    return (t > NPM) ? np_t'(NPM) : np_t'(t);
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
  always_comb begin : c_mask_cnt
    mask_cnt_c = '0;
    for (int unsigned p = 0; p < SPR; p++) begin
      mask_cnt_c = mask_cnt_c + cnt_t'(i_mask[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      len_r  <= '0;
      seq_r  <= '0;
    end else if (i_trunc) begin
      fill_r <= fill_ck_r;
      len_r  <= len_ck_r;
      seq_r  <= seq_ck_r;
    end else if (i_cut) begin
      fill_r <= cut_fill_r;
      len_r  <= '0;
      seq_r  <= cut_seq_r;
    end else if (i_fire) begin
      fill_r <= i_fill_nxt;
      len_r  <= len_nxt;
      seq_r  <= seq_r + seq_t'(mask_cnt_c);
    end
  end

  // Staged slot data: datapath, no reset (positions at or above the fill are unused). At a cut
  // whose boundary page is no longer pending, its slots below the cut fill come from the
  // read-back, or egress already holds them (then the row is not read again).
  always_ff @(posedge i_clk) begin
    if (i_trunc) begin
      stg_r <= stg_ck_r;
    end else if (i_cut && cut_stg) begin
      stg_r <= pend_mem_r[cut_idx];
    end else if (i_rbk_ld) begin
      stg_r <= i_rbk_data;
    end else if (i_fire) begin
      stg_r <= stg_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Link-reset cut point: the slot count and fill at the VC's last message end, registered in
  // every cycle (the cut follows a cycle without an entry, so they are current at the cut).
  // The fill is the slot count modulo SPR (both move by the slots staged and are restored
  // together), so the cut fill is the low bits of the cut count. The open pages are the
  // youngest pushed ones; those still pending are the pending queue's youngest entries.
  // ---------------------------------------------------------------------------------------
  assign cut_seq_nxt = seq_r - seq_t'(len_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_seq_r  <= '0;
      cut_fill_r <= '0;
      cut_len_r  <= '0;
      cut_np_r   <= '0;
    end else begin
      cut_seq_r  <= cut_seq_nxt;
      cut_fill_r <= (SPR > 1) ? cut_seq_nxt[FILL_W-1:0] : '0;
      cut_len_r  <= len_r;
      cut_np_r   <= cut_pages(fill_r, len_r);
    end
  end

  assign cut_npp = (int'(cut_np_r) > int'(pend_level)) ? np_t'(pend_level) : cut_np_r;
  assign cut_stg = (cut_fill_r != '0) && (cut_np_r != '0) && (cut_npp == cut_np_r);
  assign cut_idx = pend_hd_r ^ (int'(pend_level) > int'(cut_np_r));

  // Checkpoint (cut-through): follows the staging state while no flit is open, so at the open
  // flit's first entry it holds the state before that entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_ck_r <= '0;
      len_ck_r  <= '0;
      seq_ck_r  <= '0;
    end else if (i_ck_en) begin
      fill_ck_r <= fill_r;
      len_ck_r  <= len_r;
      seq_ck_r  <= seq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ck_en) begin
      stg_ck_r <= stg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vt_r <= 1'b0;
    end else if (i_trunc || i_commit) begin
      vt_r <= 1'b0;
    end else if (i_fire && i_tent && (i_mask != '0)) begin
      vt_r <= 1'b1;
    end
  end

  // Counts of this entry, zero when no entry fires.
  assign ends_nxt = i_fire ? ends : '0;

  // Length errors: a committed one (store-and-forward, or a verdict entry's own slots) waits in
  // le_out_r and pulses o_evt_len_err in the next cycle; one of tentative slots waits in
  // le_tent_r for the commit (then in le_out_r, one pulse per cycle) and is forgotten by the
  // rollback that removes its slots. At most three per flit and VC (fifteen slots).
  always_comb begin : c_len_err
    le_tent_nxt = le_tent_r;
    le_out_nxt  = le_out_r - leq_t'(le_out_r != '0);
    if (i_fire && len_err && i_tent) begin
      le_tent_nxt = le_tent_nxt + leq_t'(1);
    end
    if (i_fire && len_err && !i_tent) begin
      le_out_nxt = le_out_nxt + leq_t'(1);
    end
    if (i_commit) begin
      le_out_nxt  = le_out_nxt + le_tent_r;
      le_tent_nxt = '0;
    end else if (i_trunc) begin
      le_tent_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_r      <= '0;
      ends_tent_r <= 1'b0;
      le_tent_r   <= '0;
      le_out_r    <= '0;
    end else begin
      ends_r      <= ends_nxt;
      ends_tent_r <= i_fire && i_tent;
      le_tent_r   <= le_tent_nxt;
      le_out_r    <= le_out_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pending full pages: a two-entry first-word fall-through queue (flops) whose youngest
  // pend_tcnt_r entries are tentative; the truncation removes them. Full means not ready,
  // whatever the pop (as gys_fifo).
  // ---------------------------------------------------------------------------------------
  assign pend_wr_ready = (pend_level != lvl_t'(PEND_DEPTH));
  assign pend_rd_valid = (pend_level != '0);
  assign pend_push     = i_fire && i_cmp && pend_wr_ready;
  assign pend_pop      = i_pend_pop && pend_rd_valid;

  always_comb begin : c_pend
    pend_level_nxt = pend_level + lvl_t'(pend_push) - lvl_t'(pend_pop);
    pend_tcnt_nxt  = pend_tcnt_r;
    if (pend_pop && (pend_tcnt_r == pend_level)) begin
      pend_tcnt_nxt = pend_tcnt_nxt - lvl_t'(1);
    end
    if (i_commit) begin
      pend_tcnt_nxt = '0;
    end else if (pend_push && i_tent) begin
      pend_tcnt_nxt = pend_tcnt_nxt + lvl_t'(1);
    end
    if (i_trunc) begin
      pend_level_nxt = pend_level - pend_tcnt_r;
      pend_tcnt_nxt  = '0;
    end else if (i_cut) begin
      pend_level_nxt = pend_level - lvl_t'(cut_npp);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_level  <= '0;
      pend_tcnt_r <= '0;
      pend_hd_r   <= 1'b0;
    end else begin
      pend_level  <= pend_level_nxt;
      pend_tcnt_r <= pend_tcnt_nxt;
      if (pend_pop) begin
        pend_hd_r <= !pend_hd_r;
      end
    end
  end

  // Page data: datapath, read only below the level.
  always_ff @(posedge i_clk) begin
    if (pend_push) begin
      pend_mem_r[pend_hd_r^(pend_level!=lvl_t'(0))] <= page;
    end
  end

  assign o_pend_data   = pend_mem_r[pend_hd_r];
  assign o_pend_tent   = pend_rd_valid && (pend_tcnt_r == pend_level);
  assign o_pend_tcnt   = pend_tcnt_r;
  assign o_seq         = seq_r;
  assign o_cp_seq      = seq_ck_r;
  assign o_cp_fill     = fill_ck_r;
  assign o_vt          = vt_r;
  assign o_ends_tent   = ends_tent_r;
  assign o_pend_valid  = pend_rd_valid;
  assign o_pend_full   = !pend_wr_ready;
  assign o_pend_empty  = !pend_rd_valid;
  assign o_stg         = stg_r;
  assign o_fill        = fill_r;
  assign o_ends        = ends_r;
  assign o_evt_len_err = (le_out_r != '0);
  assign o_cut_seq     = cut_seq_r;
  assign o_cut_fill    = cut_fill_r;
  assign o_cut_len     = cut_len_r;
  assign o_cut_npw     = cut_np_r - cut_npp;
  assign o_cut_rbk     = (cut_fill_r != '0) && (cut_np_r != cut_npp);
  assign o_cut_npp     = lvl_t'(cut_npp);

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

  a_tcnt_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_tcnt_r <= pend_level)
  else $error("gys_rx_buf_stage: more tentative pending pages than pending pages");

  a_trunc_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_trunc || i_cut || i_rbk_ld) |-> !i_fire && !i_pend_pop)
  else $error("gys_rx_buf_stage: truncation with an entry or a pop");

  // The cut point is current at the cut (no entry in the cycle before), comes with no flit open
  // and no rollback, and an open message spans at most NPM pushed pages.
  a_cut_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut |-> !$past(i_fire) && !vt_r)
  else $error("gys_rx_buf_stage: cut with an entry before it or tentative slots staged");

  a_fill_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (SPR == 1) ? (fill_r == '0) : (fill_r == seq_r[FILL_W-1:0]))
  else $error("gys_rx_buf_stage: fill differs from the slot count modulo SPR");

  a_cut_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(cut_np_r) <= NPM)
  else $error("gys_rx_buf_stage: open message over more pages than it can fill");

  a_le_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(le_out_r) + int'(le_tent_r) <= 2 ** LEQ_W - 2)
  else $error("gys_rx_buf_stage: length errors waiting beyond the count");

  // Tentative pages exist only while tentative slots are staged in the open flit.
  a_tent_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_tcnt_r != '0) |-> vt_r)
  else $error("gys_rx_buf_stage: tentative pending page with no tentative slot");
`endif

endmodule
