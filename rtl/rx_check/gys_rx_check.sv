// gys_rx_check: receive link layer: CRC-32, header checks, sequence check, slot output.
//
// Function:   rows from gys_mlane go into the CRC (gys_crc32_row, two stages) and a two-flit
//             hold buffer; the header is decoded while the flit arrives. When the CRC is known
//             the flit is classified by the receiver rules: an accepted data flit (SEQ = E)
//             sends its slots as entries and ACKs; a CRC failure or a SEQ gap opens an error
//             episode with one o_nack_req; duplicates are dropped; control flits give ACK,
//             NACK, credit and init fields. ACK and CREDIT come from every CRC-good non-null
//             flit that is not a bad control flit; o_fe_credit moves forward only. FEC mode:
//             the decoder's verdict of a copy (t+1) goes with it to the decision: a drop copy
//             is discarded unseen, an uncorrectable copy is a CRC failure, TYPE 15 a bad slot.
//             Cut-through: only a data flit whose SEQ is E streams entries (decided from row 0).
// Latency:    last row of a flit in cycle t: verdict in t+1, classification in t+2 (with the
//             CRC), o_nack_req, o_rx_*, o_local_* and the first slot entry in t+3; events in
//             t+3. FEC mode adds no cycle.
// Handshakes: rows have no back-pressure. o_slot_valid is a one-cycle offer (i_slot_ready low
//             then is an overflow). All other outputs are single-cycle pulses with their data,
//             except o_local_ack and o_fe_credit (levels).
module gys_rx_check #(
    parameter int unsigned ROW_W = 512,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned REPLAY_DEPTH = 64,
    parameter logic [7:0] CFG_ID = 8'h77
) (
    // Clock and reset (link reset)
    input logic i_clk,
    input logic i_rst_n,
    // Rows from gys_mlane
    input logic i_row_valid,
    input logic [ROW_W-1:0] i_row_data,
    input logic i_row_first,
    input logic i_lanes_up,
    input logic i_init_done,
    // FEC mode and the decoder's verdict of the copy whose last row came in the cycle before
    input logic i_fec_mode,
    input logic i_vrd_valid,
    input logic i_vrd_drop,
    input logic i_vrd_uncorr,
    // Receive mode (stable while the link is up)
    input gys_pkg::rx_mode_e i_rx_mode,
    // Accepted slots to the lane-to-core FIFO
    output logic o_slot_valid,
    input logic i_slot_ready,
    output gys_pkg::slot_tag_t [ROW_W/gys_pkg::SLOT_W-1:0] o_slot_tag,
    output logic [ROW_W/gys_pkg::SLOT_W-1:0][gys_pkg::SLOT_W-1:0] o_slot_data,
    output gys_pkg::entry_ctl_t o_slot_ctl,
    // To this end's replay unit
    output logic o_rx_ack_valid,
    output gys_pkg::seq_t o_rx_ack,
    output logic o_rx_nack,
    output logic o_rx_init_valid,
    output gys_pkg::init_fields_t o_rx_init,
    output logic o_rx_other_valid,
    output gys_pkg::seq_t o_local_ack,
    output logic o_local_acc,
    output logic o_nack_req,
    // Far-end credit grants, cumulative (to gys_credit through a snapshot crossing)
    output gys_pkg::credit_t [NUM_VCS-1:0] o_fe_credit,
    // Events
    output logic o_evt_rx_data,
    output logic o_evt_rx_ctrl,
    output logic o_evt_crc_err,
    output logic o_evt_seq_gap,
    output logic o_evt_dup,
    output logic o_evt_episode,
    output logic o_evt_bad_ctrl,
    output logic o_evt_bad_slot,
    output logic o_evt_slot_overflow
);

  import gys_pkg::*;

  localparam int unsigned NUM_LANES = ROW_W / BLOCK_W;
  localparam int unsigned ROWS_PER_FLIT = FLIT_W / ROW_W;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS_PER_FLIT);
  localparam int unsigned ENT_CNT_W = $clog2(ROWS_PER_FLIT + 1);
  localparam int unsigned POSITIONS = FLIT_W / SLOT_W;
  localparam int unsigned LOW_W = CTL_INIT_LSB + SLOT_W;  // header, slots 0 and 1
  localparam int unsigned CRC_FIELD_LSB = ROW_W - CRC_W;
  localparam int unsigned VCI_W = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1;
  localparam int unsigned INIT_USED_W = 26;  // SEEN, EPOCH, CFG_ID, ECHO_VALID, ECHO
  localparam int unsigned KIND_LAST = 5;  // CK_RESYNC, the highest defined kind
  localparam seq_t GAP_MAX = seq_t'(511);  // (SEQ - E) mod 1024 in 1..511 is a gap

  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [ENT_CNT_W-1:0] ent_cnt_t;
  typedef logic [FLIT_W-1:0] flit_mask_t;

  localparam row_idx_t ROW_LAST = row_idx_t'(ROWS_PER_FLIT - 1);

  // Must-be-zero bits of a control flit (the CRC field excluded). COMMON holds for every kind:
  // header reserved bits, the unused bits of each credit count and the counts of VCs at or above
  // NUM_VCS, the reserved bits of the init fields, slots 2 to 14. The null idle flit also has
  // ACK, the counts and the init fields zero; kinds other than CK_INIT have the init fields zero.
  function automatic flit_mask_t mz_common();
    flit_mask_t m;
    m = '0;
    for (int unsigned b = 8; b < ACK_LSB; b++) m[b] = 1'b1;
    for (int unsigned b = ACK_LSB + ACK_W; b < HDR_W; b++) m[b] = 1'b1;
    for (int unsigned v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
      for (int unsigned b = 0; b < CTL_CREDIT_STRIDE; b++) begin
        if ((v >= NUM_VCS) || (b >= CREDIT_W)) m[ctl_credit_lsb(v)+b] = 1'b1;
      end
    end
    for (int unsigned b = CTL_INIT_LSB + INIT_USED_W; b < CRC_LSB; b++) m[b] = 1'b1;
    return m;
  endfunction

  function automatic flit_mask_t mz_init_fields();
    flit_mask_t m;
    m = '0;
    for (int unsigned b = 0; b < INIT_USED_W; b++) m[CTL_INIT_LSB+b] = 1'b1;
    return m;
  endfunction

  function automatic flit_mask_t mz_null();
    flit_mask_t m;
    m = mz_init_fields();
    for (int unsigned b = 0; b < ACK_W; b++) m[ACK_LSB+b] = 1'b1;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      for (int unsigned b = 0; b < CREDIT_W; b++) m[ctl_credit_lsb(v)+b] = 1'b1;
    end
    return m;
  endfunction

  localparam flit_mask_t MZ_COMMON = mz_common();
  localparam flit_mask_t MZ_NOINIT = mz_init_fields();
  localparam flit_mask_t MZ_NULL = mz_null();

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!gys_cfg_pkg::params_ok(
          NUM_LANES, NUM_VCS, ROW_W, REPLAY_DEPTH, 1024, 16, 1, 4
      ) || (ROW_W < 128)) begin : g_bad_param
    $error("gys_rx_check: illegal ROW_W, NUM_VCS or REPLAY_DEPTH");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  // Intake (cycle t of the last row)
  logic                         row_acc;  // row belongs to an open flit
  logic                         row_last;
  row_idx_t                     row_idx;
  logic                         in_flit_r;
  logic                         in_flit_nxt;
  row_idx_t                     rcnt_r;  // index of the next row
  row_idx_t                     rcnt_nxt;
  logic                         wbuf_r;  // hold buffer being written
  logic                         wbuf_nxt;
  dhdr_t                        hdr_r;  // header of the open flit
  ckind_e                       row_kind;
  logic                         row_mz_hit;  // nonzero must-be-zero bit in this row
  logic                         mz_acc_r;
  logic                         mz_acc_nxt;

  // C1: flit complete (t+1)
  logic                         c1_valid_r;
  logic                         c1_buf_r;
  dhdr_t                        c1_hdr_r;
  logic                         c1_mz_r;
  logic         [    CRC_W-1:0] c1_crc_r;
  logic         [    LOW_W-1:0] c1_low;
  ckind_e                       c1_kind;
  logic                         c1_ctrl;
  logic                         c1_bad_slot;
  slot_tag_t    [POSITIONS-1:0] c1_tags;
  ent_cnt_t                     c1_num_ent;
  credit_t      [  NUM_VCS-1:0] c1_cval;
  logic         [  NUM_VCS-1:0] c1_cupd;
  init_fields_t                 c1_init;
  seq_t                         c1_dist;  // (SEQ - E) mod 1024
  logic         [    VCI_W-1:0] c1_vc;

  // C2: classified, waiting for the CRC (t+2)
  logic                         c2_valid_r;
  logic                         c2_drop_r;  // FEC drop copy: discarded whole
  logic                         c2_unc_r;  // FEC uncorrectable copy: a CRC failure
  logic                         c2_buf_r;
  logic                         c2_ctrl_r;
  ckind_e                       c2_kind_r;
  logic                         c2_bad_ctrl_r;
  logic                         c2_bad_slot_r;
  logic                         c2_eq_r;
  logic                         c2_gap_r;
  seq_t                         c2_seq_r;
  seq_t                         c2_ack_r;
  logic         [    CRC_W-1:0] c2_crc_r;
  slot_tag_t    [POSITIONS-1:0] c2_tags_r;
  ent_cnt_t                     c2_num_ent_r;
  credit_t      [  NUM_VCS-1:0] c2_cval_r;
  logic         [  NUM_VCS-1:0] c2_cupd_r;
  init_fields_t                 c2_init_r;

  // Decision (t+2)
  logic                         c2_live;  // a copy to decide: complete and not dropped
  logic                         crc_valid;
  logic                         crc_last;
  logic         [    CRC_W-1:0] crc_val;
  logic                         crc_ok;
  logic                         good;  // CRC-good, not a bad control flit
  logic                         take_fields;  // ACK and credit taken
  logic                         is_null;
  logic                         is_init;
  logic                         is_resync;
  logic                         d_accept;
  logic                         d_error;
  logic                         d_dup;
  logic                         d_open;
  logic                         d_fwd;

  seq_t                         l_r;  // L: last accepted SEQ
  seq_t                         l_nxt;
  logic                         episode_r;
  logic                         episode_nxt;
  credit_t      [  NUM_VCS-1:0] fe_r;
  credit_t      [  NUM_VCS-1:0] fe_nxt;

  // Slot entries
  logic                         row_cut;  // the open flit is abandoned
  seq_t                         row_seq;  // SEQ and TYPE of a first row at the input
  ftype_t                       row_ftype;
  logic                         row_e1;  // its SEQ is L+1
  logic                         row_e2;  // its SEQ is L+2
  logic                         str_r;  // cut-through: the open flit streams its entries
  logic                         str_nxt;
  logic                         str2_r;  // the same should the flit before it be accepted
  logic                         str2_nxt;
  logic                         c1_data;  // a data flit's last row came in the cycle before

  // Registered outputs
  logic                         rx_ack_valid_r;
  seq_t                         rx_ack_r;
  logic                         rx_nack_r;
  logic                         rx_init_valid_r;
  init_fields_t                 rx_init_r;
  logic                         rx_other_r;
  logic                         local_acc_r;
  logic                         nack_req_r;
  logic                         evt_rx_data_r;
  logic                         evt_rx_ctrl_r;
  logic                         evt_crc_err_r;
  logic                         evt_seq_gap_r;
  logic                         evt_dup_r;
  logic                         evt_episode_r;
  logic                         evt_bad_ctrl_r;
  logic                         evt_bad_slot_r;

  // ---------------------------------------------------------------------------------------
  // Intake: row index, flit framing, hold-buffer write
  // ---------------------------------------------------------------------------------------
  // A row without i_row_first outside an open flit is the rest of a flit cut by a retrain:
  // dropped. A first row inside an open flit abandons the open one.
  assign row_acc  = i_row_valid && i_lanes_up && (i_row_first || in_flit_r);
  assign row_idx  = i_row_first ? '0 : rcnt_r;
  assign row_last = row_acc && (row_idx == ROW_LAST);

  always_comb begin : c_intake
    in_flit_nxt = in_flit_r;
    rcnt_nxt    = rcnt_r;
    wbuf_nxt    = wbuf_r;
    if (!i_lanes_up) begin
      in_flit_nxt = 1'b0;
      rcnt_nxt    = '0;
    end else if (row_acc) begin
      in_flit_nxt = !row_last;
      rcnt_nxt    = row_last ? '0 : row_idx + row_idx_t'(1);
      if (row_last) wbuf_nxt = !wbuf_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flit_r <= 1'b0;
      rcnt_r    <= '0;
      wbuf_r    <= 1'b0;
    end else begin
      in_flit_r <= in_flit_nxt;
      rcnt_r    <= rcnt_nxt;
      wbuf_r    <= wbuf_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_acc && i_row_first) begin
      hdr_r <= dhdr_t'(i_row_data[HDR_W-1:0]);
    end
  end

  // Must-be-zero bits of a control flit, collected row by row (used only if TYPE = 0).
  always_comb begin : c_mz
    logic [ROW_W-1:0] m_common;
    logic [ROW_W-1:0] m_null;
    logic [ROW_W-1:0] m_noinit;
    m_common = MZ_COMMON[int'(row_idx)*ROW_W+:ROW_W];
    m_null = MZ_NULL[int'(row_idx)*ROW_W+:ROW_W];
    m_noinit = MZ_NOINIT[int'(row_idx)*ROW_W+:ROW_W];
    row_kind = i_row_first ? ckind_e'(i_row_data[CKIND_LSB+:CKIND_W]) :
        ckind_e'(hdr_r[CKIND_LSB+:CKIND_W]);
    row_mz_hit = (|(i_row_data & m_common)) ||
        ((row_kind == CK_NULL) && (|(i_row_data & m_null))) ||
        ((row_kind != CK_INIT) && (|(i_row_data & m_noinit)));
    mz_acc_nxt = (i_row_first ? 1'b0 : mz_acc_r) || row_mz_hit;
  end

  always_ff @(posedge i_clk) begin
    if (row_acc) begin
      mz_acc_r <= mz_acc_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // CRC, two stages: the finished CRC of a flit whose last row came in cycle t is in t+2
  // ---------------------------------------------------------------------------------------
  gys_crc32_row #(
      .ROW_W(ROW_W)
  ) u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(row_acc),
      .i_first(i_row_first),
      .i_last (row_idx == ROW_LAST),
      .i_data (i_row_data),
      .o_valid(crc_valid),
      .o_last (crc_last),
      .o_crc  (crc_val)
  );

  // ---------------------------------------------------------------------------------------
  // C1: the complete flit's header, collected flags and received CRC
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= row_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_last) begin
      c1_buf_r <= wbuf_r;
      c1_hdr_r <= hdr_r;
      c1_mz_r  <= mz_acc_nxt;
      c1_crc_r <= i_row_data[CRC_FIELD_LSB+:CRC_W];
    end
  end

  // Data-flit slot codes and tags
  gys_rx_check_hdr #(
      .ROW_W  (ROW_W),
      .NUM_VCS(NUM_VCS)
  ) u_hdr (
      .i_fec_mode (i_fec_mode),
      .i_ftype    (c1_hdr_r.ftype),
      .i_poison   (c1_hdr_r.poison),
      .i_slot_code(c1_hdr_r.slot_code),
      .o_bad_slot (c1_bad_slot),
      .o_tags     (c1_tags),
      .o_num_ent  (c1_num_ent)
  );

  // Control fields from the hold buffer; credit candidates; distance of SEQ from E. L and
  // o_fe_credit are final here: the previous flit was decided at least two cycles ago.
  assign c1_kind = ckind_e'(c1_hdr_r[CKIND_LSB+:CKIND_W]);
  assign c1_ctrl = (c1_hdr_r.ftype == FTYPE_CTRL);
  assign c1_init = init_fields_t'(c1_low[CTL_INIT_LSB+:SLOT_W]);
  assign c1_dist = c1_hdr_r.seq - (l_r + seq_t'(1));
  assign c1_vc   = (NUM_VCS > 1) ? c1_hdr_r.seq[VCI_W-1:0] : '0;

  always_comb begin : c_credit_cand
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (c1_ctrl) begin
        c1_cval[v] = c1_low[ctl_credit_lsb(v)+:CREDIT_W];
        c1_cupd[v] = credit_fwd(fe_r[v], c1_cval[v]);
      end else begin
        c1_cval[v] = c1_hdr_r.credit;
        c1_cupd[v] = (c1_vc == VCI_W'(v)) && credit_fwd(fe_r[v], c1_hdr_r.credit);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
    end else begin
      c2_valid_r <= c1_valid_r;
    end
  end

  // FEC verdict: it comes one cycle after the copy's last row, the cycle the copy is in C1,
  // and is registered with it, so it meets the CRC result at the decision (t+2) with no cycle
  // added. With the mode low the verdict inputs are ignored.
  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      c2_drop_r <= i_fec_mode && i_vrd_valid && i_vrd_drop;
      c2_unc_r  <= i_fec_mode && i_vrd_valid && i_vrd_uncorr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      c2_buf_r <= c1_buf_r;
      c2_ctrl_r <= c1_ctrl;
      c2_kind_r <= c1_kind;
      c2_bad_ctrl_r <= c1_mz_r || (32'(c1_kind) > KIND_LAST) ||
          ((c1_kind == CK_INIT) && (c1_init.cfg_id != CFG_ID));
      c2_bad_slot_r <= c1_bad_slot;
      c2_eq_r <= (c1_dist == '0);
      c2_gap_r <= (c1_dist != '0) && (c1_dist <= GAP_MAX);
      c2_seq_r <= c1_hdr_r.seq;
      c2_ack_r <= c1_hdr_r.ack;
      c2_crc_r <= c1_crc_r;
      c2_tags_r <= c1_tags;
      c2_num_ent_r <= c1_num_ent;
      c2_cval_r <= c1_cval;
      c2_cupd_r <= c1_cupd;
      c2_init_r <= c1_init;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Decision (t+2): receiver rules
  // ---------------------------------------------------------------------------------------
  // A drop copy is not decided at all: no CRC check, no field, no event, no sequencing; its
  // second copy follows. An uncorrectable copy fails as a CRC failure whatever its CRC field.
  assign c2_live     = c2_valid_r && !c2_drop_r;
  assign crc_ok      = c2_live && !c2_unc_r && (crc_val == c2_crc_r);
  assign is_null     = c2_ctrl_r && (c2_kind_r == CK_NULL);
  assign good        = crc_ok && !(c2_ctrl_r && c2_bad_ctrl_r);
  // Before the handshake completes only CK_INIT gives its fields, and no flit gives credit:
  // after this end's link reset the far end may still send flits of the old session, and its
  // first CK_INIT flits may carry counts from before its own reset. The far end's CK_INIT
  // flits sent after this end is initialized carry the counts again (cumulative values).
  assign is_init     = c2_ctrl_r && (c2_kind_r == CK_INIT);
  assign take_fields = good && !is_null && (i_init_done || is_init);
  // o_rx_other_valid, which ends CK_INIT in place of null flits at gys_replay, is for neither
  // CK_INIT nor CK_RESYNC: a far end not yet initialized sends CK_RESYNC after a retrain too.
  assign is_resync   = c2_ctrl_r && (c2_kind_r == CK_RESYNC);
  // Data flits count for sequencing only once the link is initialized.
  assign d_accept    = good && !c2_ctrl_r && i_init_done && c2_eq_r;
  assign d_error     = c2_live && i_init_done && (!crc_ok || (good && !c2_ctrl_r && c2_gap_r));
  assign d_dup       = good && !c2_ctrl_r && i_init_done && !c2_eq_r && !c2_gap_r;
  assign d_open      = d_error && !episode_r;
  assign d_fwd       = d_accept && !c2_bad_slot_r;

  always_comb begin : c_state
    l_nxt       = l_r;
    episode_nxt = episode_r;
    fe_nxt      = fe_r;
    if (d_accept) begin
      l_nxt       = c2_seq_r;
      episode_nxt = 1'b0;
    end else if (d_open) begin
      episode_nxt = 1'b1;
    end
    if (take_fields && i_init_done) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (c2_cupd_r[v]) fe_nxt[v] = c2_cval_r[v];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_r       <= ACK_NONE;
      episode_r <= 1'b0;
      fe_r      <= '0;
    end else begin
      l_r       <= l_nxt;
      episode_r <= episode_nxt;
      fe_r      <= fe_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_ack_valid_r  <= 1'b0;
      rx_nack_r       <= 1'b0;
      rx_init_valid_r <= 1'b0;
      rx_other_r      <= 1'b0;
      local_acc_r     <= 1'b0;
      nack_req_r      <= 1'b0;
      evt_rx_data_r   <= 1'b0;
      evt_rx_ctrl_r   <= 1'b0;
      evt_crc_err_r   <= 1'b0;
      evt_seq_gap_r   <= 1'b0;
      evt_dup_r       <= 1'b0;
      evt_episode_r   <= 1'b0;
      evt_bad_ctrl_r  <= 1'b0;
      evt_bad_slot_r  <= 1'b0;
    end else begin
      rx_ack_valid_r  <= take_fields;
      rx_nack_r       <= take_fields && c2_ctrl_r && (c2_kind_r == CK_NACK);
      rx_init_valid_r <= take_fields && c2_ctrl_r && (c2_kind_r == CK_INIT);
      rx_other_r      <= take_fields && !is_init && !is_resync;
      local_acc_r     <= d_accept;
      nack_req_r      <= d_open;
      evt_rx_data_r   <= d_accept;
      evt_rx_ctrl_r   <= take_fields && c2_ctrl_r;
      evt_crc_err_r   <= c2_live && !crc_ok;
      evt_seq_gap_r   <= good && !c2_ctrl_r && i_init_done && c2_gap_r;
      evt_dup_r       <= d_dup;
      evt_episode_r   <= d_open;
      evt_bad_ctrl_r  <= crc_ok && c2_ctrl_r && c2_bad_ctrl_r;
      evt_bad_slot_r  <= d_accept && c2_bad_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_fields) begin
      rx_ack_r  <= c2_ack_r;
      rx_init_r <= c2_init_r;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cut-through stream decision: only a data flit whose SEQ is E at its decision can be
  // accepted; any other flit is discarded whatever its CRC, so it streams no entry and costs
  // the receive buffer no rollback. E is known from row 0's header: at most one earlier flit is
  // still undecided then (complete flits are ROWS_PER_FLIT >= 4 rows apart, and a flit is
  // decided 2 cycles after its last row), and its acceptance moves E by one. Its decision comes
  // in the cycle of row 0 (taken at once) or of row 1 (str2_r); so str_r is final from the
  // cycle after row 1 and stays the open flit's until the end of the cycle after its last row.
  // ---------------------------------------------------------------------------------------
  assign row_seq   = i_row_data[SEQ_LSB+:SEQ_W];
  assign row_ftype = i_row_data[TYPE_LSB+:TYPE_W];
  assign row_e1    = (row_seq == l_r + seq_t'(1));
  assign row_e2    = (row_seq == l_r + seq_t'(2));

  always_comb begin : c_stream
    str_nxt  = str_r;
    str2_nxt = str2_r;
    if (row_acc && i_row_first) begin
      str_nxt  = (row_ftype != FTYPE_CTRL) && (d_accept ? row_e2 : row_e1);
      str2_nxt = (row_ftype != FTYPE_CTRL) && row_e2;
    end else if (d_accept) begin
      str_nxt = str2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      str_r  <= 1'b0;
      str2_r <= 1'b0;
    end else begin
      str_r  <= str_nxt;
      str2_r <= str2_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Hold buffers and slot entries
  // ---------------------------------------------------------------------------------------
  // Store-and-forward: d_fwd starts the flit's entries. Cut-through: the entries leave as the
  // rows arrive and d_fwd is the flit's verdict; the decision itself is the same in both modes.
  assign row_cut = in_flit_r && (!i_lanes_up || (i_row_valid && i_row_first));
  assign c1_data = c1_valid_r && !c1_ctrl;

  gys_rx_check_hold #(
      .ROW_W  (ROW_W),
      .NUM_VCS(NUM_VCS),
      .LOW_W  (LOW_W)
  ) u_hold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx_mode     (i_rx_mode),
      .i_wr          (row_acc),
      .i_wr_buf      (wbuf_r),
      .i_wr_row      (row_idx),
      .i_wr_data     (i_row_data),
      .i_wr_first    (i_row_first),
      .i_wr_last     (row_last),
      .i_ftype       (hdr_r.ftype),
      .i_poison      (hdr_r.poison),
      .i_slot_code   (hdr_r.slot_code),
      .i_cut         (row_cut),
      .i_stream      (str_r),
      .i_low_buf     (c1_buf_r),
      .o_low_data    (c1_low),
      .i_done        (c1_data),
      .i_start       (d_fwd),
      .i_start_buf   (c2_buf_r),
      .i_num_ent     (c2_num_ent_r),
      .i_tags        (c2_tags_r),
      .o_slot_valid  (o_slot_valid),
      .i_slot_ready  (i_slot_ready),
      .o_slot_tag    (o_slot_tag),
      .o_slot_data   (o_slot_data),
      .o_slot_ctl    (o_slot_ctl),
      .o_evt_overflow(o_evt_slot_overflow)
  );

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign o_rx_ack_valid   = rx_ack_valid_r;
  assign o_rx_ack         = rx_ack_r;
  assign o_rx_nack        = rx_nack_r;
  assign o_rx_init_valid  = rx_init_valid_r;
  assign o_rx_init        = rx_init_r;
  assign o_rx_other_valid = rx_other_r;
  assign o_local_ack      = l_r;
  assign o_local_acc      = local_acc_r;
  assign o_nack_req       = nack_req_r;
  assign o_fe_credit      = fe_r;
  assign o_evt_rx_data    = evt_rx_data_r;
  assign o_evt_rx_ctrl    = evt_rx_ctrl_r;
  assign o_evt_crc_err    = evt_crc_err_r;
  assign o_evt_seq_gap    = evt_seq_gap_r;
  assign o_evt_dup        = evt_dup_r;
  assign o_evt_episode    = evt_episode_r;
  assign o_evt_bad_ctrl   = evt_bad_ctrl_r;
  assign o_evt_bad_slot   = evt_bad_slot_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The CRC pipeline and the classification pipeline finish the same flit in the same cycle.
  a_crc_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_valid_r == (crc_valid && crc_last))
  else $error("gys_rx_check: CRC result and classified flit out of step");

  // Exactly one NACK request per episode: only when no episode is open.
  a_one_nack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d_open |-> !episode_r)
  else $error("gys_rx_check: NACK requested inside an open episode");

  a_episode_nack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !episode_r && episode_nxt |-> d_open)
  else $error("gys_rx_check: episode opened without a NACK request");

  // An episode closes only with the expected flit accepted.
  a_episode_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) episode_r && !episode_nxt |-> d_accept)
  else $error("gys_rx_check: episode closed without the expected flit");

  // Before the link-init handshake nothing is sequenced: no episode, no acceptance.
  a_init_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (d_open || d_accept || d_dup) |-> i_init_done)
  else $error("gys_rx_check: data flit sequenced before the link-init handshake");

  // Outputs to the replay unit: a NACK comes with its ACK; CK_INIT and other flits exclusive.
  a_rx_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!rx_nack_r || rx_ack_valid_r) && !(rx_init_valid_r && rx_other_r))
  else $error("gys_rx_check: NACK without its ACK, or CK_INIT reported as another flit");

  // Neither CK_INIT nor CK_RESYNC, which a far end sends before it is initialized, is reported
  // as another flit.
  a_rx_other_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (is_init || is_resync) |=> !rx_other_r)
  else $error("gys_rx_check: CK_INIT or CK_RESYNC reported as another flit");

  // Slot entries: known tags when offered, only for accepted flits.
  a_slot_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_valid |-> !$isunknown(o_slot_tag))
  else $error("gys_rx_check: slot entry offered with unknown tags");

  // Classification outcomes of a data flit are exclusive.
  a_class_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {d_accept, d_error && crc_ok, d_dup}
  ))
  else $error("gys_rx_check: data flit classified twice");

  // L moves by one accepted flit at a time.
  a_l_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (l_nxt != l_r) |-> (l_nxt == l_r + seq_t'(1)))
  else $error("gys_rx_check: L moved by more than one");

  // Far-end credit only moves forward.
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_a_credit
    a_credit_fwd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (fe_nxt[v] != fe_r[v]) |-> credit_fwd(
        fe_r[v], fe_nxt[v]
    ))
    else $error("gys_rx_check: far-end credit moved backward");
  end

  // Nothing from a flit with a failed CRC.
  a_crc_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (d_fwd || take_fields) |-> crc_ok)
  else $error("gys_rx_check: fields taken from a flit with a failed CRC");

  // Cut-through: a data flit streams exactly when its SEQ is E at its decision (C1 reads the
  // final L), so no flit that can be accepted is left without its entries.
  a_stream_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c1_valid_r && !c1_ctrl |-> (str_r == (c1_dist == '0)))
  else $error("gys_rx_check: stream decision of a data flit differs from its SEQ check");

  // The open flit's last row arrived with the lanes down: the row is dropped here, but gys_fec
  // still gives that copy its verdict in the next cycle (FEC page, stream and verdicts).
  logic a_last_down_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_last_down_r <= 1'b0;
    end else begin
      a_last_down_r <= i_row_valid && !i_lanes_up && in_flit_r && !i_row_first &&
          (rcnt_r == ROW_LAST);
    end
  end

  // FEC verdicts: one per copy whose last row came the cycle before, complete here or dropped
  // with the lanes down (while the lanes are up every complete copy has one); drop and
  // uncorrectable exclusive.
  a_vrd_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fec_mode && i_vrd_valid |-> c1_valid_r || a_last_down_r)
  else $error("gys_rx_check: FEC verdict without a copy whose last row came the cycle before");

  a_vrd_every :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fec_mode && c1_valid_r && i_lanes_up |-> i_vrd_valid)
  else $error("gys_rx_check: FEC mode, copy without a verdict");

  a_vrd_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fec_mode && i_vrd_valid |-> !(i_vrd_drop && i_vrd_uncorr))
  else $error("gys_rx_check: FEC verdict both drop and uncorrectable");

  // A drop copy leaves no trace.
  a_drop_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_valid_r && c2_drop_r |-> !take_fields && !d_accept && !d_error && !d_dup && !crc_ok)
  else $error("gys_rx_check: a FEC drop copy was used");

  // The mode changes only with no flit open or being decided.
  a_fec_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      i_fec_mode
  ) |-> !in_flit_r && !c1_valid_r && !c2_valid_r)
  else $error("gys_rx_check: FEC mode changed with a flit in the receive check");

  // The receive mode changes only with no flit open, being decided or sending entries.
  a_mode_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      i_rx_mode
  ) |-> !in_flit_r && !c1_valid_r && !c2_valid_r && !o_slot_valid)
  else $error("gys_rx_check: receive mode changed with a flit in the receive check");

  a_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> !$isunknown(
      {i_row_first, i_row_data}
  ))
  else $error("gys_rx_check: row or its first flag unknown");
`endif

endmodule
