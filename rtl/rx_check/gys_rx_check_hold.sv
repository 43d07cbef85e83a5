// gys_rx_check_hold: flit hold buffers and the slot-entry output of gys_rx_check.
//
// Function:   two flit buffers of flops (ROWS_PER_FLIT rows each), written as rows arrive and
//             alternating per complete flit; their low rows (header, slots 0 and 1) are read
//             out for the control-flit fields. Entry e holds slot positions SLOTS_PER_ROW*e
//             onward, flit bits ROW_W*e+96 to ROW_W*e+ROW_W+95; positions without a valid tag
//             carry zero. Store-and-forward: an accepted flit (i_start) sends i_num_ent entries
//             from its buffer, one per cycle, entry control zero. Cut-through: entries built from
//             the rows as they arrive (upper part of row e, low 96 bits of row e+1), e = 0 to
//             ROWS_PER_FLIT-2 when holding a valid slot, tentative, tags from the header; entry
//             ROWS_PER_FLIT-1 always, with the verdict (good: i_start and no tentative entry
//             lost); a flit cut short after an entry gets a verdict entry, good 0, no slot.
//             All of this only for a flit that streams (i_stream); any other flit gives none.
// Latency:    store-and-forward: first entry one cycle after i_start, then one per cycle.
//             Cut-through: entry e 2 cycles after row e+1; the verdict entry one cycle after
//             the decision (3 after the last row); a cut flit's 2 cycles after the cut.
// Handshakes: o_slot_valid is a one-cycle offer; i_slot_ready low then is an overflow: counted
//             (o_evt_overflow one cycle later), the entry lost; in cut-through a lost tentative
//             entry turns its flit's verdict to 0. At most one entry per cycle in both modes.
module gys_rx_check_hold #(
    parameter int unsigned ROW_W   = 512,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned LOW_W   = 352
) (
    // Clock and reset (link reset)
    input logic i_clk,
    input logic i_rst_n,
    // Receive mode (stable while the link is up)
    input gys_pkg::rx_mode_e i_rx_mode,
    // Row write: a row of the open flit, its index and first and last flags
    input logic i_wr,
    input logic i_wr_buf,
    input logic [$clog2(gys_pkg::FLIT_W/ROW_W)-1:0] i_wr_row,
    input logic [ROW_W-1:0] i_wr_data,
    input logic i_wr_first,
    input logic i_wr_last,
    // Open flit (cut-through): its header fields, registered from row 0 and still the flit's
    // in the cycle after its last row; the flit abandoned (a first row inside it, lanes down)
    input gys_pkg::ftype_t i_ftype,
    input logic i_poison,
    input gys_pkg::slot_code_t [gys_pkg::SLOTS_PER_FLIT-1:0] i_slot_code,
    input logic i_cut,
    // The open flit streams its entries: final from the cycle after its row 1, held until the
    // end of the cycle after its last row
    input logic i_stream,
    // Low bits of a buffer (flit bits 0 to LOW_W-1)
    input logic i_low_buf,
    output logic [LOW_W-1:0] o_low_data,
    // Decision: a data flit's last row came the cycle before (C1, cut-through); the flit in
    // the decision cycle is accepted with its slots (store-and-forward: send its entries)
    input logic i_done,
    input logic i_start,
    input logic i_start_buf,
    input logic [$clog2(gys_pkg::FLIT_W/ROW_W+1)-1:0] i_num_ent,
    input gys_pkg::slot_tag_t [gys_pkg::FLIT_W/gys_pkg::SLOT_W-1:0] i_tags,
    // Slot entries out
    output logic o_slot_valid,
    input logic i_slot_ready,
    output gys_pkg::slot_tag_t [ROW_W/gys_pkg::SLOT_W-1:0] o_slot_tag,
    output logic [ROW_W/gys_pkg::SLOT_W-1:0][gys_pkg::SLOT_W-1:0] o_slot_data,
    output gys_pkg::entry_ctl_t o_slot_ctl,
    output logic o_evt_overflow
);

  import gys_pkg::*;

  localparam int unsigned ROWS_PER_FLIT = FLIT_W / ROW_W;
  localparam int unsigned ENT_CNT_W = $clog2(ROWS_PER_FLIT + 1);
  localparam int unsigned SLOTS_PER_ROW = ROW_W / SLOT_W;
  localparam int unsigned POSITIONS = FLIT_W / SLOT_W;  // 15 slots and one empty position
  localparam int unsigned NUM_BUFS = 2;
  localparam int unsigned LOW_ROWS = (LOW_W + ROW_W - 1) / ROW_W;
  localparam int unsigned EXT_W = (ROWS_PER_FLIT + 1) * ROW_W;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS_PER_FLIT);
  localparam int unsigned HI_W = ROW_W - HDR_W;  // row bits that open the entry of their row

  typedef logic [ENT_CNT_W-1:0] ent_cnt_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef slot_tag_t [SLOTS_PER_ROW-1:0] ent_tag_t;
  typedef logic [SLOTS_PER_ROW-1:0][SLOT_W-1:0] ent_data_t;

  localparam row_idx_t ENT_LAST = row_idx_t'(ROWS_PER_FLIT - 1);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  // Nothing here depends on the lane count: the unit takes ROW_W up to 1024 (two rows).
  if (!((ROW_W >= 128) && (ROW_W <= 1024) && ((FLIT_W % ROW_W) == 0))) begin : g_bad_param
    $error("gys_rx_check_hold: ROW_W must divide the flit and lie in 128..1024");
  end
  // Cut-through: the last entry's top HDR_W bits lie beyond the flit, inside position
  // POSITIONS-1, which never holds a slot; the tag mask clears them, so no entry needs a zero
  // row.
  if (!((POSITIONS == SLOTS_PER_FLIT + 1) && (HDR_W <= SLOT_W))) begin : g_bad_fmt
    $error("gys_rx_check_hold: the flit's last position must be empty and wider than the header");
  end
  if (!((LOW_W >= HDR_W) && (LOW_ROWS < ROWS_PER_FLIT))) begin : g_bad_low
    $error("gys_rx_check_hold: LOW_W must cover the header and lie below the last row");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  row_t buf_r[NUM_BUFS][ROWS_PER_FLIT];

  logic ct;  // cut-through mode
  logic saf_start;  // store-and-forward: an accepted flit's entries start

  // Store-and-forward sequencer
  logic seq_active_r;  // entries of a flit still to send
  logic seq_active_nxt;
  logic seq_buf_r;
  logic seq_buf_nxt;
  ent_cnt_t seq_ent_r;  // next entry
  ent_cnt_t seq_ent_nxt;
  ent_cnt_t seq_num_r;  // entries of the flit
  ent_cnt_t seq_num_nxt;
  slot_tag_t [POSITIONS-1:0] seq_tags_r;

  logic ld;  // load an entry into the output registers
  logic ld_buf;
  ent_cnt_t ld_ent;
  slot_tag_t [POSITIONS-1:0] ld_tags;
  logic [EXT_W-1:0] ld_flit;  // the flit's rows and one zero row
  logic [ROW_W-1:0] ld_data;
  ent_tag_t ld_tag;
  ent_data_t ld_slots;

  // Cut-through capture: the cycle a row e+1 arrives, or a verdict is due
  slot_tag_t [POSITIONS-1:0] hdr_tags;
  logic unused_hdr_bad;
  ent_cnt_t unused_hdr_num;
  row_idx_t cap_ent;
  ent_tag_t cap_tag;
  ent_tag_t cap_tag_vc;  // the same with the VCs out of range left invalid
  logic cap_tent;  // entry e of the open flit
  logic cap_vd;  // verdict entry of a complete data flit
  logic cap_cut;  // verdict entry of a flit cut short
  logic cap_any;
  logic sent_r;  // the open flit has sent an entry
  logic sent_nxt;
  logic [HI_W-1:0] prev_hi_r;  // upper part of the last row

  // Cut-through stage B: the captured entry, verdict and flit toggle
  logic ct_valid_r;
  logic ct_vd_r;
  logic ct_cut_r;
  ent_tag_t ct_tag_r;
  logic [ROW_W-1:0] ct_data_r;
  logic ct_ld;  // the captured entry goes to the output registers
  logic ct_close;  // the entry ends its flit
  logic ovf_now;  // a tentative entry lost in this cycle
  logic ovf_flit_r;  // a tentative entry of the open flit lost
  logic ovf_flit_nxt;
  logic tgl_r;
  logic tgl_nxt;
  entry_ctl_t ct_ctl;
  ent_data_t ct_slots;

  // Output registers, both modes
  logic out_ld;
  logic out_valid_r;
  entry_ctl_t out_ctl_r;
  ent_tag_t out_tag_r;
  ent_data_t out_data_r;
  logic ovf_r;

  assign ct        = (i_rx_mode == RXM_CUT_THRU);
  assign saf_start = i_start && !ct;

  // ---------------------------------------------------------------------------------------
  // Hold buffers: datapath flops, written per row
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_wr) begin
      buf_r[i_wr_buf][i_wr_row] <= i_wr_data;
    end
  end

  always_comb begin : c_low
    for (int unsigned b = 0; b < LOW_W; b++) begin
      o_low_data[b] = buf_r[i_low_buf][b/ROW_W][b%ROW_W];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Store-and-forward entry sequencer
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_seq
    seq_active_nxt = seq_active_r;
    seq_buf_nxt    = seq_buf_r;
    seq_ent_nxt    = seq_ent_r;
    seq_num_nxt    = seq_num_r;
    ld             = 1'b0;
    ld_buf         = seq_buf_r;
    ld_ent         = seq_ent_r;
    ld_tags        = seq_tags_r;
    if (saf_start) begin
      ld             = 1'b1;
      ld_buf         = i_start_buf;
      ld_ent         = '0;
      ld_tags        = i_tags;
      seq_active_nxt = (i_num_ent > ent_cnt_t'(1));
      seq_buf_nxt    = i_start_buf;
      seq_ent_nxt    = ent_cnt_t'(1);
      seq_num_nxt    = i_num_ent;
    end else if (seq_active_r) begin
      ld             = 1'b1;
      seq_ent_nxt    = seq_ent_r + ent_cnt_t'(1);
      seq_active_nxt = (seq_ent_r + ent_cnt_t'(1)) < seq_num_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_active_r <= 1'b0;
      seq_buf_r    <= 1'b0;
      seq_ent_r    <= '0;
      seq_num_r    <= '0;
    end else begin
      seq_active_r <= seq_active_nxt;
      seq_buf_r    <= seq_buf_nxt;
      seq_ent_r    <= seq_ent_nxt;
      seq_num_r    <= seq_num_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (saf_start) begin
      seq_tags_r <= i_tags;
    end
  end

  // Entry e: flit bits ROW_W*e+HDR_W upward, across rows e and e+1.
  always_comb begin : c_ld
    ld_flit = '0;
    for (int unsigned r = 0; r < ROWS_PER_FLIT; r++) begin
      ld_flit[r*ROW_W+:ROW_W] = buf_r[ld_buf][r];
    end
    ld_data = '0;
    for (int unsigned e = 0; e < ROWS_PER_FLIT; e++) begin
      if (ld_ent == ent_cnt_t'(e)) ld_data = ld_flit[e*ROW_W+HDR_W+:ROW_W];
    end
    for (int unsigned s = 0; s < SLOTS_PER_ROW; s++) begin
      ld_tag[s] = '0;
      for (int unsigned e = 0; e < ROWS_PER_FLIT; e++) begin
        if (ld_ent == ent_cnt_t'(e)) ld_tag[s] = ld_tags[e*SLOTS_PER_ROW+s];
      end
      ld_slots[s] = ld_tag[s].valid ? ld_data[s*SLOT_W+:SLOT_W] : '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cut-through capture: tags from the registered header, entry bits from the rows
  // ---------------------------------------------------------------------------------------
  // The tag rules of store-and-forward (gys_rx_check_hdr) from the open flit's header; the
  // slot-code checks are the decision's, which gives a flit with a bad slot code the verdict 0.
  gys_rx_check_hdr #(
      .ROW_W  (ROW_W),
      .NUM_VCS(gys_cfg_pkg::MAX_VCS)
  ) u_tags (
      .i_fec_mode (1'b0),
      .i_ftype    (i_ftype),
      .i_poison   (i_poison),
      .i_slot_code(i_slot_code),
      .o_bad_slot (unused_hdr_bad),
      .o_tags     (hdr_tags),
      .o_num_ent  (unused_hdr_num)
  );

  // Entry e is captured with row e+1 (a row that is not a flit's first has index 1 or more).
  // The verdict entry is captured in the cycle after the last row, when no row of an open flit
  // can arrive; a cut flit's in the cycle of the cut, whose row, if any, is a first row. So
  // the three captures exclude each other and no entry waits for another: one entry per cycle
  // at most, flits back to back included.
  assign cap_ent = i_done ? ENT_LAST : row_idx_t'(i_wr_row) - row_idx_t'(1);

  always_comb begin : c_cap_tag
    for (int unsigned s = 0; s < SLOTS_PER_ROW; s++) begin
      cap_tag[s] = '0;
      for (int unsigned e = 0; e < ROWS_PER_FLIT; e++) begin
        if (cap_ent == row_idx_t'(e)) cap_tag[s] = hdr_tags[e*SLOTS_PER_ROW+s];
      end
    end
  end

  // A slot code naming a VC at or above NUM_VCS (a bad slot code: the flit's verdict is 0)
  // leaves its position without a valid tag, so the receive buffer never sees a VC out of
  // range; the entry itself still goes out (its timing follows the header's TYPE).
  always_comb begin : c_cap_vc
    for (int unsigned s = 0; s < SLOTS_PER_ROW; s++) begin
      cap_tag_vc[s] = cap_tag[s];
      if (32'(cap_tag[s].vc) >= NUM_VCS) cap_tag_vc[s].valid = 1'b0;
    end
  end

  // Slots are positions 0 to TYPE-1: an entry holds a valid slot when its first one is valid.
  // The verdict and the cut verdict are captured only for a flit that streams (i_stream is
  // final by then); a tentative entry is captured from the rows alone and dropped in stage B
  // if its flit does not stream, since the decision of the flit before may come in the
  // cycle of row 1.
  assign cap_tent = ct && i_wr && !i_wr_first && cap_tag[0].valid;
  assign cap_vd   = ct && i_done && i_stream;
  assign cap_cut  = ct && i_cut && sent_r && i_stream;
  assign cap_any  = cap_tent || cap_vd || cap_cut;

  always_comb begin : c_sent
    sent_nxt = sent_r;
    if (!ct || i_cut || i_wr_last || (i_wr && i_wr_first)) begin
      sent_nxt = 1'b0;
    end else if (cap_tent) begin
      sent_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r     <= 1'b0;
      ct_valid_r <= 1'b0;
      ct_vd_r    <= 1'b0;
      ct_cut_r   <= 1'b0;
    end else begin
      sent_r     <= sent_nxt;
      ct_valid_r <= cap_any;
      ct_vd_r    <= cap_vd;
      ct_cut_r   <= cap_cut;
    end
  end

  // Row e's upper part waits for row e+1; in the cycle after a flit's last row it is the last
  // entry's, read before the next flit's row 0 replaces it.
  always_ff @(posedge i_clk) begin
    if (ct && i_wr) begin
      prev_hi_r <= i_wr_data[ROW_W-1:HDR_W];
    end
  end

  // No multiplexer on the row: for the verdict entry the row at the input gives the bits
  // beyond the flit (masked, position POSITIONS-1); a cut flit's entry has no valid tag.
  always_ff @(posedge i_clk) begin
    if (cap_any) begin
      ct_tag_r  <= cap_cut ? '0 : cap_tag_vc;
      ct_data_r <= {i_wr_data[HDR_W-1:0], prev_hi_r};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cut-through stage B: verdict, flit toggle, slot mask
  // ---------------------------------------------------------------------------------------
  // The verdict entry is loaded in the decision cycle (t+2), when the flit's last tentative
  // entry may be at the output: its loss counts for the flit in that same cycle. A tentative
  // entry in stage B (the cycle after its row e+1, no later than the cycle after the last
  // row) still sees its own flit's i_stream, now final.
  assign ct_ld    = ct_valid_r && (ct_vd_r || ct_cut_r || i_stream);
  assign ct_close = ct_valid_r && (ct_vd_r || ct_cut_r);
  assign ovf_now  = out_valid_r && out_ctl_r.tentative && !out_ctl_r.verdict && !i_slot_ready;

  always_comb begin : c_ct_ld
    ct_ctl.tentative = 1'b1;
    ct_ctl.verdict   = ct_vd_r || ct_cut_r;
    ct_ctl.good      = ct_vd_r && i_start && !ovf_flit_r && !ovf_now;
    ct_ctl.flit_tgl  = tgl_r;
    for (int unsigned s = 0; s < SLOTS_PER_ROW; s++) begin
      ct_slots[s] = ct_tag_r[s].valid ? ct_data_r[s*SLOT_W+:SLOT_W] : '0;
    end
  end

  // Every entry of a flit is loaded before its verdict entry and every entry of the next flit
  // after it, so the toggle and the loss flag switch at the verdict's load.
  always_comb begin : c_ct_flit
    tgl_nxt      = ct_close ? !tgl_r : tgl_r;
    ovf_flit_nxt = ct_close ? 1'b0 : (ovf_flit_r || ovf_now);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tgl_r      <= 1'b0;
      ovf_flit_r <= 1'b0;
    end else begin
      tgl_r      <= tgl_nxt;
      ovf_flit_r <= ovf_flit_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output registers: the store-and-forward sequencer or the cut-through stage B (the mode is
  // static while the link is up, so its select is off the timing paths)
  // ---------------------------------------------------------------------------------------
  assign out_ld = ld || ct_ld;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_ctl_r   <= '0;
      ovf_r       <= 1'b0;
    end else begin
      out_valid_r <= out_ld;
      if (out_ld) out_ctl_r <= ct ? ct_ctl : '0;
      ovf_r <= out_valid_r && !i_slot_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_ld) begin
      out_tag_r  <= ct ? ct_tag_r : ld_tag;
      out_data_r <= ct ? ct_slots : ld_slots;
    end
  end

  assign o_slot_valid   = out_valid_r;
  assign o_slot_tag     = out_tag_r;
  assign o_slot_data    = out_data_r;
  assign o_slot_ctl     = out_ctl_r;
  assign o_evt_overflow = ovf_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A new flit's entries never cut into the previous flit's.
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) saf_start |-> !seq_active_r)
  else $error("gys_rx_check_hold: flit accepted while the previous one is still going out");

  a_num_ent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      saf_start |-> (i_num_ent != '0) && (i_num_ent <= ent_cnt_t'(ROWS_PER_FLIT)))
  else $error("gys_rx_check_hold: entry count out of range");

  // The buffer being sent is not the one being written.
  a_buf_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_active_r && i_wr |-> (i_wr_buf != seq_buf_r) || (ent_cnt_t'(i_wr_row) <= seq_ent_r))
  else $error("gys_rx_check_hold: row overwritten before its entry went out");

  // Only entries with a valid slot are sent in store-and-forward (in cut-through a verdict
  // entry may hold none, and a tentative entry of a flit with a bad slot code may lose its
  // slots to the VC range).
  a_entry_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_valid && !ct |-> (o_slot_tag[0].valid))
  else $error("gys_rx_check_hold: entry sent without a valid slot");

  a_ct_vc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_valid && ct |-> (o_slot_tag[0].valid == 1'b0) || (32'(o_slot_tag[0].vc) < NUM_VCS))
  else $error("gys_rx_check_hold: cut-through entry with a valid slot of a VC out of range");

  // Cut-through. Expected entries, from the intake and the stream flag alone: for a flit that
  // streams, a tentative entry 2 cycles after a row e+1 of a data flit whose entry e holds a
  // slot (SLOTS_PER_ROW*e < TYPE); a verdict entry 3 cycles after a data flit's last row, and 2
  // after the cut of a data flit that had its row 1 (its entry 0 holds slot 0); nothing for
  // any other flit.
  logic       a_row1_r;
  logic       a_tent_due;
  logic       a_end_due;
  logic       a_cut_due;
  logic [1:0] a_tent_q;
  logic [2:0] a_end_q;
  logic [1:0] a_cut_q;
  logic       a_seen_r;  // an entry went out since the reset
  logic       a_last_tgl_r;
  logic       a_last_vd_r;
  logic       a_lost_r;  // a tentative entry lost since the last verdict entry

  assign a_tent_due = ct && i_wr && !i_wr_first &&
      ((32'(i_wr_row) - 1) * SLOTS_PER_ROW < 32'(i_ftype));
  assign a_end_due = ct && i_wr_last && (i_ftype != FTYPE_CTRL);
  assign a_cut_due = ct && i_cut && a_row1_r && i_stream;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_row1_r     <= 1'b0;
      a_tent_q     <= '0;
      a_end_q      <= '0;
      a_cut_q      <= '0;
      a_seen_r     <= 1'b0;
      a_last_tgl_r <= 1'b0;
      a_last_vd_r  <= 1'b0;
      a_lost_r     <= 1'b0;
    end else begin
      if (i_cut || i_wr_last || (i_wr && i_wr_first)) a_row1_r <= 1'b0;
      else if (i_wr && (i_ftype != FTYPE_CTRL)) a_row1_r <= 1'b1;
      a_tent_q <= {a_tent_q[0] && i_stream, a_tent_due};
      a_end_q  <= {a_end_q[1], a_end_q[0] && i_stream, a_end_due};
      a_cut_q  <= {a_cut_q[0], a_cut_due};
      if (o_slot_valid) begin
        a_seen_r     <= 1'b1;
        a_last_tgl_r <= o_slot_ctl.flit_tgl;
        a_last_vd_r  <= o_slot_ctl.verdict;
      end
      if (o_slot_valid && o_slot_ctl.verdict) a_lost_r <= 1'b0;
      else if (o_slot_valid && !i_slot_ready) a_lost_r <= 1'b1;
    end
  end

  // At most one entry per cycle: the captures never meet (flits back to back at x8 included),
  // and the two modes never load the output registers together.
  a_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {cap_tent, cap_vd, cap_cut}
  ) && !(ld && ct_valid_r))
  else $error("gys_rx_check_hold: two entries due in one cycle");

  a_ct_tent_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_slot_valid && o_slot_ctl.tentative && !o_slot_ctl.verdict) == a_tent_q[1])
  else $error("gys_rx_check_hold: tentative entry not 2 cycles after its second row");

  // Every data flit that completes or that sent an entry gets exactly one verdict entry.
  a_ct_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_slot_valid && o_slot_ctl.verdict) == (a_end_q[2] || a_cut_q[1]))
  else $error("gys_rx_check_hold: verdict entry missing, extra or out of time");

  a_ct_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_cut_q[1] |-> !o_slot_ctl.good && (o_slot_tag == '0))
  else $error("gys_rx_check_hold: a cut flit's verdict entry is good or holds a slot");

  // A good verdict only for a flit accepted with its slots, none of its entries lost.
  a_ct_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_valid && o_slot_ctl.good |-> o_slot_ctl.verdict && $past(
      i_start
  ) && !a_lost_r)
  else $error("gys_rx_check_hold: good verdict for a flit not accepted or with a lost entry");

  // flit_tgl: constant within a flit, the other value after a verdict.
  a_ct_tgl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ct && o_slot_valid && a_seen_r |-> o_slot_ctl.flit_tgl == (a_last_vd_r ^ a_last_tgl_r))
  else $error("gys_rx_check_hold: flit_tgl changed within a flit or kept across a verdict");

  // Entry control: zero in store-and-forward; tentative on every cut-through entry, good only
  // with the verdict.
  a_ctl_saf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ct |-> (o_slot_ctl == '0))
  else $error("gys_rx_check_hold: entry control not zero in store-and-forward");

  a_ctl_ct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ct && o_slot_valid |-> o_slot_ctl.tentative && (o_slot_ctl.verdict || !o_slot_ctl.good))
  else $error("gys_rx_check_hold: cut-through entry not tentative, or good without a verdict");

  a_ct_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_valid |-> !$isunknown(o_slot_ctl))
  else $error("gys_rx_check_hold: entry offered with unknown entry control");
`endif

endmodule
