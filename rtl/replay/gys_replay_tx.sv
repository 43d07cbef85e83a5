// gys_replay_tx: framer datapath: issue, replay buffer, send-time fields, CRC, row output.
//
// Function:   starts a flit on one of i_start_new (rows from the stage, written through into the
//             replay buffer at entry SEQ mod REPLAY_DEPTH), i_start_replay (rows read from the
//             buffer) or i_start_ctrl (rows generated), only when o_boundary. Rows are issued
//             one per cycle while fewer than OWED_MAX rows are owed to gys_mlane. The send-time
//             bits (i_start_patch: ACK and CREDIT, or the whole control content, flit bits 0 to
//             PATCH_W-1) are XORed into the low rows and their linear CRC contribution into the
//             stored CRC (data) or into the null-flit CRC (control). Each start's tag (what
//             the flit counts as) waits in a queue until the flit's last row is taken, which
//             gives o_sent with that tag; a flush discards the tags of the flits it discards.
// Latency:    2 cycles from a start to its first row at o_row_*: issue (RAM access), send stage
//             (patch, CRC fix, output FIFO write), then the FIFO head. o_sent is combinational
//             in the cycle the last row is taken.
// Handshakes: o_row_valid/i_row_ready (AXI rules); a flit's rows follow back to back once the
//             first is taken. With i_stop, once the output is at a flit boundary (at once with
//             i_drop) every row issued but not taken is discarded and o_boundary stays low.
module gys_replay_tx #(
    parameter int unsigned ROW_W = 512,
    parameter int unsigned REPLAY_DEPTH = 64,
    parameter int unsigned PATCH_W = 352,
    parameter int unsigned TAG_W = 8
) (
    // Clock and reset (link reset)
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Flit start from the framer decision (at most one start per cycle)
    output logic                            o_boundary,
    input  logic                            i_start_new,
    input  logic                            i_start_replay,
    input  logic                            i_start_ctrl,
    input  logic [$clog2(REPLAY_DEPTH)-1:0] i_start_entry,
    input  logic [             PATCH_W-1:0] i_start_patch,
    input  logic                            i_start_inj_crc,    // invert a CRC bit of this flit
    input  logic [               TAG_W-1:0] i_start_tag,        // what the flit counts as
    // Stage head (new flits)
    output logic                            o_stage_pop,
    output logic                            o_stage_pop_first,
    input  logic [               ROW_W-1:0] i_stage_data,
    // Stop and drop
    input  logic                            i_stop,
    input  logic                            i_drop,
    // Rows to gys_mlane
    output logic                            o_row_valid,
    input  logic                            i_row_ready,
    output logic [               ROW_W-1:0] o_row_data,
    output logic                            o_row_first,
    // Flit on the lanes: its last row taken (no flush can discard it any more), with its tag
    output logic                            o_sent,
    output logic [               TAG_W-1:0] o_sent_tag
);

  import gys_pkg::*;

  localparam int unsigned ROWS_PER_FLIT = FLIT_W / ROW_W;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS_PER_FLIT);
  localparam int unsigned ENTRY_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned RAM_DEPTH = REPLAY_DEPTH * ROWS_PER_FLIT;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned CRC_FIELD_LSB = ROW_W - CRC_W;
  // Rows owed to gys_mlane (issued, not yet taken) that still allow an issue: one row in the
  // send stage, one at the FIFO head being taken and one written behind it keep a one-row-per-
  // cycle pull fed; more would only add latency between a decision and the wire.
  localparam int unsigned OWED_MAX = 3;
  localparam int unsigned OUT_DEPTH = OWED_MAX + 1;
  localparam int unsigned OWED_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PATCH_ROWS = (PATCH_W + ROW_W - 1) / ROW_W;
  localparam int unsigned PATCH_EXT_W = PATCH_ROWS * ROW_W;
  // Flits started and not yet sent: the one whose rows are being taken and the one being
  // issued. A start needs the flit before it wholly issued with fewer than OWED_MAX rows owed,
  // so with at least OWED_MAX rows a flit, two flits are open at most.
  localparam int unsigned TAGS = 2;
  localparam int unsigned TAG_LVL_W = $clog2(TAGS + 1);

  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [OWED_W-1:0] owed_t;
  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_t;
  typedef logic [PATCH_W-1:0][CRC_W-1:0] lin_tab_t;

  localparam row_idx_t ROW_LAST = row_idx_t'(ROWS_PER_FLIT - 1);

  // Send-stage source of the row being issued.
  typedef enum logic [1:0] {
    SRC_NEW    = 2'd0,
    SRC_REPLAY = 2'd1,
    SRC_CTRL   = 2'd2
  } src_e;

  // Linear contribution of flit bit p (p < PATCH_W) to the finished CRC-32 of a flit: the CRC
  // register after a one at bit p from a zero register and the 2015-p zero bits after it. The
  // preset and the final complement cancel in the difference of two flits, so the CRC of a
  // flit with bits m changed is the old CRC XOR the contributions of the set bits of m.
  function automatic lin_tab_t crc_lin_tab();
    lin_tab_t t;
    logic [CRC_W-1:0] r;
    for (int unsigned p = 0; p < PATCH_W; p++) t[p] = '0;
    r = crc32_bit(32'h0, 1'b1);
    for (int p = CRC_LSB - 1; p >= 0; p--) begin
      if (p < PATCH_W) t[p] = r;
      r = crc32_bit(r, 1'b0);
    end
    return t;
  endfunction

  localparam lin_tab_t LIN_TAB = crc_lin_tab();

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((ROW_W >= 128) && (ROW_W <= MAX_ROW_W) && ((FLIT_W % ROW_W) == 0))) begin : g_bad_param
    $error("gys_replay_tx: ROW_W must divide the flit and lie in 128..512");
  end
  if (!(gys_cfg_pkg::is_pow2(
          REPLAY_DEPTH
      ) && (REPLAY_DEPTH >= 4) && (REPLAY_DEPTH <= 512))) begin : g_bad_depth
    $error("gys_replay_tx: REPLAY_DEPTH must be a power of two in 4..512");
  end
  if (!((PATCH_W > CREDIT_LSB + CREDIT_W) && (PATCH_W <= CRC_LSB))) begin : g_bad_patch
    $error("gys_replay_tx: PATCH_W must cover the header fields and stop below the CRC");
  end
  if (!(ROWS_PER_FLIT > PATCH_ROWS)) begin : g_bad_rows
    $error("gys_replay_tx: the send-time bits must lie below the last row");
  end
  if (!(ROWS_PER_FLIT >= OWED_MAX)) begin : g_bad_tags
    $error("gys_replay_tx: a flit must have at least OWED_MAX rows (two flits open at most)");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                      flush;  // discard everything issued and not taken
  logic                      start;
  logic                      issue;  // a row is issued this cycle
  logic                      issue_out;  // an issued row goes to the output (not a drain row)
  logic                      issue_first;
  logic                      issue_last;
  src_e                      issue_src;
  row_idx_t                  issue_row;
  logic      [  ENTRY_W-1:0] issue_entry;
  logic                      take;  // a row taken by gys_mlane

  logic                      iss_active_r;  // a flit is part-way issued
  logic                      iss_active_nxt;
  row_idx_t                  iss_row_r;  // next row of the open flit
  row_idx_t                  iss_row_nxt;
  src_e                      iss_src_r;
  src_e                      iss_src_nxt;
  logic      [  ENTRY_W-1:0] iss_entry_r;
  logic      [  ENTRY_W-1:0] iss_entry_nxt;
  owed_t                     owed_r;
  owed_t                     owed_nxt;
  row_idx_t                  out_row_r;  // rows of the current flit taken by gys_mlane
  row_idx_t                  out_row_nxt;

  // Send stage (one cycle after the issue)
  logic                      s1_valid_r;
  logic                      s1_valid_nxt;
  logic                      drain;  // finishing a flushed new flit into the buffer
  logic                      drain_r;
  logic                      drain_nxt;
  src_e                      s1_src_r;
  row_idx_t                  s1_row_r;
  logic      [    ROW_W-1:0] s1_stage_r;  // stage row of a new flit
  logic      [  PATCH_W-1:0] patch_r;  // send-time bits of the open flit
  logic                      inj_crc_r;  // the open flit goes out with CRC bit 0 inverted
  crc_t                      fix_r;  // their CRC contribution
  logic                      fix_load_r;  // patch_r was loaded in the previous cycle
  crc_t                      fix_nxt;
  logic      [    ROW_W-1:0] s1_row_data;

  ram_addr_t                 ram_addr;
  logic                      ram_req;
  logic                      ram_we;
  logic      [    ROW_W-1:0] ram_rdata;

  logic                      out_wr_ready;
  logic      [   OWED_W-1:0] out_level;
  logic                      out_rd_valid;
  logic                      out_pop;

  // Tags of the flits started and not yet sent
  logic                      sent;
  logic                      tag_wr_ready;
  logic                      tag_rd_valid;
  logic      [TAG_LVL_W-1:0] tag_level;

  // ---------------------------------------------------------------------------------------
  // Issue: one row per cycle while owed rows allow; a start issues its row 0 at once
  // ---------------------------------------------------------------------------------------
  assign flush = i_drop || (i_stop && (out_row_r == '0));
  // A new flit cut by a flush still has all its rows written into the replay buffer (it holds
  // a SEQ and is replayed later) and popped from the stage, without going to the output.
  assign drain = iss_active_r && (iss_src_r == SRC_NEW) && (flush || drain_r);
  assign o_boundary = !iss_active_r && (owed_r < owed_t'(OWED_MAX)) && !flush && !i_stop;
  assign start = (i_start_new || i_start_replay || i_start_ctrl) && o_boundary;

  always_comb begin : c_issue
    issue       = 1'b0;
    issue_first = 1'b0;
    issue_src   = iss_src_r;
    issue_row   = iss_row_r;
    issue_entry = iss_entry_r;
    if (start) begin
      issue       = 1'b1;
      issue_first = 1'b1;
      issue_row   = '0;
      issue_entry = i_start_entry;
      if (i_start_new) begin
        issue_src = SRC_NEW;
      end else if (i_start_replay) begin
        issue_src = SRC_REPLAY;
      end else begin
        issue_src = SRC_CTRL;
      end
    end else if (iss_active_r && drain) begin
      issue = 1'b1;
    end else if (iss_active_r && (owed_r < owed_t'(OWED_MAX)) && !flush) begin
      issue = 1'b1;
    end
    issue_last = (issue_row == ROW_LAST);
  end

  always_comb begin : c_iss_state
    iss_active_nxt = iss_active_r;
    iss_row_nxt    = iss_row_r;
    iss_src_nxt    = iss_src_r;
    iss_entry_nxt  = iss_entry_r;
    if (flush && !drain) begin
      iss_active_nxt = 1'b0;
      iss_row_nxt    = '0;
    end else if (issue) begin
      iss_active_nxt = !issue_last;
      iss_row_nxt    = issue_last ? '0 : issue_row + row_idx_t'(1);
      iss_src_nxt    = issue_src;
      iss_entry_nxt  = issue_entry;
    end
  end

  assign take = o_row_valid && i_row_ready;
  // A drain row goes to the replay buffer only. A drain outlives its flush when the stop ends
  // within a flit time of it (a short retrain): its rows are then issued without a flush and
  // must not count as owed, or the boundary would wait for rows that never reach the output.
  assign issue_out = issue && !drain;

  always_comb begin : c_owed
    owed_nxt = owed_r;
    if (flush) begin
      owed_nxt = '0;
    end else if (issue_out && !take) begin
      owed_nxt = owed_r + owed_t'(1);
    end else if (take && !issue_out) begin
      owed_nxt = owed_r - owed_t'(1);
    end
  end

  always_comb begin : c_out_row
    out_row_nxt = out_row_r;
    if (i_drop) begin
      out_row_nxt = '0;
    end else if (take) begin
      out_row_nxt = (out_row_r == ROW_LAST) ? '0 : out_row_r + row_idx_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_active_r <= 1'b0;
      iss_row_r    <= '0;
      iss_src_r    <= SRC_NEW;
      iss_entry_r  <= '0;
      owed_r       <= '0;
      out_row_r    <= '0;
    end else begin
      iss_active_r <= iss_active_nxt;
      iss_row_r    <= iss_row_nxt;
      iss_src_r    <= iss_src_nxt;
      iss_entry_r  <= iss_entry_nxt;
      owed_r       <= owed_nxt;
      out_row_r    <= out_row_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Replay buffer: one port. A new flit is written through as it is sent, a replay reads; the
  // two never share a cycle, so sending and replaying both run at one row per cycle.
  // ---------------------------------------------------------------------------------------
  assign o_stage_pop       = issue && (issue_src == SRC_NEW);
  assign o_stage_pop_first = issue_first;
  assign ram_req           = issue && (issue_src != SRC_CTRL);
  assign ram_we            = (issue_src == SRC_NEW);
  assign ram_addr          = {issue_entry, issue_row};

  gys_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(RAM_DEPTH)
  ) u_buf (
      .i_clk  (i_clk),
      .i_req  (ram_req),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(i_stage_data),
      .o_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Send stage: send-time bits and CRC fix. patch_r is taken with row 0; fix_r follows a
  // cycle later and is used by the last row, at least two cycles after row 0.
  // ---------------------------------------------------------------------------------------
  assign s1_valid_nxt = issue_out && !flush;

  always_comb begin : c_drain
    drain_nxt = drain_r;
    if (drain && issue && issue_last) begin
      drain_nxt = 1'b0;
    end else if (drain) begin
      drain_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= 1'b0;
    end else begin
      drain_r <= drain_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s1_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_src_r <= issue_src;
      s1_row_r <= issue_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && (issue_src == SRC_NEW)) begin
      s1_stage_r <= i_stage_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      patch_r <= i_start_patch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_crc_r <= 1'b0;
    end else if (start) begin
      inj_crc_r <= i_start_inj_crc;
    end
  end

  always_comb begin : c_fix
    fix_nxt = '0;
    for (int unsigned p = 0; p < PATCH_W; p++) begin
      if (patch_r[p]) fix_nxt = fix_nxt ^ LIN_TAB[p];
    end
  end

  // The CRC contribution is taken one cycle after the start, when patch_r holds the new bits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_load_r <= 1'b0;
    end else begin
      fix_load_r <= start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fix_load_r) begin
      fix_r <= fix_nxt;
    end
  end

  always_comb begin : c_s1_row
    logic [PATCH_EXT_W-1:0] patch_ext;
    logic [ROW_W-1:0] base;
    patch_ext = PATCH_EXT_W'(patch_r);
    case (s1_src_r)
      SRC_NEW:    base = s1_stage_r;
      SRC_REPLAY: base = ram_rdata;
      SRC_CTRL: begin
        // Control flit: zero but for the send-time bits; the CRC field starts from the CRC of
        // the all-zero flit.
        base = '0;
        if (s1_row_r == ROW_LAST) base[CRC_FIELD_LSB+:CRC_W] = NULL_FLIT_CRC;
      end
      default: base = '0;
    endcase
    s1_row_data = base;
    for (int unsigned r = 0; r < PATCH_ROWS; r++) begin
      if (s1_row_r == row_idx_t'(r)) s1_row_data = base ^ patch_ext[r*ROW_W+:ROW_W];
    end
    if (s1_row_r == ROW_LAST) begin
      s1_row_data[CRC_FIELD_LSB+:CRC_W] = base[CRC_FIELD_LSB+:CRC_W] ^ fix_r ^ crc_t'(inj_crc_r);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output FIFO: rows to gys_mlane
  // ---------------------------------------------------------------------------------------
  assign out_pop = take;

  gys_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_wr_valid(s1_valid_r),
      .o_wr_ready(out_wr_ready),
      .i_wr_data (s1_row_data),
      .o_rd_valid(out_rd_valid),
      .i_rd_ready(out_pop),
      .o_rd_data (o_row_data),
      .o_level   (out_level)
  );

  assign o_row_valid = out_rd_valid && !flush;
  assign o_row_first = (out_row_r == '0);

  // ---------------------------------------------------------------------------------------
  // Tags: a flit counts once its last row is taken. A flush (never in a cycle with a take or
  // a start) discards every flit issued and not wholly taken, and with them their tags.
  // ---------------------------------------------------------------------------------------
  assign sent = take && (out_row_r == ROW_LAST);

  gys_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_tags (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_wr_valid(start),
      .o_wr_ready(tag_wr_ready),
      .i_wr_data (i_start_tag),
      .o_rd_valid(tag_rd_valid),
      .i_rd_ready(sent),
      .o_rd_data (o_sent_tag),
      .o_level   (tag_level)
  );

  assign o_sent = sent;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_start_new, i_start_replay, i_start_ctrl}
  ))
  else $error("gys_replay_tx: more than one flit start in a cycle");

  a_start_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start_new || i_start_replay || i_start_ctrl) |-> o_boundary)
  else $error("gys_replay_tx: flit started off a boundary");

  a_owed_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= owed_t'(OUT_DEPTH))
  else $error("gys_replay_tx: more rows owed than the output FIFO holds");

  // Every owed row is in the send stage or in the output FIFO.
  a_owed_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed_r == (out_level + owed_t'(s1_valid_r)))
  else $error("gys_replay_tx: owed rows differ from the rows held");

  a_drain_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_r |-> iss_active_r && (iss_src_r == SRC_NEW))
  else $error("gys_replay_tx: drain outside a new flit");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> out_wr_ready)
  else $error("gys_replay_tx: output FIFO written while full");

  // Once a flit's first row is taken, its other rows are offered back to back.
  a_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_row_r != '0) && !i_stop && !i_drop |-> o_row_valid)
  else $error("gys_replay_tx: gap inside a flit on the row output");

  // An offered row not taken stays offered with the same data until it is taken or a flush
  // discards it. A stop may rise while a first row waits: below full width gys_mlane pulls a
  // row only every few block times (it is still sending the last row of the flit before), so
  // the stop finds the output at a flit boundary with row 0 of the next flit offered, and the
  // flush of that cycle drops it (a new flit is replayed after the retrain). Mid-flit a stop
  // does not flush, so the row must hold then too.
  a_row_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid && !i_row_ready |=> flush || (o_row_valid && $stable(
      o_row_data
  )))
  else $error("gys_replay_tx: row dropped or changed before it was taken");

  // The CRC fix is loaded before the last row of its flit reaches the send stage.
  a_fix_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_row_r == ROW_LAST) |-> !fix_load_r)
  else $error("gys_replay_tx: last row sent before its CRC fix was loaded");

  // Every flit started has its tag until its last row is taken or a flush discards it.
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> tag_wr_ready)
  else $error("gys_replay_tx: more than two flits open");

  a_tag_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent |-> tag_rd_valid)
  else $error("gys_replay_tx: last row taken of a flit without its tag");

  a_tag_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tag_level == '0) |-> (!iss_active_r || drain_r) && (owed_r == '0))
  else $error("gys_replay_tx: rows issued or owed with no flit open");

  a_ram_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && (s1_src_r == SRC_REPLAY) |-> !$isunknown(
      ram_rdata
  ))
  else $error("gys_replay_tx: replayed row read from an entry never written");
`endif

endmodule
