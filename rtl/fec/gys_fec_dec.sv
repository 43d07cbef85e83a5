// gys_fec_dec: Reed-Solomon decoder of gys_fec: line-form rows in, framer-form rows out.
//
// Function:   FEC off: rows pass unchanged (no register), no verdict. FEC on: every row of a
//             flit is written into a ring of rows (gys_ram_1r1w) and into the syndrome unit.
//             Pass mode: the row also goes out the next cycle; a good flit gets the verdict
//             good, a flit that is not good gets drop and the decoder enters the held mode.
//             Held mode: flits leave from the ring in arrival order, each once its result is
//             known (zero syndromes at t+1, the solver's at t+9), through the Chien and Forney
//             stages; an error-free null idle flit is skipped. The decoder goes back to pass
//             mode at a flit's first row when nothing earlier is left to send (a null flit
//             being removed does not count). Output rows are in framer form (bytes 236..251
//             zero, the CRC at 252..255).
// Latency:    pass mode 1 cycle; held mode: read-out from t+10 at the latest for a flit whose
//             last row came at t (t+2 for a good one), first row out 4 cycles after its read
//             (t+14), verdict one cycle after the last row. FEC off: none.
// Handshakes: none: a row is taken whenever i_valid is high (rows outside a flit are dropped);
//             the ring cannot overflow (asserted). i_lanes_up low or FEC off flushes what is
//             not sent; the verdict of a copy whose last row left still follows it, unless a
//             reset came in that row's cycle (it clears the verdict register).
module gys_fec_dec #(
    parameter int unsigned ROW_W = 512
) (
    // Clock and reset (link reset)
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Mode, receive width, lanes up
    input  logic                                              i_mode,
    input  gys_pkg::width_e                                   i_width,
    input  logic                                              i_lanes_up,
    // Rows in (line form, from gys_mlane)
    input  logic                                              i_valid,
    input  logic            [                 ROW_W-1:0]      i_row,
    input  logic                                              i_first,
    input  logic                                              i_last,
    // Rows out (framer form, to gys_rx_check)
    output logic                                              o_valid,
    output logic            [                 ROW_W-1:0]      o_row,
    output logic                                              o_first,
    output logic                                              o_last,
    // Verdict of the flit whose last row left at the previous cycle
    output logic                                              o_vrd_valid,
    output logic                                              o_vrd_drop,
    output logic                                              o_vrd_corr,
    output logic                                              o_vrd_uncorr,
    output logic            [                       3:0]      o_vrd_nsym,
    output logic            [gys_cfg_pkg::MAX_LANES-1:0][3:0] o_vrd_lane_sym
);

  import gys_pkg::*;
  import gys_fec_pkg::*;
  import gys_cfg_pkg::MAX_LANES;

  localparam int unsigned ROWS = FLIT_W / ROW_W;
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned SYMS = ROW_BYTES / NUM_CW;
  localparam int unsigned IDX_W = $clog2(ROWS);
  localparam int unsigned BUF_ROWS = buf_rows(ROW_W);
  localparam int unsigned ADDR_W = $clog2(BUF_ROWS);
  localparam int unsigned QDEPTH = BUF_ROWS / ROWS + 2;  // flits in the ring, at most
  localparam int unsigned CRC_ROW = 8 * FEC_CRC_BYTE / ROW_W;
  localparam int unsigned CRC_OFS = FEC_CRC_BYTE - CRC_ROW * ROW_BYTES;
  localparam int unsigned TAIL_OFS = FEC_CRC_BYTE - (ROWS - 1) * ROW_BYTES;
  localparam bit CRC_IN_LAST = (CRC_ROW == ROWS - 1);
  localparam int unsigned CRCB = FEC_CRC_BYTES;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [ADDR_W:0] ptr_t;  // ring pointer with a wrap bit
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [8*CRCB-1:0] crc_t;
  typedef logic [$clog2(QDEPTH+1)-1:0] qcnt_t;  // entries of a queue

  localparam idx_t IDX_LAST = idx_t'(ROWS - 1);
  localparam idx_t IDX_CRC = idx_t'(CRC_ROW);
  localparam ptr_t PTR_FLIT = ptr_t'(ROWS);

  // Flit waiting in the ring for its read-out.
  typedef struct packed {
    ptr_t start;  // ring address of its first row
    logic nz;     // not good: its solver result follows
    logic skip;   // error-free null idle flit: removed
  } fq_t;

  localparam int unsigned FQ_W = $bits(fq_t);
  localparam int unsigned RQ_W = NUM_CW * CW_RES_W;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((ROW_W == 128) || (ROW_W == 512) || (ROW_W == 1024))) begin : g_bad_row_w
    $error("gys_fec_dec: ROW_W must be 128, 512 or 1024");
  end
  if (!(BUF_ROWS >= 2 * ROWS + 12)) begin : g_bad_buf
    $error("gys_fec_dec: the ring must hold 2 flits and the solver's latency");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic flush;
  logic in_row;  // a row of a flit in FEC mode
  logic in_cut;  // a first row inside an open flit: the open flit is abandoned
  idx_t in_idx;
  logic in_last;
  logic open_r;
  logic open_nxt;
  idx_t idx_r;
  idx_t idx_nxt;
  logic fl_pass_r;  // the open flit goes out in pass mode
  logic fl_pass_nxt;
  logic fl_pass;  // pass decision of the row at the input
  ptr_t fl_start_r;  // ring address of the open flit's first row
  ptr_t fl_start_nxt;
  ptr_t wr_ptr_r;
  ptr_t wr_ptr_nxt;
  ptr_t wr_addr;
  ptr_t rel_r;  // oldest ring row still needed
  ptr_t rel_nxt;
  logic held_r;
  logic held_nxt;
  logic drained;  // nothing left in the ring to send
  qcnt_t snd_cnt_r;  // queued flits to be read (not skipped)
  qcnt_t snd_cnt_nxt;

  // Syndrome unit and the completed flit
  logic syn_valid;
  syn_t [NUM_CW-1:0] syn;
  logic syn_zero;
  logic syn_null;
  logic done_pass_r;  // the flit completed at the previous cycle went out in pass mode
  ptr_t done_start_r;  // and its first row's address

  // Queues
  logic fq_push;
  fq_t fq_in;
  logic fq_valid;
  logic fq_pop;
  fq_t fq_head;
  logic fq_ready;
  logic rq_valid;
  logic rq_pop;
  logic rq_ready;
  cw_res_t [NUM_CW-1:0] rq_head;
  logic [$clog2(QDEPTH+1)-1:0] fq_level;
  logic [$clog2(QDEPTH+1)-1:0] rq_level;
  logic bm_valid;
  cw_res_t [NUM_CW-1:0] bm_res;

  // Reader
  logic rd_busy_r;
  logic rd_busy_nxt;
  idx_t rd_idx_r;
  idx_t rd_idx_nxt;
  ptr_t rd_base_r;
  ptr_t rd_base_nxt;
  ptr_t rd_rel_r;  // where the ring is released to when the read-out ends
  ptr_t rd_rel_nxt;
  logic rd_nz_r;
  logic rd_nz_nxt;
  logic rd_en;  // a row read this cycle
  logic [ADDR_W-1:0] rd_addr;  // ring address of the row read
  idx_t rd_idx;
  logic rd_start;  // a flit's read-out starts this cycle
  logic rd_skip;  // a null flit is removed this cycle
  ptr_t skip_end;  // ring address after the rows of the null flit removed
  logic skip_fwd;  // and that address is ahead of the release pointer
  logic rd_end;  // the last row of a flit is read this cycle
  // E0: the row read is at the RAM's output, with its coefficients
  logic e0_valid_r;
  idx_t e0_idx_r;
  logic e0_nz_r;
  lam_t [NUM_CW-1:0] e0_lam_r;
  lam_t [NUM_CW-1:0] e0_lam_nxt;
  omg_t [NUM_CW-1:0] e0_omg_r;
  omg_t [NUM_CW-1:0] e0_omg_nxt;
  len_t [NUM_CW-1:0] e0_len_r;
  logic [NUM_CW-1:0] e0_fail_r;
  row_t ram_rd_data;
  // E3 (Chien output)
  logic ch_valid;
  row_t ch_row;
  idx_t ch_idx;
  logic ch_first;
  logic ch_last;
  logic ch_vrd_valid;
  logic ch_vrd_corr;
  logic ch_vrd_uncorr;
  logic [3:0] ch_vrd_nsym;
  logic [MAX_LANES-1:0][3:0] ch_vrd_lane_sym;
  logic rd_pipe_busy;  // a row between the read and the output

  // Output registers
  logic out_valid_r;
  logic out_valid_nxt;
  row_t out_row_r;
  row_t out_row_nxt;
  logic out_first_r;
  logic out_last_r;
  logic out_first_nxt;
  logic out_last_nxt;
  crc_t pass_crc_r;  // CRC field of the flit going out in pass mode (ROW_W = 128)
  crc_t held_crc_r;  // and of the flit read out of the ring
  logic vrd_valid_r;
  logic vrd_drop_r;
  logic vrd_corr_r;
  logic vrd_uncorr_r;
  logic [3:0] vrd_nsym_r;
  logic [MAX_LANES-1:0][3:0] vrd_lane_sym_r;

  // ---------------------------------------------------------------------------------------
  // Line form to framer form: the CRC field (bytes 236..239) moves to bytes 252..255, bytes
  // 236..251 become zero.
  // ---------------------------------------------------------------------------------------
  function automatic row_t to_framer(row_t r, idx_t idx, crc_t crc_hold);
    row_t o;
    crc_t crc;
    o   = r;
    crc = CRC_IN_LAST ? r[8*TAIL_OFS+:8*CRCB] : crc_hold;
    if (idx == IDX_CRC) begin
      o[8*CRC_OFS+:8*CRCB] = '0;
    end
    if (idx == IDX_LAST) begin
      o[8*(ROW_BYTES-2*NPAR)+:8*2*NPAR] = '0;
      o[ROW_W-8*CRCB+:8*CRCB] = crc;
    end
    return o;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Input: flit framing, pass decision, ring write
  // ---------------------------------------------------------------------------------------
  assign flush = !i_mode || !i_lanes_up;
  assign in_row = !flush && i_valid && (i_first || open_r);
  assign in_cut = in_row && i_first && open_r;
  assign in_idx = i_first ? '0 : idx_r;
  assign in_last = (in_idx == IDX_LAST);
  assign wr_addr = in_cut ? fl_start_r : wr_ptr_r;

  // Nothing left to send: no flit queued for its read-out, none being read or between the
  // read and the output, and no held flit completing now that is to be sent. A null idle flit
  // is not sent in the held mode, so its queue entry and its completion do not count: with
  // back-to-back null flits the read-out backlog drains by a flit time per null flit, and the
  // decoder passes the first flit that starts once the last held row is at the output.
  assign drained = (snd_cnt_r == '0) && !rd_busy_r && !rd_pipe_busy &&
      !(syn_valid && !done_pass_r && !syn_null);

  // A flit goes out in pass mode when the decoder is not held (or is drained), and the flit
  // that completed just before it was not found bad in pass mode this cycle.
  assign fl_pass = (!held_r || drained) && !(syn_valid && done_pass_r && !syn_zero);

  always_comb begin
    open_nxt = open_r;
    idx_nxt = idx_r;
    fl_pass_nxt = fl_pass_r;
    fl_start_nxt = fl_start_r;
    wr_ptr_nxt = wr_ptr_r;
    if (in_row) begin
      open_nxt = !in_last;
      idx_nxt = in_last ? '0 : in_idx + idx_t'(1);
      wr_ptr_nxt = wr_addr + ptr_t'(1);
      if (i_first) begin
        fl_pass_nxt  = fl_pass;
        fl_start_nxt = wr_addr;
      end
    end
    if (flush) begin
      open_nxt = 1'b0;
      idx_nxt = '0;
      wr_ptr_nxt = '0;
      fl_start_nxt = '0;
    end
  end

  // Held mode: entered when a pass-mode flit is found bad, left at a flit's first row once
  // drained.
  always_comb begin
    held_nxt = held_r;
    if (syn_valid && done_pass_r && !syn_zero) begin
      held_nxt = 1'b1;
    end else if (in_row && i_first && held_r && drained) begin
      held_nxt = 1'b0;
    end
    if (flush) begin
      held_nxt = 1'b0;
    end
  end

  gys_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(BUF_ROWS)
  ) u_ring (
      .i_clk    (i_clk),
      .i_wr_en  (in_row),
      .i_wr_addr(wr_addr[ADDR_W-1:0]),
      .i_wr_data(i_row),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(ram_rd_data)
  );

  gys_fec_syn #(
      .ROW_W(ROW_W)
  ) u_syn (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_valid(in_row),
      .i_first(i_first),
      .i_last (in_last),
      .i_row  (i_row),
      .o_valid(syn_valid),
      .o_syn  (syn),
      .o_zero (syn_zero),
      .o_null (syn_null)
  );

  // ---------------------------------------------------------------------------------------
  // Completed flits: pass-mode verdict, queue entry, solver
  // ---------------------------------------------------------------------------------------
  assign fq_push = syn_valid && (!done_pass_r || !syn_zero);
  assign fq_in   = '{start: done_start_r, nz: !syn_zero, skip: syn_null};

  // Flits queued that the reader is still to start: a counter beside the queue (the queue
  // itself also holds the skipped null flits, which only release their rows).
  always_comb begin
    snd_cnt_nxt = snd_cnt_r;
    if (fq_push && !fq_in.skip) begin
      snd_cnt_nxt = snd_cnt_nxt + qcnt_t'(1);
    end
    if (rd_start) begin
      snd_cnt_nxt = snd_cnt_nxt - qcnt_t'(1);
    end
    if (flush) begin
      snd_cnt_nxt = '0;
    end
  end

  gys_fifo #(
      .WIDTH(FQ_W),
      .DEPTH(QDEPTH)
  ) u_fq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_wr_valid(fq_push),
      .o_wr_ready(fq_ready),
      .i_wr_data (fq_in),
      .o_rd_valid(fq_valid),
      .i_rd_ready(fq_pop),
      .o_rd_data (fq_head),
      .o_level   (fq_level)
  );

  gys_fec_bm u_bm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_valid(syn_valid && !syn_zero),
      .i_syn  (syn),
      .o_valid(bm_valid),
      .o_res  (bm_res)
  );

  gys_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(QDEPTH)
  ) u_rq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_wr_valid(bm_valid),
      .o_wr_ready(rq_ready),
      .i_wr_data (bm_res),
      .o_rd_valid(rq_valid),
      .i_rd_ready(rq_pop),
      .o_rd_data (rq_head),
      .o_level   (rq_level)
  );

  // ---------------------------------------------------------------------------------------
  // Reader: one flit at a time from the queue head, one row per cycle, back to back. A null
  // flit at the head is popped in any cycle, also while a flit is being read (it takes no
  // read cycle); its rows are released with the flit being read, which lies before it.
  // ---------------------------------------------------------------------------------------
  assign rd_start = !flush && !rd_busy_r && fq_valid && !fq_head.skip && (!fq_head.nz || rq_valid);
  assign rd_skip = !flush && fq_valid && fq_head.skip;
  assign fq_pop = rd_start || rd_skip;
  assign rq_pop = rd_start && fq_head.nz;
  assign rd_en = rd_start || rd_busy_r;
  assign rd_idx = rd_start ? '0 : rd_idx_r;
  assign rd_addr = ADDR_W'((rd_start ? fq_head.start : rd_base_r) + ptr_t'(rd_idx));
  assign rd_end = rd_en && (rd_idx == IDX_LAST);
  assign skip_end = fq_head.start + PTR_FLIT;

  always_comb begin
    rd_busy_nxt = rd_busy_r;
    rd_idx_nxt  = rd_idx_r;
    rd_base_nxt = rd_base_r;
    rd_nz_nxt   = rd_nz_r;
    rd_rel_nxt  = rd_rel_r;
    if (rd_en) begin
      rd_busy_nxt = !rd_end;
      rd_idx_nxt  = rd_end ? '0 : rd_idx + idx_t'(1);
    end
    if (rd_start) begin
      rd_base_nxt = fq_head.start;
      rd_nz_nxt   = fq_head.nz;
      rd_rel_nxt  = fq_head.start + PTR_FLIT;
    end
    if (rd_skip && rd_busy_r) begin
      rd_rel_nxt = skip_end;
    end
    if (flush) begin
      rd_busy_nxt = 1'b0;
      rd_idx_nxt  = '0;
    end
  end

  // Coefficients scaled to the row read: at the first row lambda_k alpha^(-127 k) (the
  // first position of the codeword, X^-1 = alpha^-127), then times alpha^(k m) per row.
  for (genvar k = 0; k <= FEC_T; k++) begin : g_coef
    localparam gf_mat_t INIT = gf_mat(gf_pow(-(k * (CW_N - 1))));
    localparam gf_mat_t STEP = gf_mat(gf_pow(k * SYMS));
    for (genvar c = 0; c < NUM_CW; c++) begin : g_cw
      gf_t lam_init;
      assign lam_init = fq_head.nz ? gf_cmul(rq_head[c].lam[k], INIT) : ((k == 0) ? 8'h01 : 8'h00);
      assign e0_lam_nxt[c][k] = rd_start ? lam_init : gf_cmul(e0_lam_r[c][k], STEP);
      if (k < FEC_T) begin : g_omg
        gf_t omg_init;
        assign omg_init = fq_head.nz ? gf_cmul(rq_head[c].omg[k], INIT) : 8'h00;
        assign e0_omg_nxt[c][k] = rd_start ? omg_init : gf_cmul(e0_omg_r[c][k], STEP);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      e0_idx_r <= rd_idx;
      e0_lam_r <= e0_lam_nxt;
      e0_omg_r <= e0_omg_nxt;
    end
    if (rd_start) begin
      e0_nz_r <= fq_head.nz;
      for (int unsigned c = 0; c < NUM_CW; c++) begin
        e0_len_r[c]  <= fq_head.nz ? rq_head[c].len : '0;
        e0_fail_r[c] <= fq_head.nz && rq_head[c].fail;
      end
    end
  end

  gys_fec_chien #(
      .ROW_W(ROW_W)
  ) u_chien (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .i_width       (i_width),
      .i_valid       (e0_valid_r),
      .i_row         (ram_rd_data),
      .i_idx         (e0_idx_r),
      .i_first       (e0_idx_r == '0),
      .i_last        (e0_idx_r == IDX_LAST),
      .i_nz          (e0_nz_r),
      .i_lam         (e0_lam_r),
      .i_omg         (e0_omg_r),
      .i_len         (e0_len_r),
      .i_fail        (e0_fail_r),
      .o_valid       (ch_valid),
      .o_row         (ch_row),
      .o_idx         (ch_idx),
      .o_first       (ch_first),
      .o_last        (ch_last),
      .o_vrd_valid   (ch_vrd_valid),
      .o_vrd_corr    (ch_vrd_corr),
      .o_vrd_uncorr  (ch_vrd_uncorr),
      .o_vrd_nsym    (ch_vrd_nsym),
      .o_vrd_lane_sym(ch_vrd_lane_sym)
  );

  // Rows between the read and the decoder's output: E0, E1, E2 (the Chien unit's valids are
  // internal, so they are tracked here).
  logic [2:0] rd_pipe_r;
  assign rd_pipe_busy = (rd_pipe_r != '0);

  // ---------------------------------------------------------------------------------------
  // Release of ring rows: a flit's rows are free once it went out good in pass mode or once
  // its last row was read; a skipped null flit's rows with it, or with the flit being read
  // before it (rel never passes a row still to be read). Null flits queued behind a read-out
  // leave the queue one per cycle, so some may still leave after the decoder is back in the
  // pass mode and has released a newer pass-mode flit: such a skip is behind the release
  // pointer and leaves it where it is (all live rows lie within one ring of the pointer, so
  // the modulo difference tells ahead from behind).
  // ---------------------------------------------------------------------------------------
  assign skip_fwd = (skip_end - rel_r) < ptr_t'(BUF_ROWS);

  always_comb begin
    rel_nxt = rel_r;
    if (rd_skip && !rd_busy_r && skip_fwd) begin
      rel_nxt = skip_end;
    end
    if (rd_end) begin
      rel_nxt = rd_skip ? skip_end : rd_rel_r;
    end
    if (syn_valid && done_pass_r && syn_zero) begin
      rel_nxt = done_start_r + PTR_FLIT;
    end
    if (flush) begin
      rel_nxt = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output: pass-mode rows or the Chien unit's rows, in framer form
  // ---------------------------------------------------------------------------------------
  always_comb begin
    out_valid_nxt = 1'b0;
    out_row_nxt   = out_row_r;
    out_first_nxt = 1'b0;
    out_last_nxt  = 1'b0;
    if (in_row && (i_first ? fl_pass : fl_pass_r)) begin
      out_valid_nxt = 1'b1;
      out_row_nxt   = to_framer(i_row, in_idx, pass_crc_r);
      out_first_nxt = i_first;
      out_last_nxt  = in_last;
    end else if (ch_valid && !flush) begin
      out_valid_nxt = 1'b1;
      out_row_nxt   = to_framer(ch_row, ch_idx, held_crc_r);
      out_first_nxt = ch_first;
      out_last_nxt  = ch_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid_nxt) begin
      out_row_r   <= out_row_nxt;
      out_first_r <= out_first_nxt;
      out_last_r  <= out_last_nxt;
    end
    if (in_row && (in_idx == IDX_CRC)) begin
      pass_crc_r <= i_row[8*CRC_OFS+:8*CRCB];
    end
    if (ch_valid && (ch_idx == IDX_CRC)) begin
      held_crc_r <= ch_row[8*CRC_OFS+:8*CRCB];
    end
    if (in_row && in_last) begin
      done_start_r <= i_first ? wr_addr : fl_start_r;
    end
    if (ch_vrd_valid) begin
      vrd_nsym_r     <= ch_vrd_nsym;
      vrd_lane_sym_r <= ch_vrd_lane_sym;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      idx_r <= '0;
      fl_pass_r <= 1'b1;
      fl_start_r <= '0;
      wr_ptr_r <= '0;
      rel_r <= '0;
      held_r <= 1'b0;
      done_pass_r <= 1'b0;
      rd_busy_r <= 1'b0;
      rd_idx_r <= '0;
      rd_base_r <= '0;
      rd_rel_r <= '0;
      rd_nz_r <= 1'b0;
      snd_cnt_r <= '0;
      e0_valid_r <= 1'b0;
      rd_pipe_r <= '0;
      out_valid_r <= 1'b0;
      vrd_valid_r <= 1'b0;
      vrd_drop_r <= 1'b0;
      vrd_corr_r <= 1'b0;
      vrd_uncorr_r <= 1'b0;
    end else begin
      open_r <= open_nxt;
      idx_r <= idx_nxt;
      fl_pass_r <= fl_pass_nxt;
      fl_start_r <= fl_start_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      rel_r <= rel_nxt;
      held_r <= held_nxt;
      // The pass flag of the flit whose last row is at the input, for its syndrome result.
      if (in_row && in_last) begin
        done_pass_r <= i_first ? fl_pass : fl_pass_r;
      end
      rd_busy_r <= rd_busy_nxt;
      rd_idx_r <= rd_idx_nxt;
      rd_base_r <= rd_base_nxt;
      rd_rel_r <= rd_rel_nxt;
      rd_nz_r <= rd_nz_nxt;
      snd_cnt_r <= snd_cnt_nxt;
      e0_valid_r <= rd_en && !flush;
      rd_pipe_r <= flush ? '0 : {rd_pipe_r[1:0], rd_en};
      out_valid_r <= out_valid_nxt && !flush;
      // Pass-mode verdict: the syndromes are known one cycle after the last row came in,
      // which is when that row goes out; the verdict is registered from them. Both verdict
      // sources belong to a last row at the output in this cycle, which has left: a flush
      // now (lanes down) does not withhold its verdict, only the mode does (the row left
      // only in FEC mode).
      vrd_valid_r <= ((syn_valid && done_pass_r) || ch_vrd_valid) && i_mode;
      vrd_drop_r <= syn_valid && done_pass_r && !syn_zero && i_mode;
      vrd_corr_r <= ch_vrd_corr && i_mode;
      vrd_uncorr_r <= ch_vrd_uncorr && i_mode;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs: FEC off passes the input through
  // ---------------------------------------------------------------------------------------
  assign o_valid = i_mode ? out_valid_r : i_valid;
  assign o_row = i_mode ? out_row_r : i_row;
  assign o_first = i_mode ? out_first_r : i_first;
  assign o_last = i_mode ? out_last_r : i_last;
  assign o_vrd_valid = i_mode && vrd_valid_r;
  assign o_vrd_drop = i_mode && vrd_drop_r;
  assign o_vrd_corr = i_mode && vrd_corr_r;
  assign o_vrd_uncorr = i_mode && vrd_uncorr_r;
  assign o_vrd_nsym = (i_mode && vrd_corr_r) ? vrd_nsym_r : '0;
  assign o_vrd_lane_sym = (i_mode && vrd_corr_r) ? vrd_lane_sym_r : '0;

`ifndef SYNTHESIS
  // The ring never overwrites a row still needed.
  a_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      in_row |-> ((wr_addr - rel_r) < ptr_t'(BUF_ROWS)))
  else $error("gys_fec_dec: ring overflow");

  // The queues never refuse an entry.
  a_fq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fq_push |-> fq_ready)
  else $error("gys_fec_dec: flit queue overflow");

  a_rq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bm_valid |-> rq_ready)
  else $error("gys_fec_dec: result queue overflow");

  // Pass-mode rows and read-out rows never meet at the output, nor their verdicts.
  a_out_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      !(in_row && (i_first ? fl_pass : fl_pass_r) && ch_valid))
  else $error("gys_fec_dec: pass row and held row in the same cycle");

  a_vrd_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      !(syn_valid && done_pass_r && ch_vrd_valid))
  else $error("gys_fec_dec: two verdicts in the same cycle");

  // One verdict per flit sent: one cycle after each last row, and only then, also when the
  // lanes go down in between.
  a_vrd_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_last && i_mode |=> o_vrd_valid || !i_mode)
  else $error("gys_fec_dec: flit without a verdict");

  a_vrd_only_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vrd_valid |-> $past(
      o_valid && o_last && i_mode
  ))
  else $error("gys_fec_dec: verdict without a flit");

  // The counter of flits to read agrees with the queue; a read-out start has its entry.
  a_snd_cnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snd_cnt_r <= fq_level)
  else $error("gys_fec_dec: more flits to read than queued");

  a_snd_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_start |-> (snd_cnt_r != '0))
  else $error("gys_fec_dec: read-out start with no flit to read");

  // A pass-mode release never meets a read-out (nothing is read in the pass mode). A null
  // flit skipped during a read-out lies after the flit being read (queue order), so its end
  // is ahead of the release pointer and may wait in rd_rel_r.
  a_rel_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      syn_valid && done_pass_r && syn_zero |-> !rd_en)
  else $error("gys_fec_dec: pass-mode release during a read-out");

  a_skip_busy_fwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      rd_skip && rd_busy_r |-> skip_fwd)
  else $error("gys_fec_dec: null flit skipped during a read-out lies behind the release");

  // Releases only move forward, by at most the ring.
  a_rel_fwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      (rel_nxt - rel_r) <= ptr_t'(BUF_ROWS))
  else $error("gys_fec_dec: ring release moved back");

  // A verdict names at most one outcome; a solver result exists for each flit that needs it.
  a_vrd_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_vrd_drop, o_vrd_corr, o_vrd_uncorr}
  ))
  else $error("gys_fec_dec: verdict with two outcomes");

  // Results wait only for flits that are queued.
  a_rq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_level <= fq_level)
  else $error("gys_fec_dec: more solver results than queued flits");

  a_rd_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_pop |-> rq_valid)
  else $error("gys_fec_dec: read-out without its result");

  // A flit that needs the solver has its result when the read-out could first start.
  a_solve_lat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
      syn_valid && !syn_zero |-> ##(DEC_SOLVE_LAT - 2) bm_valid)
  else $error("gys_fec_dec: solver result later than its latency");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && i_mode |-> !$isunknown(o_row))
  else $error("gys_fec_dec: unknown row sent");
`endif

endmodule
