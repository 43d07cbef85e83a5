// gys_fec_chien: Chien search and Forney correction of the rows of a held flit, as they pass.
//
// Function:   for each row read back from the decoder's buffer, in parallel for the row's
//             m = ROW_W/16 positions p of each codeword: with the locator and evaluator
//             coefficients already scaled to the row (lambda_k X0^-k, X0 the row's first
//             position), the even and odd parts of Lambda and Omega at X^-1 (E1); the inverse
//             of the odd part (E2); where Lambda(X^-1) = 0 the error value
//             Omega(X^-1) / Lambda_odd(X^-1) is XORed into the symbol (E3, combinational into
//             the decoder's output register). Roots are counted per codeword and corrected
//             symbols per logical lane at the receive width; after the last row the verdict:
//             good (no solver result), corrected (each codeword has exactly L roots) or
//             uncorrectable.
// Latency:    o_row two cycles after i_valid (E1, E2 registers; E3 combinational); the verdict
//             outputs are valid (o_vrd_valid) the cycle after the last row's E3.
// Handshakes: none: a row is taken every cycle i_valid is high; i_flush empties the stages.
module gys_fec_chien #(
    parameter int unsigned ROW_W = 512
) (
    // Clock and reset (link reset)
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic                                                       i_flush,
    // Receive width, for the per-lane counts
    input  gys_pkg::width_e                                            i_width,
    // Row read back, with its flit's result scaled to the row
    input  logic                                                       i_valid,
    input  logic              [                        ROW_W-1:0]      i_row,
    input  logic              [$clog2(gys_pkg::FLIT_W/ROW_W)-1:0]      i_idx,
    input  logic                                                       i_first,
    input  logic                                                       i_last,
    input  logic                                                       i_nz,
    input  gys_fec_pkg::lam_t [          gys_fec_pkg::NUM_CW-1:0]      i_lam,
    input  gys_fec_pkg::omg_t [          gys_fec_pkg::NUM_CW-1:0]      i_omg,
    input  gys_fec_pkg::len_t [          gys_fec_pkg::NUM_CW-1:0]      i_len,
    input  logic              [          gys_fec_pkg::NUM_CW-1:0]      i_fail,
    // Corrected row (E3, combinational)
    output logic                                                       o_valid,
    output logic              [                        ROW_W-1:0]      o_row,
    output logic              [$clog2(gys_pkg::FLIT_W/ROW_W)-1:0]      o_idx,
    output logic                                                       o_first,
    output logic                                                       o_last,
    // Verdict of the flit whose last row left at the previous cycle
    output logic                                                       o_vrd_valid,
    output logic                                                       o_vrd_corr,
    output logic                                                       o_vrd_uncorr,
    output logic              [                              3:0]      o_vrd_nsym,
    output logic              [       gys_cfg_pkg::MAX_LANES-1:0][3:0] o_vrd_lane_sym
);

  import gys_pkg::*;
  import gys_fec_pkg::*;
  import gys_cfg_pkg::MAX_LANES;

  localparam int unsigned ROWS = FLIT_W / ROW_W;
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned SYMS = ROW_BYTES / NUM_CW;
  localparam int unsigned IDX_W = $clog2(ROWS);
  localparam int unsigned RCNT_W = $clog2(SYMS + 1);  // roots of a codeword in a row
  localparam int unsigned CNT_W = 4;  // saturating per-flit counts

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef gf_t [ROW_BYTES-1:0] sym_row_t;  // per row byte: byte 2p + c is position p of c

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((ROW_W == 128) || (ROW_W == 512) || (ROW_W == 1024))) begin : g_bad_row_w
    $error("gys_fec_chien: ROW_W must be 128, 512 or 1024");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  // E1
  logic e1_valid_r;
  row_t e1_row_r;
  idx_t e1_idx_r;
  logic e1_first_r;
  logic e1_last_r;
  logic e1_nz_r;
  len_t [NUM_CW-1:0] e1_len_r;
  logic [NUM_CW-1:0] e1_fail_r;
  logic [ROW_BYTES-1:0] e1_root_r;
  sym_row_t e1_odd_r;
  sym_row_t e1_omg_r;
  logic [ROW_BYTES-1:0] e1_root_nxt;
  sym_row_t e1_odd_nxt;
  sym_row_t e1_omg_nxt;
  // E2
  logic e2_valid_r;
  row_t e2_row_r;
  idx_t e2_idx_r;
  logic e2_first_r;
  logic e2_last_r;
  logic e2_nz_r;
  len_t [NUM_CW-1:0] e2_len_r;
  logic [NUM_CW-1:0] e2_fail_r;
  logic [ROW_BYTES-1:0] e2_root_r;
  sym_row_t e2_inv_r;
  sym_row_t e2_omg_r;
  sym_row_t e2_inv_nxt;
  logic [NUM_CW-1:0][RCNT_W-1:0] e2_rcnt_r;  // roots of each codeword in the row
  logic [NUM_CW-1:0][RCNT_W-1:0] e2_rcnt_nxt;
  logic [MAX_LANES-1:0][RCNT_W-1:0] e2_lcnt_r;  // roots on each logical lane in the row
  logic [MAX_LANES-1:0][RCNT_W-1:0] e2_lcnt_nxt;
  // Per-flit counts
  cnt_t [NUM_CW-1:0] acc_root_r;
  cnt_t [NUM_CW-1:0] acc_root_nxt;
  cnt_t [MAX_LANES-1:0] acc_lane_r;
  cnt_t [MAX_LANES-1:0] acc_lane_nxt;
  len_t [NUM_CW-1:0] vrd_len_r;
  logic [NUM_CW-1:0] vrd_fail_r;
  logic vrd_nz_r;
  logic vrd_pend_r;
  logic [2:0] lmask;

  function automatic cnt_t sat_add(cnt_t a, int unsigned b);
    int unsigned s;
    s = int'(a) + b;
    return (s > 15) ? cnt_t'(15) : cnt_t'(s);
  endfunction

  // ---------------------------------------------------------------------------------------
  // E1: Lambda even and odd parts and Omega at X^-1 = X0^-1 alpha^p, position p of the row
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < SYMS; p++) begin : g_pos
    // Powers alpha^(k p) of the position, k = 1..4, as constant products.
    localparam gf_mat_t M1 = gf_mat(gf_pow(p));
    localparam gf_mat_t M2 = gf_mat(gf_pow(2 * p));
    localparam gf_mat_t M3 = gf_mat(gf_pow(3 * p));
    localparam gf_mat_t M4 = gf_mat(gf_pow(4 * p));
    for (genvar c = 0; c < NUM_CW; c++) begin : g_cw
      gf_t ev;
      gf_t od;
      assign ev = i_lam[c][0] ^ gf_cmul(i_lam[c][2], M2) ^ gf_cmul(i_lam[c][4], M4);
      assign od = gf_cmul(i_lam[c][1], M1) ^ gf_cmul(i_lam[c][3], M3);
      assign e1_root_nxt[NUM_CW*p+c] = i_nz && !i_fail[c] && (ev == od);
      assign e1_odd_nxt[NUM_CW*p+c] = od;
      assign e1_omg_nxt[NUM_CW*p+c] = i_omg[c][0] ^ gf_cmul(
          i_omg[c][1], M1
      ) ^ gf_cmul(
          i_omg[c][2], M2
      ) ^ gf_cmul(
          i_omg[c][3], M3
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      e1_row_r   <= i_row;
      e1_idx_r   <= i_idx;
      e1_first_r <= i_first;
      e1_last_r  <= i_last;
      e1_nz_r    <= i_nz;
      e1_len_r   <= i_len;
      e1_fail_r  <= i_fail;
      e1_root_r  <= e1_root_nxt;
      e1_odd_r   <= e1_odd_nxt;
      e1_omg_r   <= e1_omg_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // E2: inverse of the odd part; roots per codeword and per logical lane of the row
  // ---------------------------------------------------------------------------------------
  always_comb begin
    unique case (i_width)
      WIDTH_X1: lmask = 3'd0;
      WIDTH_X2: lmask = 3'd1;
      WIDTH_X4: lmask = 3'd3;
      default:  lmask = 3'd7;
    endcase
  end

  always_comb begin
    logic [2:0] blk;  // block of the flit, low bits: its logical lane at the width
    for (int unsigned b = 0; b < ROW_BYTES; b++) begin
      e2_inv_nxt[b] = GF_INV_TAB[e1_odd_r[b]];
    end
    e2_rcnt_nxt = '0;
    e2_lcnt_nxt = '0;
    for (int unsigned b = 0; b < ROW_BYTES; b++) begin
      blk = 3'((32'(e1_idx_r) * ROW_BYTES + b) >> 3);
      e2_rcnt_nxt[b%NUM_CW] = e2_rcnt_nxt[b%NUM_CW] + RCNT_W'(e1_root_r[b]);
      for (int unsigned l = 0; l < MAX_LANES; l++) begin
        if ((blk & lmask) == 3'(l)) begin
          e2_lcnt_nxt[l] = e2_lcnt_nxt[l] + RCNT_W'(e1_root_r[b]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (e1_valid_r) begin
      e2_row_r   <= e1_row_r;
      e2_idx_r   <= e1_idx_r;
      e2_first_r <= e1_first_r;
      e2_last_r  <= e1_last_r;
      e2_nz_r    <= e1_nz_r;
      e2_len_r   <= e1_len_r;
      e2_fail_r  <= e1_fail_r;
      e2_root_r  <= e1_root_r;
      e2_inv_r   <= e2_inv_nxt;
      e2_omg_r   <= e1_omg_r;
      e2_rcnt_r  <= e2_rcnt_nxt;
      e2_lcnt_r  <= e2_lcnt_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // E3: error values into the symbols (combinational to the decoder's output register)
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < ROW_BYTES; b++) begin : g_corr
    assign o_row[8*b+:8] = e2_row_r[8*b+:8] ^ (e2_root_r[b] ? gf_mul(
        e2_omg_r[b], e2_inv_r[b]
    ) : '0);
  end

  assign o_valid = e2_valid_r;
  assign o_idx   = e2_idx_r;
  assign o_first = e2_first_r;
  assign o_last  = e2_last_r;

  // ---------------------------------------------------------------------------------------
  // Per-flit counts, taken as each row leaves E3
  // ---------------------------------------------------------------------------------------
  always_comb begin
    acc_root_nxt = acc_root_r;
    acc_lane_nxt = acc_lane_r;
    if (e2_valid_r) begin
      for (int unsigned c = 0; c < NUM_CW; c++) begin
        acc_root_nxt[c] = sat_add(e2_first_r ? '0 : acc_root_r[c], int'(e2_rcnt_r[c]));
      end
      for (int unsigned l = 0; l < MAX_LANES; l++) begin
        acc_lane_nxt[l] = sat_add(e2_first_r ? '0 : acc_lane_r[l], int'(e2_lcnt_r[l]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (e2_valid_r) begin
      acc_root_r <= acc_root_nxt;
      acc_lane_r <= acc_lane_nxt;
    end
    if (e2_valid_r && e2_last_r) begin
      vrd_len_r  <= e2_len_r;
      vrd_fail_r <= e2_fail_r;
      vrd_nz_r   <= e2_nz_r;
    end
  end

  // Control: stage valids and the pending verdict.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
      vrd_pend_r <= 1'b0;
    end else if (i_flush) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
      vrd_pend_r <= 1'b0;
    end else begin
      e1_valid_r <= i_valid;
      e2_valid_r <= e1_valid_r;
      vrd_pend_r <= e2_valid_r && e2_last_r;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------------------
  always_comb begin
    logic ok;
    int unsigned n;
    ok = 1'b1;
    for (int unsigned c = 0; c < NUM_CW; c++) begin
      ok = ok && !vrd_fail_r[c] && (acc_root_r[c] == cnt_t'(vrd_len_r[c]));
    end
    n = 0;
    for (int unsigned c = 0; c < NUM_CW; c++) begin
      n = n + int'(acc_root_r[c]);
    end
    o_vrd_valid  = vrd_pend_r;
    o_vrd_corr   = vrd_pend_r && vrd_nz_r && ok;
    o_vrd_uncorr = vrd_pend_r && vrd_nz_r && !ok;
    o_vrd_nsym   = o_vrd_corr ? 4'(n) : '0;
    for (int unsigned l = 0; l < MAX_LANES; l++) begin
      o_vrd_lane_sym[l] = o_vrd_corr ? acc_lane_r[l] : '0;
    end
  end

`ifndef SYNTHESIS
  // Rows of one flit pass in order.
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      e2_valid_r && !e2_last_r |=> e2_valid_r && (e2_idx_r == $past(
      e2_idx_r
  ) + idx_t'(1)))
  else $error("gys_fec_chien: rows of a flit not back to back");

  // A corrected flit has at most 2t corrected symbols, spread over the lanes.
  a_nsym :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vrd_corr |-> (o_vrd_nsym != '0) && (o_vrd_nsym <= 4'(NUM_CW * FEC_T)))
  else $error("gys_fec_chien: corrected symbol count out of range");

  a_verdict_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_vrd_corr && o_vrd_uncorr))
  else $error("gys_fec_chien: verdict both corrected and uncorrectable");
`endif

endmodule
