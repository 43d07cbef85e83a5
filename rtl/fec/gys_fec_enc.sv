// gys_fec_enc: Reed-Solomon encoder of gys_fec: framer-form rows in, line-form rows out.
//
// Function:   FEC off: rows pass unchanged, valid and ready straight through (no register).
//             FEC on: each codeword's parity is updated as a row is taken (Horner's rule over
//             the row's ROW_W/16 symbols of that codeword, constant XOR matrices); at the last
//             row the CRC (framer bytes 252..255) adds its share as symbols 118 and 119 and
//             moves to bytes 236..239, the parity fills bytes 240..255. Rows wait in a small
//             buffer. With the CRC field in the row before the last (ROW_W = 128) one row is
//             kept in hand: a row is complete once the next row of its flit is taken (the CRC
//             row then gets the CRC), the last row once taken. Test injection: the XOR value
//             on a run of one logical lane's bytes of the next flit after a request.
// Latency:    FEC on, ROW_W = 512, 1024: a row taken is offered from the next cycle; ROW_W =
//             128: from the cycle after the next row of its flit is taken (2 cycles at full
//             rate), the last two rows one after the other once the last row is taken.
// Handshakes: valid/ready on both sides; o_tx_ready depends on the buffer level only. With
//             the input offering a flit's rows back to back, so does the output, one row per
//             cycle, also across back-to-back flits. o_inj_done when i_ready takes the
//             injected flit's last row. i_mode changes only with no flit inside (asserted).
module gys_fec_enc #(
    parameter int unsigned ROW_W = 512
) (
    // Clock and reset (link reset)
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Mode, flush (the framer dropped its flit: buffer emptied, flit closed), transmit width
    input  logic                        i_mode,
    input  logic                        i_flush,
    input  gys_pkg::width_e             i_width,
    // Rows in (framer form, from gys_replay)
    input  logic                        i_valid,
    output logic                        o_ready,
    input  logic            [ROW_W-1:0] i_row,
    input  logic                        i_first,
    input  logic                        i_last,
    // Rows out (line form, to gys_mlane)
    output logic                        o_valid,
    input  logic                        i_ready,
    output logic            [ROW_W-1:0] o_row,
    output logic                        o_first,
    output logic                        o_last,
    // Injection request (values held from the request)
    input  logic                        i_inj_req,
    input  logic            [      2:0] i_inj_lane,
    input  logic            [      7:0] i_inj_pos,
    input  logic            [      4:0] i_inj_count,
    input  logic            [      7:0] i_inj_val,
    output logic                        o_inj_pend,
    output logic                        o_inj_done
);

  import gys_pkg::*;
  import gys_fec_pkg::*;

  localparam int unsigned ROWS = FLIT_W / ROW_W;
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned SYMS = ROW_BYTES / NUM_CW;  // symbols of a codeword in a row
  localparam int unsigned LAST_SYMS = CW_K - (ROWS - 1) * SYMS;  // data symbols, last row
  localparam int unsigned IDX_W = $clog2(ROWS);
  localparam int unsigned CRC_ROW = 8 * FEC_CRC_BYTE / ROW_W;
  localparam int unsigned CRC_OFS = FEC_CRC_BYTE - CRC_ROW * ROW_BYTES;  // in its row
  localparam int unsigned TAIL_OFS = FEC_CRC_BYTE - (ROWS - 1) * ROW_BYTES;  // in the last row
  localparam bit CRC_IN_LAST = (CRC_ROW == ROWS - 1);
  // The CRC row before the last: every row waits for the next row of its flit. Two rows in
  // the buffer at full rate (the one offered and the one in hand), and a third entry so that
  // o_tx_ready, from the level alone, stays high while a row leaves and one is taken.
  localparam bit HOLD_ONE = !CRC_IN_LAST;
  localparam int unsigned DEPTH = HOLD_ONE ? 3 : 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROW_BYTES-1:0] bmask_t;
  typedef gf_t [NUM_CW-1:0][NPAR-1:0] par_t;

  localparam idx_t IDX_LAST = idx_t'(ROWS - 1);
  localparam ptr_t PTR_LAST = ptr_t'(DEPTH - 1);
  localparam cnt_t CNT_FULL = cnt_t'(DEPTH);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((ROW_W == 128) || (ROW_W == 512) || (ROW_W == 1024))) begin : g_bad_row_w
    $error("gys_fec_enc: ROW_W must be 128, 512 or 1024");
  end
  if (!((CRC_ROW + 2 >= ROWS) && (CRC_ROW < ROWS))) begin : g_bad_crc_row
    $error("gys_fec_enc: the CRC field must lie in the last row or the one before");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  row_t ent_row_r[DEPTH];  // line-form row, before injection
  bmask_t ent_inj_r[DEPTH];  // bytes to inject
  logic [DEPTH-1:0] ent_first_r;
  logic [DEPTH-1:0] ent_last_r;
  logic [DEPTH-1:0] ent_done_r;  // complete: may be offered
  logic [DEPTH-1:0] ent_injf_r;  // row of the injected flit
  ptr_t wr_ptr_r;
  ptr_t wr_ptr_nxt;
  ptr_t rd_ptr_r;
  ptr_t rd_ptr_nxt;
  cnt_t cnt_r;
  cnt_t cnt_nxt;
  ptr_t prv_ptr;  // entry of the row taken last: the row in hand (ROW_W = 128)
  idx_t idx_r;  // index of the next row of the open flit
  idx_t idx_nxt;
  idx_t in_idx;  // index of the row at the input
  logic open_r;  // a flit's rows are coming in
  logic open_nxt;
  par_t par_r;  // parity state after the rows taken
  par_t par_nxt;
  par_t par_fin;  // parity of the flit, at its last row

  logic take;  // a row is taken in FEC mode
  logic pop;  // a row leaves in FEC mode
  logic in_last;
  logic [8*FEC_CRC_BYTES-1:0] crc_in;  // CRC of the framer form, last row bytes

  // Injection
  logic inj_arm_r;  // a request waits for the next flit
  logic inj_arm_nxt;
  logic inj_act_r;  // the open flit is the injected one
  logic inj_act_nxt;
  logic inj_busy_r;  // the injected flit has not left yet
  logic inj_busy_nxt;
  logic inj_pend;
  logic [2:0] inj_lane_r;
  logic [7:0] inj_pos_r;
  logic [4:0] inj_count_r;
  logic [7:0] inj_val_r;
  logic inj_flit;  // the row taken belongs to the injected flit
  bmask_t inj_mask;  // bytes of the row taken to inject

  row_t line_row;  // the row taken, line form
  row_t out_xor;

  // ---------------------------------------------------------------------------------------
  // Input row index and handshake
  // ---------------------------------------------------------------------------------------
  // A flush (the transmit lanes leave the flit grid: the framer drops the flit it was
  // sending) empties the buffer and closes the open flit as the mode-off pass does, so no row
  // of a cut flit, nor the row in hand, is left for the next data session.
  logic run;

  assign run = i_mode && !i_flush;
  assign o_ready = i_mode ? (!i_flush && (cnt_r != CNT_FULL)) : i_ready;
  assign take = run && i_valid && (cnt_r != CNT_FULL);
  assign in_idx = i_first ? '0 : idx_r;
  assign in_last = (in_idx == IDX_LAST);
  assign crc_in = i_row[ROW_W-8*FEC_CRC_BYTES+:8*FEC_CRC_BYTES];

  always_comb begin
    idx_nxt  = idx_r;
    open_nxt = open_r;
    if (!run) begin
      idx_nxt  = '0;
      open_nxt = 1'b0;
    end else if (take) begin
      idx_nxt  = in_last ? '0 : in_idx + idx_t'(1);
      open_nxt = !in_last;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Parity: Horner's rule per codeword, P <- (P x^m + row(x) x^8) mod g(x); the last row
  // has m - 8 data symbols and adds the CRC symbols at x^9 and x^8 (bytes 236..239).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned XP_N = SYMS + NPAR;  // exponents of x^e mod g(x) used

  typedef gf_t [XP_N-1:0][NPAR-1:0] xp_tab_t;
  typedef logic [SYM_W-1:0][ROW_W-1:0] rmask_t;
  typedef logic [SYM_W-1:0][NPAR*SYM_W-1:0] smask_t;
  typedef logic [SYM_W-1:0][8*FEC_CRC_BYTES-1:0] cmask_t;

  function automatic xp_tab_t xp_tab();
    xp_tab_t t;
    t[0] = xpow_mod(0);
    for (int unsigned e = 1; e < XP_N; e++) t[e] = xmul_mod(t[e-1]);
    return t;
  endfunction

  localparam xp_tab_t XP = xp_tab();

  // Bits of the input that make bit i of coefficient k: a symbol of weight w(x) adds its
  // bit b times alpha^b times coefficient k of w(x).
  function automatic rmask_t row_mask(int unsigned c, int unsigned k, bit last);
    rmask_t m;
    gf_t col;
    m = '0;
    for (int unsigned p = 0; p < (last ? LAST_SYMS : SYMS); p++) begin
      col = XP[last?(SYMS-1-p) : (SYMS-1-p+NPAR)][k];
      for (int unsigned b = 0; b < SYM_W; b++) begin
        for (int unsigned i = 0; i < SYM_W; i++) m[i][8*(NUM_CW*p+c)+b] = col[i];
        col = gf_xtime(col);
      end
    end
    return m;
  endfunction

  function automatic smask_t st_mask(int unsigned k, bit last);
    smask_t m;
    gf_t col;
    for (int unsigned j = 0; j < NPAR; j++) begin
      col = XP[j+(last?LAST_SYMS : SYMS)][k];
      for (int unsigned b = 0; b < SYM_W; b++) begin
        for (int unsigned i = 0; i < SYM_W; i++) m[i][8*j+b] = col[i];
        col = gf_xtime(col);
      end
    end
    return m;
  endfunction

  // CRC byte q is symbol (236 + q) / 2 of codeword q mod 2, degree 127 minus that.
  function automatic cmask_t crc_mask(int unsigned c, int unsigned k);
    cmask_t m;
    gf_t col;
    m = '0;
    for (int unsigned q = 0; q < FEC_CRC_BYTES; q++) begin
      if ((q % NUM_CW) == c) begin
        col = XP[CW_N-1-(FEC_CRC_BYTE+q)/NUM_CW][k];
        for (int unsigned b = 0; b < SYM_W; b++) begin
          for (int unsigned i = 0; i < SYM_W; i++) m[i][8*q+b] = col[i];
          col = gf_xtime(col);
        end
      end
    end
    return m;
  endfunction

  par_t par_in;

  assign par_in = i_first ? '0 : par_r;

  for (genvar c = 0; c < NUM_CW; c++) begin : g_cw
    for (genvar k = 0; k < NPAR; k++) begin : g_coef
      localparam rmask_t RM = row_mask(c, k, 1'b0);
      localparam rmask_t RML = row_mask(c, k, 1'b1);
      localparam smask_t SM = st_mask(k, 1'b0);
      localparam smask_t SML = st_mask(k, 1'b1);
      localparam cmask_t CM = crc_mask(c, k);
      for (genvar i = 0; i < SYM_W; i++) begin : g_bit
        assign par_nxt[c][k][i] = (^(i_row & RM[i])) ^ (^(par_in[c] & SM[i]));
        assign par_fin[c][k][i] = (^(i_row & RML[i])) ^ (^(par_in[c] & SML[i]))
            ^ (^(crc_in & CM[i]));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Line form of the row taken: the last row gets the CRC (when its field is there) and the
  // parity, byte 240 + 2k + w = coefficient 7 - k of codeword w.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    line_row = i_row;
    if (in_last) begin
      if (CRC_IN_LAST) begin
        line_row[8*TAIL_OFS+:8*FEC_CRC_BYTES] = crc_in;
      end
      for (int unsigned k = 0; k < NPAR; k++) begin
        for (int unsigned c = 0; c < NUM_CW; c++) begin
          line_row[8*(ROW_BYTES-2*NPAR+NUM_CW*k+c)+:8] = par_fin[c][NPAR-1-k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Injection: byte n of the flit is on lane (n/8) mod 2^wc as lane byte
  // 8 floor(n/8 / 2^wc) + n mod 8; a run of inj_count lane bytes from inj_pos.
  // ---------------------------------------------------------------------------------------
  function automatic bmask_t inj_bytes(idx_t r, width_e wc, logic [2:0] lane, logic [7:0] pos,
                                       logic [4:0] count);
    bmask_t m;
    logic [4:0] blk;
    logic [4:0] lblk;
    logic [2:0] lmask;
    logic [7:0] lbyte;
    logic [7:0] ofs;
    unique case (wc)
      WIDTH_X1: lmask = 3'd0;
      WIDTH_X2: lmask = 3'd1;
      WIDTH_X4: lmask = 3'd3;
      default:  lmask = 3'd7;
    endcase
    for (int unsigned b = 0; b < ROW_BYTES; b++) begin
      blk   = 5'((32'(r) * ROW_BYTES + b) >> 3);
      lblk  = blk >> wc;
      lbyte = {lblk, 3'(b % 8)};
      ofs   = lbyte - pos;
      m[b]  = ((3'(blk) & lmask) == lane) && (lbyte >= pos) && (ofs < {3'b0, count});
    end
    return m;
  endfunction

  assign inj_pend = inj_arm_r || inj_busy_r;
  assign inj_flit = i_first ? inj_arm_r : inj_act_r;
  assign inj_mask = inj_flit ? inj_bytes(in_idx, i_width, inj_lane_r, inj_pos_r, inj_count_r) : '0;

  always_comb begin
    inj_arm_nxt  = inj_arm_r;
    inj_act_nxt  = inj_act_r;
    inj_busy_nxt = inj_busy_r;
    if (i_inj_req && !inj_pend) begin
      inj_arm_nxt = 1'b1;
    end
    if (take && i_first && inj_arm_r) begin
      inj_arm_nxt  = 1'b0;
      inj_busy_nxt = 1'b1;
    end
    if (take && inj_flit) begin
      inj_act_nxt = !in_last;
    end
    if (o_inj_done) begin
      inj_busy_nxt = 1'b0;
    end
    if (!run) begin
      inj_act_nxt  = 1'b0;
      inj_busy_nxt = 1'b0;
      inj_arm_nxt  = inj_arm_r || inj_busy_r || (i_inj_req && !inj_pend);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_inj_req && !inj_pend) begin
      inj_lane_r  <= i_inj_lane;
      inj_pos_r   <= i_inj_pos;
      inj_count_r <= i_inj_count;
      inj_val_r   <= i_inj_val;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Buffer pointers
  // ---------------------------------------------------------------------------------------
  assign pop = run && (cnt_r != '0) && ent_done_r[rd_ptr_r] && i_ready;
  assign prv_ptr = (wr_ptr_r == '0) ? PTR_LAST : wr_ptr_r - ptr_t'(1);

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    cnt_nxt = cnt_r;
    if (take) begin
      wr_ptr_nxt = (wr_ptr_r == PTR_LAST) ? '0 : wr_ptr_r + ptr_t'(1);
    end
    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_LAST) ? '0 : rd_ptr_r + ptr_t'(1);
    end
    cnt_nxt = cnt_r + cnt_t'(take) - cnt_t'(pop);
    if (!run) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      cnt_nxt = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      cnt_r <= '0;
      idx_r <= '0;
      open_r <= 1'b0;
      inj_arm_r <= 1'b0;
      inj_act_r <= 1'b0;
      inj_busy_r <= 1'b0;
      ent_done_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      cnt_r <= cnt_nxt;
      idx_r <= idx_nxt;
      open_r <= open_nxt;
      inj_arm_r <= inj_arm_nxt;
      inj_act_r <= inj_act_nxt;
      inj_busy_r <= inj_busy_nxt;
      // A row in hand is complete when the next row of its flit is taken; the last row is
      // complete when taken. The row in hand is always the newest entry, so a full buffer
      // always has a complete row at its head.
      if (take) begin
        ent_done_r[wr_ptr_r] <= !HOLD_ONE || in_last;
      end
      if (take && HOLD_ONE && (in_idx != '0)) begin
        ent_done_r[prv_ptr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      ent_row_r[wr_ptr_r] <= line_row;
      ent_inj_r[wr_ptr_r] <= inj_mask;
      ent_first_r[wr_ptr_r] <= (in_idx == '0);
      ent_last_r[wr_ptr_r] <= in_last;
      ent_injf_r[wr_ptr_r] <= inj_flit;
      par_r <= par_nxt;
    end
    // The CRC row of ROW_W = 128 is the row in hand when the last row is taken: it gets the
    // CRC then, in the cycle before it can be offered.
    if (take && in_last && HOLD_ONE) begin
      ent_row_r[prv_ptr][8*CRC_OFS+:8*FEC_CRC_BYTES] <= crc_in;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < ROW_BYTES; b++) begin
      out_xor[8*b+:8] = ent_inj_r[rd_ptr_r][b] ? inj_val_r : 8'h00;
    end
  end

  assign o_valid = i_mode ? (!i_flush && (cnt_r != '0) && ent_done_r[rd_ptr_r]) : i_valid;
  assign o_row = i_mode ? (ent_row_r[rd_ptr_r] ^ out_xor) : i_row;
  assign o_first = i_mode ? ent_first_r[rd_ptr_r] : i_first;
  assign o_last = i_mode ? ent_last_r[rd_ptr_r] : i_last;
  assign o_inj_pend = inj_pend;
  assign o_inj_done = pop && ent_last_r[rd_ptr_r] && ent_injf_r[rd_ptr_r];

`ifndef SYNTHESIS
  // The input's first and last flags agree with the row count.
  a_last_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (i_last == in_last))
  else $error("gys_fec_enc: last flag does not match the row count");

  a_first_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && open_r |-> !i_first)
  else $error("gys_fec_enc: first row inside an open flit");

  // Valid and ready: an offered row stays until taken (or flushed).
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mode && o_valid && !i_ready |=> i_flush || ($stable(
      o_row
  ) && o_valid))
  else $error("gys_fec_enc: offered row changed before it was taken");

  // The mode changes only with no flit inside.
  a_mode_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_mode != $past(
      i_mode
  )) |-> ($past(
      cnt_r
  ) == '0) && !$past(
      open_r
  ))
  else $error("gys_fec_enc: mode changed with a flit inside");

  // A full buffer has a complete row at its head (the buffer cannot lock up).
  a_full_head_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mode && (cnt_r == CNT_FULL) |-> ent_done_r[rd_ptr_r])
  else $error("gys_fec_enc: full buffer with an incomplete row at its head");

  // The row in hand is the CRC row when the last row is taken.
  a_crc_in_hand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && in_last && HOLD_ONE |-> (cnt_r != '0) && !ent_done_r[prv_ptr])
  else $error("gys_fec_enc: CRC row not in hand at the last row");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_row))
  else $error("gys_fec_enc: unknown row offered");
`endif

endmodule
