// gys_fec_pkg: constants, types and constant functions of the Reed-Solomon FEC (gys_fec).
//
// Function: the code of the FEC page (doc/spec/fec.rst): GF(2^8) with primitive polynomial
//           0x11D, two interleaved RS(128,120) codewords per flit (codeword w holds the bytes
//           n with n mod 2 = w, symbol i is byte 2i+w, degree 127-i), generator with roots
//           alpha^0 to alpha^7, line-form layout (CRC at bytes 236..239, parity at 240..255),
//           the GF product, the power and inverse tables, x^e mod g(x) for the encoder's
//           constant XOR matrices, the null idle flit's line-form tail, the lane of a flit
//           byte at a width, and the decoder's buffer depth and latency bound.
// Latency:  none (constants, types and constant functions only).
// Handshakes: none.
package gys_fec_pkg;

  import gys_pkg::FLIT_W;
  import gys_pkg::FLIT_BYTES;
  import gys_pkg::CRC_BYTE;
  import gys_pkg::NULL_FLIT_CRC;

  // ---------------------------------------------------------------------------------------
  // Code
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SYM_W = 8;
  localparam int unsigned NUM_CW = 2;  // codewords per flit, byte n in codeword n mod 2
  localparam int unsigned CW_N = FLIT_BYTES / NUM_CW;  // 128 symbols
  localparam int unsigned NPAR = 8;  // parity symbols per codeword
  localparam int unsigned CW_K = CW_N - NPAR;  // 120 data symbols
  localparam int unsigned FEC_T = NPAR / 2;  // symbol errors corrected per codeword
  localparam int unsigned GF_ORDER = 255;  // multiplicative group of GF(2^8)
  localparam logic [SYM_W:0] PRIM_POLY = 9'h11D;  // x^8 + x^4 + x^3 + x^2 + 1

  // Line form: the CRC moves from bytes 252..255 to 236..239, the parity fills 240..255.
  localparam int unsigned FEC_CRC_BYTE = 236;
  localparam int unsigned FEC_PAR_BYTE = 240;
  localparam int unsigned FEC_CRC_BYTES = FLIT_BYTES - CRC_BYTE;  // 4

  typedef logic [SYM_W-1:0] gf_t;
  typedef gf_t [FEC_T:0] lam_t;  // error locator, coefficient k of x^k
  typedef gf_t [FEC_T-1:0] omg_t;  // error evaluator, degree 0 to 3
  typedef gf_t [NPAR-1:0] syn_t;  // syndromes S_0..S_7
  typedef logic [$clog2(NPAR+1)-1:0] len_t;  // Berlekamp-Massey length, 0..8

  // Solver result of one codeword.
  typedef struct packed {
    lam_t lam;   // error locator (scaled, inversionless)
    omg_t omg;   // error evaluator S(x) Lambda(x) mod x^4
    len_t len;   // number of errors the locator claims
    logic fail;  // length above FEC_T: uncorrectable
  } cw_res_t;

  localparam int unsigned CW_RES_W = $bits(cw_res_t);

  // ---------------------------------------------------------------------------------------
  // GF(2^8) arithmetic. gf_mul with one constant operand folds to an XOR matrix.
  // ---------------------------------------------------------------------------------------
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [2*SYM_W-2:0] p;
    p = '0;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) p = p ^ ((2 * SYM_W - 1)'(a) << i);
    end
    for (int i = 2 * SYM_W - 2; i >= SYM_W; i--) begin
      if (p[i]) p = p ^ ((2 * SYM_W - 1)'(PRIM_POLY) << (i - SYM_W));
    end
    return p[SYM_W-1:0];
  endfunction

  // Product by alpha (a shift and a conditional reduction).
  function automatic gf_t gf_xtime(gf_t a);
    return {a[SYM_W-2:0], 1'b0} ^ (a[SYM_W-1] ? PRIM_POLY[SYM_W-1:0] : '0);
  endfunction

  // Product by a constant as a bit matrix: row i holds the input bits that make output bit i.
  // Built at elaboration; gf_cmul applies it as eight XOR reductions.
  typedef logic [SYM_W-1:0][SYM_W-1:0] gf_mat_t;

  function automatic gf_mat_t gf_mat(gf_t c);
    gf_mat_t m;
    gf_t col;
    col = c;
    for (int b = 0; b < SYM_W; b++) begin
      for (int i = 0; i < SYM_W; i++) m[i][b] = col[i];
      col = gf_xtime(col);
    end
    return m;
  endfunction

  function automatic gf_t gf_cmul(gf_t x, gf_mat_t m);
    gf_t y;
    for (int i = 0; i < SYM_W; i++) y[i] = ^(x & m[i]);
    return y;
  endfunction

  // alpha^e for any integer e (negative exponents wrap modulo 255), by square and multiply.
  function automatic gf_t gf_pow(int e);
    int  m;
    gf_t r;
    gf_t b;
    m = e % int'(GF_ORDER);
    if (m < 0) m = m + int'(GF_ORDER);
    r = 8'h01;
    b = 8'h02;
    for (int i = 0; i < SYM_W; i++) begin
      if (m[i]) r = gf_mul(r, b);
      b = gf_mul(b, b);
    end
    return r;
  endfunction

  // Inverse table, entry 0 is 0: alpha^i has the inverse alpha^-i, both walked once.
  function automatic logic [255:0][SYM_W-1:0] gf_inv_tab();
    logic [255:0][SYM_W-1:0] t;
    gf_t x;
    gf_t y;
    gf_t a_inv;
    t = '0;
    x = 8'h01;
    y = 8'h01;
    a_inv = gf_pow(-1);
    for (int i = 0; i < int'(GF_ORDER); i++) begin
      t[x] = y;
      x = gf_mul(x, 8'h02);
      y = gf_mul(y, a_inv);
    end
    return t;
  endfunction

  localparam logic [255:0][SYM_W-1:0] GF_INV_TAB = gf_inv_tab();

  // ---------------------------------------------------------------------------------------
  // Generator g(x) = (x - 1)(x - alpha)...(x - alpha^7), coefficient k of x^k
  // ---------------------------------------------------------------------------------------
  function automatic gf_t [NPAR:0] gen_poly();
    gf_t [NPAR:0] g;
    gf_t [NPAR:0] n;
    g = '0;
    g[0] = 8'h01;
    for (int j = 0; j < int'(NPAR); j++) begin
      n = '0;
      for (int k = 0; k < int'(NPAR); k++) begin
        n[k+1] = n[k+1] ^ g[k];
        n[k]   = n[k] ^ gf_mul(g[k], gf_pow(j));
      end
      g = n;
    end
    return g;
  endfunction

  localparam gf_t [NPAR:0] GEN_POLY = gen_poly();

  // r(x) x mod g(x): the coefficient shifted out of x^7 folds back through g(x).
  function automatic gf_t [NPAR-1:0] xmul_mod(gf_t [NPAR-1:0] r);
    gf_t [NPAR-1:0] n;
    n[0] = gf_mul(r[NPAR-1], GEN_POLY[0]);
    for (int k = 1; k < int'(NPAR); k++) n[k] = r[k-1] ^ gf_mul(r[NPAR-1], GEN_POLY[k]);
    return n;
  endfunction

  // x^e mod g(x), coefficient k of x^k (k = 0..7).
  function automatic gf_t [NPAR-1:0] xpow_mod(int unsigned e);
    gf_t [NPAR-1:0] r;
    r = '0;
    r[0] = 8'h01;
    for (int unsigned s = 0; s < e; s++) r = xmul_mod(r);
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Line form of the null idle flit: bytes 0..235 zero, CRC field, parity (bytes 236..255)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NULL_TAIL_BYTES = FLIT_BYTES - FEC_CRC_BYTE;  // 20

  function automatic logic [8*NULL_TAIL_BYTES-1:0] null_tail();
    logic [8*NULL_TAIL_BYTES-1:0] t;
    gf_t [NUM_CW-1:0][NPAR-1:0] par;
    gf_t [NPAR-1:0] w;
    gf_t d;
    int unsigned i;
    par = '0;
    // The CRC bytes are the only nonzero data symbols: byte 236+k is symbol 118 + k/2 of
    // codeword k mod 2, of degree 119 - i in d(x), so it adds d x^(127-i) mod g(x).
    for (int unsigned k = 0; k < FEC_CRC_BYTES; k++) begin
      d = NULL_FLIT_CRC[8*k+:8];
      i = (FEC_CRC_BYTE + k) / NUM_CW;
      w = xpow_mod(CW_N - 1 - i);
      for (int unsigned c = 0; c < NPAR; c++) begin
        par[k%NUM_CW][c] = par[k%NUM_CW][c] ^ gf_mul(d, w[c]);
      end
    end
    t = '0;
    t[0+:32] = NULL_FLIT_CRC;
    // Parity byte 240 + 2k + w holds coefficient 7 - k of codeword w.
    for (int unsigned k = 0; k < NPAR; k++) begin
      for (int unsigned c = 0; c < NUM_CW; c++) begin
        t[8*(FEC_PAR_BYTE-FEC_CRC_BYTE+NUM_CW*k+c)+:8] = par[c][NPAR-1-k];
      end
    end
    return t;
  endfunction

  localparam logic [8*NULL_TAIL_BYTES-1:0] FEC_NULL_TAIL = null_tail();

  // ---------------------------------------------------------------------------------------
  // Decoder geometry: buffer rows and the latency bound of the FEC page
  // ---------------------------------------------------------------------------------------
  function automatic int unsigned buf_rows(int unsigned row_w);
    int unsigned need;
    int unsigned d;
    need = 2 * (FLIT_W / row_w) + 12;
    d = 1;
    while (d < need) d = 2 * d;
    return d;
  endfunction

  function automatic int unsigned dec_max_lat(int unsigned row_w);
    return FLIT_W / row_w + 16;
  endfunction

  // Lane cycles from a flit's last row in to its solver result at the read-out: the
  // syndrome register, one stage per Berlekamp-Massey iteration, the result queue.
  localparam int unsigned DEC_SOLVE_LAT = 1 + NPAR + 1;

endpackage
