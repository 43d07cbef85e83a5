// gys_fec_syn: syndromes of the two codewords of a flit, computed as its rows arrive.
//
// Function:   for each row of a flit (line form), S_j <- S_j alpha^(j m) + sum over the row's
//             m = ROW_W/16 symbols s_p of that codeword of s_p alpha^(j (m-1-p)), j = 0..7
//             (Horner's rule; constant XOR matrices), from zero at the first row. After the
//             last row o_syn holds S_j = v(alpha^j) of each codeword, o_zero tells that all
//             are zero, and o_null that the flit is also the null idle flit (bytes 0..235
//             zero, CRC field NULL_FLIT_CRC). A first row restarts the flit.
// Latency:    o_valid, o_syn, o_zero and o_null one cycle after the last row's i_valid.
// Handshakes: none: a row is taken whenever i_valid is high; i_flush drops the open flit.
module gys_fec_syn #(
    parameter int unsigned ROW_W = 512
) (
    // Clock and reset (link reset)
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_flush,
    // Rows of a flit (line form)
    input  logic                                        i_valid,
    input  logic                                        i_first,
    input  logic                                        i_last,
    input  logic              [              ROW_W-1:0] i_row,
    // Syndromes of the flit
    output logic                                        o_valid,
    output gys_fec_pkg::syn_t [gys_fec_pkg::NUM_CW-1:0] o_syn,
    output logic                                        o_zero,
    output logic                                        o_null
);

  import gys_pkg::*;
  import gys_fec_pkg::*;

  localparam int unsigned ROWS = FLIT_W / ROW_W;
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned SYMS = ROW_BYTES / NUM_CW;
  localparam int unsigned IDX_W = $clog2(ROWS);

  typedef logic [IDX_W-1:0] idx_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((ROW_W == 128) || (ROW_W == 512) || (ROW_W == 1024))) begin : g_bad_row_w
    $error("gys_fec_syn: ROW_W must be 128, 512 or 1024");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  syn_t [NUM_CW-1:0] syn_r;
  syn_t [NUM_CW-1:0] syn_nxt;
  logic null_r;  // the flit so far matches the null idle flit
  logic null_nxt;
  logic row_null;  // the row matches the null idle flit's row
  idx_t idx_r;  // index of the next row
  idx_t idx_nxt;
  idx_t in_idx;
  logic done_r;
  logic done_nxt;

  assign in_idx = i_first ? '0 : idx_r;

  // ---------------------------------------------------------------------------------------
  // Horner step over one row. Bit i of syndrome j of codeword c is an XOR over the row bits
  // of ROW_MASK(c, j)[i] and over the previous value's bits times alpha^(j m).
  // ---------------------------------------------------------------------------------------
  typedef logic [SYM_W-1:0][ROW_W-1:0] rmask_t;

  // Row symbol p of codeword c (byte 2p + c) weighs alpha^(j (m-1-p)); its bit b adds
  // alpha^b times that.
  function automatic rmask_t row_mask(int unsigned c, int unsigned j);
    rmask_t m;
    gf_t w;
    gf_t step;
    gf_t col;
    m = '0;
    w = 8'h01;
    step = gf_pow(int'(j));
    for (int p = int'(SYMS) - 1; p >= 0; p--) begin
      col = w;
      for (int b = 0; b < SYM_W; b++) begin
        for (int i = 0; i < SYM_W; i++) m[i][8*(NUM_CW*p+c)+b] = col[i];
        col = gf_xtime(col);
      end
      w = gf_mul(w, step);
    end
    return m;
  endfunction

  syn_t [NUM_CW-1:0] syn_in;

  assign syn_in = i_first ? '0 : syn_r;

  for (genvar c = 0; c < NUM_CW; c++) begin : g_cw
    for (genvar j = 0; j < NPAR; j++) begin : g_syn
      localparam rmask_t RMASK = row_mask(c, j);
      localparam gf_mat_t SMAT = gf_mat(gf_pow(j * SYMS));
      gf_t prev;
      assign prev = gf_cmul(syn_in[c][j], SMAT);
      for (genvar i = 0; i < SYM_W; i++) begin : g_bit
        assign syn_nxt[c][j][i] = prev[i] ^ (^(i_row & RMASK[i]));
      end
    end
  end

  // Null idle flit: bytes below 236 zero, bytes 236..239 the null flit's CRC; the parity
  // bytes follow from the syndromes being zero.
  always_comb begin
    int unsigned n;
    logic [ROWS-1:0] rmatch;
    for (int unsigned r = 0; r < ROWS; r++) begin
      rmatch[r] = 1'b1;
      for (int unsigned b = 0; b < ROW_BYTES; b++) begin
        n = r * ROW_BYTES + b;
        if (n < FEC_CRC_BYTE) begin
          rmatch[r] = rmatch[r] && (i_row[8*b+:8] == 8'h00);
        end else if (n < FEC_PAR_BYTE) begin
          rmatch[r] = rmatch[r] && (i_row[8*b+:8] == FEC_NULL_TAIL[8*(n-FEC_CRC_BYTE)+:8]);
        end
      end
    end
    row_null = rmatch[in_idx];
  end

  always_comb begin
    idx_nxt  = idx_r;
    null_nxt = null_r;
    done_nxt = 1'b0;
    if (i_valid) begin
      idx_nxt  = i_last ? '0 : in_idx + idx_t'(1);
      null_nxt = (i_first ? 1'b1 : null_r) && row_null;
      done_nxt = i_last;
    end
    if (i_flush) begin
      idx_nxt  = '0;
      done_nxt = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idx_r  <= '0;
      done_r <= 1'b0;
    end else begin
      idx_r  <= idx_nxt;
      done_r <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      syn_r  <= syn_nxt;
      null_r <= null_nxt;
    end
  end

  assign o_valid = done_r;
  assign o_syn   = syn_r;
  assign o_zero  = (syn_r == '0);
  assign o_null  = null_r && o_zero;

`ifndef SYNTHESIS
  a_last_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_last == (in_idx == idx_t'(ROWS - 1))))
  else $error("gys_fec_syn: last flag does not match the row count");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_syn))
  else $error("gys_fec_syn: unknown syndromes");
`endif

endmodule
