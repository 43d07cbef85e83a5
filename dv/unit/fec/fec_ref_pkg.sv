// fec_ref_pkg: reference Reed-Solomon codec of the FEC specification page (Forward error
// correction), written from that page alone: GF(2^8) from the primitive polynomial, the
// generator polynomial from its roots, the framer-form to line-form mapping, the two
// interleaved RS(128,120) codewords of a flit, syndromes, a bounded-distance decoder
// (Berlekamp-Massey, Chien search, Forney), the per-flit verdict with the corrected symbols per
// logical lane, the lane byte mapping of the lane format page and a bit-serial CRC-32.
//
// Function: plain functions on whole flits (FLIT_W bits, byte n at bits 8n+7:8n); field
//           arithmetic by shift and add, no tables, so nothing needs an initialisation call.
//           self_test() checks the codec against the page's constants and worked examples and
//           returns an empty string when every check holds.
// Latency:  none (functions only). Handshakes: none.
// Build size: every function with a loop is kept out of line (no_inline_task): Verilator would
// otherwise inline and unroll them into each caller, which made the top-level bench's C++
// twice its size (238 MB against 118 MB at SOCKET).
// Used by the gys_fec unit bench and meant for the top-level reference model; it depends on no
// design file.
package fec_ref_pkg;

  // ---------------------------------------------------------------------------------------
  // Geometry of the code (Forward error correction, "The code")
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FLIT_BYTES = 256;
  localparam int unsigned FLIT_W = 8 * FLIT_BYTES;
  localparam int unsigned CW_N = 128;  // symbols per codeword
  localparam int unsigned CW_K = 120;  // data symbols per codeword
  localparam int unsigned NPAR = CW_N - CW_K;  // parity symbols per codeword
  localparam int unsigned T_CORR = NPAR / 2;  // symbol errors corrected per codeword
  localparam int unsigned NUM_CW = 2;  // interleaved codewords per flit
  localparam int unsigned GF_ORDER = 255;  // multiplicative order of alpha
  localparam bit [8:0] PRIM_POLY = 9'h11D;  // x^8 + x^4 + x^3 + x^2 + 1
  localparam bit [7:0] ALPHA = 8'h02;
  // Byte positions of the two flit forms
  localparam int unsigned SLOT_END = 236;  // first byte after slot 13
  localparam int unsigned FRAMER_CRC = 252;  // CRC-32 in the framer form
  localparam int unsigned LINE_CRC = 236;  // CRC-32 in the line form
  localparam int unsigned LINE_PAR = 240;  // first parity byte in the line form
  localparam int unsigned CRC_BYTES = 4;
  localparam int unsigned BLOCK_BYTES = 8;  // a 64-bit lane block
  localparam int unsigned FLIT_BLOCKS = FLIT_BYTES / BLOCK_BYTES;
  localparam int unsigned MAX_LANES = 8;
  localparam bit [31:0] NULL_CRC = 32'hA663_59F1;  // CRC-32 of 252 zero bytes

  typedef bit [FLIT_W-1:0] flit_t;
  typedef bit [CW_N-1:0][7:0] cw_t;  // cw[i] is symbol i
  typedef bit [NPAR:0][7:0] gpoly_t;  // g[k] is the coefficient of x^k
  typedef bit [NPAR-1:0][7:0] synd_t;  // s[j] = v(alpha^j)
  typedef bit [NPAR-1:0][7:0] par_t;  // r[k] is the coefficient of x^k of the remainder
  typedef bit [2*NPAR:0][7:0] poly_t;  // working polynomial of the decoder

  // The generator polynomial as the specification prints it, x^0 first.
  localparam gpoly_t GEN_SPEC = {8'h01, 8'hFF, 8'h0B, 8'h51, 8'h36, 8'hEF, 8'hAD, 8'hC8, 8'h18};

  typedef enum bit [1:0] {
    V_GOOD,
    V_CORR,
    V_UNCORR
  } verdict_e;

  // One flit's decoding result.
  typedef struct packed {
    verdict_e                verdict;
    bit [NUM_CW-1:0]         cw_unc;    // codeword found uncorrectable
    bit [NUM_CW-1:0][3:0]    cw_nerr;   // symbols corrected per codeword
    bit [3:0]                nsym;      // symbols corrected in the flit (corrected only)
    bit [MAX_LANES-1:0][3:0] lane_sym;  // of them, per logical lane (corrected only)
    bit                      internal;  // the decoder's own consistency check failed
    flit_t                   line;      // line form after correction (received if not)
    flit_t                   framer;    // decoder output, framer form
  } dec_res_t;

  // ---------------------------------------------------------------------------------------
  // GF(2^8)
  // ---------------------------------------------------------------------------------------
  function automatic bit [7:0] gf_mul(bit [7:0] a, bit [7:0] b);
    /*verilator no_inline_task*/
    bit [8:0] aa;
    bit [7:0] p;
    aa = {1'b0, a};
    p  = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) p ^= aa[7:0];
      aa = aa << 1;
      if (aa[8]) aa ^= PRIM_POLY;
    end
    return p;
  endfunction

  function automatic bit [7:0] gf_pow(bit [7:0] a, int unsigned e);
    /*verilator no_inline_task*/
    bit [7:0] r;
    bit [7:0] s;
    r = 8'h01;
    s = a;
    while (e != 0) begin
      if (e[0]) r = gf_mul(r, s);
      s = gf_mul(s, s);
      e = e >> 1;
    end
    return r;
  endfunction

  // alpha^e for any integer exponent.
  function automatic bit [7:0] alpha_pow(int e);
    int m;
    m = e % int'(GF_ORDER);
    if (m < 0) m += int'(GF_ORDER);
    return gf_pow(ALPHA, m);
  endfunction

  // a^254 = a^-1 for a nonzero a (0 for 0).
  function automatic bit [7:0] gf_inv(bit [7:0] a);
    return gf_pow(a, GF_ORDER - 1);
  endfunction

  // Value of the polynomial p (coefficient of x^k at index k) at x.
  function automatic bit [7:0] poly_eval(poly_t p, bit [7:0] x);
    /*verilator no_inline_task*/
    bit [7:0] acc;
    acc = '0;
    for (int k = 2 * NPAR; k >= 0; k--) acc = gf_mul(acc, x) ^ p[k];
    return acc;
  endfunction

  // g(x) = (x - 1)(x - alpha)...(x - alpha^(NPAR-1)), from its roots.
  function automatic gpoly_t gen_poly();
    /*verilator no_inline_task*/
    gpoly_t g;
    bit [7:0] root;
    g = '0;
    g[0] = 8'h01;
    for (int j = 0; j < NPAR; j++) begin
      root = alpha_pow(j);
      // g <- g * (x + root): shift up and add root times g
      for (int k = NPAR; k > 0; k--) g[k] = g[k-1] ^ gf_mul(g[k], root);
      g[0] = gf_mul(g[0], root);
    end
    return g;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Flit forms, codewords and lanes
  // ---------------------------------------------------------------------------------------
  function automatic bit [7:0] get_byte(flit_t f, int unsigned n);
    return f[8*n+:8];
  endfunction

  function automatic flit_t set_byte(flit_t f, int unsigned n, bit [7:0] v);
    f[8*n+:8] = v;
    return f;
  endfunction

  // Codeword w of a line-form flit: symbol i is byte 2i + w.
  function automatic cw_t get_cw(flit_t line, int unsigned w);
    /*verilator no_inline_task*/
    cw_t c;
    for (int unsigned i = 0; i < CW_N; i++) c[i] = get_byte(line, 2 * i + w);
    return c;
  endfunction

  function automatic flit_t put_cw(flit_t line, int unsigned w, cw_t c);
    /*verilator no_inline_task*/
    for (int unsigned i = 0; i < CW_N; i++) line = set_byte(line, 2 * i + w, c[i]);
    return line;
  endfunction

  // Logical lane that carries flit byte n at width lanes (block n div 8 on lane block mod W).
  function automatic int unsigned lane_of_byte(int unsigned n, int unsigned lanes);
    return (n / BLOCK_BYTES) % lanes;
  endfunction

  // Flit byte of byte m of lane l's part of a flit at width lanes.
  function automatic int unsigned lane_byte(int unsigned l, int unsigned m, int unsigned lanes);
    return BLOCK_BYTES * (l + lanes * (m / BLOCK_BYTES)) + (m % BLOCK_BYTES);
  endfunction

  // Bytes of one lane's part of a flit at width lanes.
  function automatic int unsigned lane_bytes(int unsigned lanes);
    return FLIT_BYTES / lanes;
  endfunction

  // Bit-serial CRC-32 of the flit format page over bytes 0 to 251 (reflected 0xEDB88320,
  // preset all ones, result complemented), flit bit 0 first.
  function automatic bit [31:0] crc32(flit_t f);
    /*verilator no_inline_task*/
    bit [31:0] c;
    c = '1;
    for (int unsigned i = 0; i < 8 * FRAMER_CRC; i++) begin
      if (c[0] ^ f[i]) c = (c >> 1) ^ 32'hEDB8_8320;
      else c = c >> 1;
    end
    return ~c;
  endfunction

  // Framer form with its CRC field written (bytes 236 to 251 are the caller's).
  function automatic flit_t set_crc(flit_t f);
    f[8*FRAMER_CRC+:32] = crc32(f);
    return f;
  endfunction

  // Remainder of x^NPAR d(x) mod g(x) for the data symbols c[0..CW_K-1] (c[0] the highest
  // degree), by long division one symbol at a time.
  function automatic par_t parity(cw_t c);
    /*verilator no_inline_task*/
    gpoly_t g;
    par_t r;
    bit [7:0] fb;
    g = gen_poly();
    r = '0;
    for (int unsigned i = 0; i < CW_K; i++) begin
      fb = c[i] ^ r[NPAR-1];
      for (int k = NPAR - 1; k > 0; k--) r[k] = r[k-1] ^ gf_mul(fb, g[k]);
      r[0] = gf_mul(fb, g[0]);
    end
    return r;
  endfunction

  // Framer form to line form: the CRC moves to bytes 236 to 239, parity at 240 to 255.
  function automatic flit_t encode(flit_t framer);
    /*verilator no_inline_task*/
    flit_t line;
    cw_t   c;
    par_t  r;
    line = framer;
    for (int unsigned k = 0; k < CRC_BYTES; k++)
    line = set_byte(line, LINE_CRC + k, get_byte(framer, FRAMER_CRC + k));
    for (int unsigned n = LINE_CRC + CRC_BYTES; n < FLIT_BYTES; n++) line = set_byte(line, n, 0);
    for (int unsigned w = 0; w < NUM_CW; w++) begin
      c = get_cw(line, w);
      r = parity(c);
      for (int unsigned k = 0; k < NPAR; k++) c[CW_K+k] = r[NPAR-1-k];
      line = put_cw(line, w, c);
    end
    return line;
  endfunction

  // Line form to framer form: bytes 0 to 235 kept, 236 to 251 zero, CRC back at 252 to 255.
  function automatic flit_t to_framer(flit_t line);
    /*verilator no_inline_task*/
    flit_t f;
    f = line;
    for (int unsigned n = SLOT_END; n < FRAMER_CRC; n++) f = set_byte(f, n, 0);
    for (int unsigned k = 0; k < CRC_BYTES; k++)
    f = set_byte(f, FRAMER_CRC + k, get_byte(line, LINE_CRC + k));
    return f;
  endfunction

  // The framer form's bytes 236 to 251 are zero (a flit the encoder may take).
  function automatic bit framer_ok(flit_t f);
    /*verilator no_inline_task*/
    for (int unsigned n = SLOT_END; n < FRAMER_CRC; n++) if (get_byte(f, n) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // The null idle flit: bytes 0 to 251 zero, CRC 0xA66359F1.
  function automatic flit_t null_framer();
    flit_t f;
    f = '0;
    f[8*FRAMER_CRC+:32] = NULL_CRC;
    return f;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------------------
  function automatic synd_t syndromes(cw_t v);
    /*verilator no_inline_task*/
    synd_t s;
    bit [7:0] aj;
    for (int j = 0; j < NPAR; j++) begin
      aj   = alpha_pow(j);
      s[j] = '0;
      for (int unsigned i = 0; i < CW_N; i++) s[j] = gf_mul(s[j], aj) ^ v[i];
    end
    return s;
  endfunction

  // Bounded-distance decoding of one codeword. Returns the corrected word in c, the number of
  // corrected symbols in nerr; unc when no codeword lies within T_CORR symbols; internal when
  // a located correction fails to give zero syndromes (a fault of this function).
  function automatic void decode_cw(input cw_t v, output cw_t c, output int unsigned nerr,
                                    output bit unc, output bit internal);
    /*verilator no_inline_task*/
    synd_t s;
    poly_t lam;
    poly_t bb;
    poly_t tmp;
    poly_t om;
    poly_t dlam;
    bit [7:0] d;
    bit [7:0] bd;
    bit [7:0] coef;
    bit [7:0] xinv;
    bit [7:0] x;
    bit [7:0] e;
    int len;
    int shift;
    int deg;
    c = v;
    nerr = 0;
    unc = 1'b0;
    internal = 1'b0;
    s = syndromes(v);
    if (s == '0) return;
    // Berlekamp-Massey: shortest LFSR lam generating s[0..NPAR-1]
    lam = '0;
    lam[0] = 8'h01;
    bb = lam;
    len = 0;
    shift = 1;
    bd = 8'h01;
    for (int r = 0; r < NPAR; r++) begin
      d = s[r];
      for (int i = 1; i <= len; i++) d ^= gf_mul(lam[i], s[r-i]);
      if (d == 0) begin
        shift++;
      end else begin
        coef = gf_mul(d, gf_inv(bd));
        tmp  = lam;
        for (int k = 2 * NPAR; k >= shift; k--) lam[k] ^= gf_mul(coef, bb[k-shift]);
        if (2 * len <= r) begin
          len = r + 1 - len;
          bb = tmp;
          bd = d;
          shift = 1;
        end else begin
          shift++;
        end
      end
    end
    deg = 0;
    for (int k = 0; k <= 2 * NPAR; k++) if (lam[k] != 0) deg = k;
    if (len > int'(T_CORR) || deg != len) begin
      unc = 1'b1;
      return;
    end
    // Omega = S(x) lam(x) mod x^NPAR; lam' (formal derivative)
    om = '0;
    for (int i = 0; i < NPAR; i++)
    for (int k = 0; k <= len; k++) if (i + k < NPAR) om[i+k] ^= gf_mul(s[i], lam[k]);
    dlam = '0;
    for (int k = 1; k <= 2 * NPAR; k += 2) dlam[k-1] = lam[k];
    // Chien search over the 128 positions of the shortened code, Forney's values
    for (int unsigned i = 0; i < CW_N; i++) begin
      x = alpha_pow(CW_N - 1 - i);
      xinv = gf_inv(x);
      if (poly_eval(lam, xinv) == 0) begin
        // first consecutive root 0: e = X Omega(X^-1) / lam'(X^-1)
        e = gf_mul(x, gf_mul(poly_eval(om, xinv), gf_inv(poly_eval(dlam, xinv))));
        if (e == 0) internal = 1'b1;
        c[i] ^= e;
        nerr++;
      end
    end
    // Fewer roots than the locator's degree: beyond the code's reach, where a zero Forney value
    // at a root is no inconsistency of the decoder itself.
    if (nerr != len) begin
      unc      = 1'b1;
      internal = 1'b0;
      c        = v;
      nerr     = 0;
      return;
    end
    if (syndromes(c) != '0) internal = 1'b1;
  endfunction

  // A received line-form flit, decoded at receive width lanes (for the per-lane counts).
  function automatic dec_res_t decode(flit_t line, int unsigned lanes);
    /*verilator no_inline_task*/
    dec_res_t    res;
    cw_t         v;
    cw_t         c;
    int unsigned nerr;
    bit          unc;
    bit          intl;
    bit          any;
    res = '0;
    res.line = line;
    any = 1'b0;
    for (int unsigned w = 0; w < NUM_CW; w++) begin
      v = get_cw(line, w);
      decode_cw(v, c, nerr, unc, intl);
      res.internal |= intl;
      res.cw_unc[w]  = unc;
      res.cw_nerr[w] = 4'(nerr);
      if (unc) continue;
      if (nerr != 0) any = 1'b1;
      res.line = put_cw(res.line, w, c);
    end
    if (res.cw_unc != 0) begin
      res.verdict = V_UNCORR;
      res.line = line;
    end else if (any) begin
      res.verdict = V_CORR;
      res.nsym = res.cw_nerr[0] + res.cw_nerr[1];
      for (int unsigned n = 0; n < FLIT_BYTES; n++)
      if (get_byte(res.line, n) != get_byte(line, n))
        res.lane_sym[lane_of_byte(n, lanes)] = res.lane_sym[lane_of_byte(n, lanes)] + 1;
    end else begin
      res.verdict = V_GOOD;
    end
    res.framer = to_framer(res.line);
    return res;
  endfunction

  // Number of symbols in which two codewords differ.
  function automatic int unsigned cw_dist(cw_t a, cw_t b);
    /*verilator no_inline_task*/
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < CW_N; i++) if (a[i] != b[i]) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Self-check of the reference
  // ---------------------------------------------------------------------------------------
  // A small xorshift generator of its own, so the self-test does not depend on the caller.
  function automatic longint unsigned st_next(ref longint unsigned st);
    st ^= st << 13;
    st ^= st >> 7;
    st ^= st << 17;
    return st;
  endfunction

  // Encodes n random framer-form flits; checks every codeword's syndromes; injects every
  // number of symbol errors from 1 to T_CORR per codeword at random positions and values and
  // checks the exact correction and the counts; injects T_CORR+1 to NPAR errors and checks that
  // the result is either uncorrectable or a codeword within T_CORR symbols of the received word.
  function automatic string self_test(int unsigned n, int unsigned seed);
    /*verilator no_inline_task*/
    string                      err;
    gpoly_t                     g;
    flit_t                      f;
    flit_t                      l;
    flit_t                      bad;
    flit_t                      exp_tail;
    dec_res_t                   res;
    cw_t                        c;
    cw_t                        v;
    cw_t                        o;
    synd_t                      s;
    longint unsigned            st;
    int unsigned                nerr;
    int unsigned                pos;
    int unsigned                ne;
    int unsigned                n_miscorr;
    int unsigned                n_unc;
    bit                         unc;
    bit                         intl;
    bit              [CW_N-1:0] hit;
    bit              [     7:0] val;
    err = "";
    st  = 64'h2545_F491_4F6C_DD1D ^ (64'(seed) << 20);
    // Field: alpha primitive (order 255), inverses
    for (int unsigned e = 1; e < GF_ORDER; e++)
    if (gf_pow(ALPHA, e) == 8'h01) err = {err, $sformatf(" alpha^%0d = 1", e)};
    if (gf_pow(ALPHA, GF_ORDER) != 8'h01) err = {err, " alpha^255 != 1"};
    if (gf_pow(ALPHA, 8) != PRIM_POLY[7:0]) err = {err, " alpha^8 != 0x1D"};
    for (int a = 1; a < 256; a++)
    if (gf_mul(8'(a), gf_inv(8'(a))) != 8'h01) err = {err, $sformatf(" inverse of %02x", a)};
    // Generator: from the roots equals the printed coefficients; each root is a root
    g = gen_poly();
    if (g != GEN_SPEC) err = {err, $sformatf(" generator %h differs from the specification", g)};
    // Worked examples of the specification page
    f = null_framer();
    if (crc32(f) != NULL_CRC) err = {err, " CRC-32 of the null idle flit"};
    l = encode(f);
    exp_tail = '0;
    exp_tail[159:0] = 160'h5CAD_E5E1_BB39_0726_78F1_8027_D26A_D07D_A663_59F1;
    if (l[8*LINE_CRC+:160] != exp_tail[159:0])
      err = {err, $sformatf(" null idle line tail %h", l[8*LINE_CRC+:160])};
    if (l[8*LINE_CRC-1:0] != '0) err = {err, " null idle line bytes 0 to 235"};
    f = '0;
    for (int unsigned k = 0; k < SLOT_END; k++) f = set_byte(f, k, 8'(k));
    f = set_crc(f);
    if (f[8*FRAMER_CRC+:32] != 32'h8F30_E38A) err = {err, " CRC-32 of the byte-count flit"};
    l = encode(f);
    exp_tail[159:0] = 160'hC56D_FE50_33A4_8C76_C4AE_F204_36DE_EA23_8F30_E38A;
    if (l[8*LINE_CRC+:160] != exp_tail[159:0])
      err = {err, $sformatf(" byte-count line tail %h", l[8*LINE_CRC+:160])};
    if (to_framer(l) != f) err = {err, " byte-count flit: to_framer(encode(f)) != f"};
    // Random flits
    n_miscorr = 0;
    n_unc = 0;
    for (int unsigned t = 0; t < n && err.len() < 400; t++) begin
      f = '0;
      for (int unsigned k = 0; k < SLOT_END; k++) f = set_byte(f, k, 8'(st_next(st)));
      f = set_crc(f);
      l = encode(f);
      if (to_framer(l) != f) err = {err, " to_framer(encode(f)) != f"};
      for (int unsigned w = 0; w < NUM_CW; w++) begin
        c = get_cw(l, w);
        s = syndromes(c);
        if (s != '0) err = {err, $sformatf(" flit %0d codeword %0d syndromes %h", t, w, s)};
        for (int unsigned j = 0; j < NPAR; j++) begin
          // an independent evaluation of c(alpha^j), powers taken directly
          val = '0;
          for (int unsigned i = 0; i < CW_N; i++)
          val ^= gf_mul(c[i], alpha_pow(int'(j * (CW_N - 1 - i))));
          if (val != 0) err = {err, $sformatf(" flit %0d codeword %0d c(alpha^%0d)", t, w, j)};
        end
      end
      res = decode(l, 1);
      if (res.verdict != V_GOOD || res.framer != f) err = {err, " codeword not taken as good"};
      // 1 to NPAR errors in each codeword
      for (ne = 1; ne <= NPAR; ne++) begin
        bad = l;
        for (int unsigned w = 0; w < NUM_CW; w++) begin
          hit = '0;
          for (int unsigned k = 0; k < ne; k++) begin
            do pos = int'(st_next(st) % CW_N); while (hit[pos]);
            hit[pos] = 1'b1;
            do val = 8'(st_next(st)); while (val == 0);
            bad = set_byte(bad, 2 * pos + w, get_byte(bad, 2 * pos + w) ^ val);
          end
        end
        res = decode(bad, 8);
        if (res.internal) err = {err, $sformatf(" flit %0d %0d errors: internal check", t, ne)};
        if (ne <= T_CORR) begin
          if (res.verdict != V_CORR || res.line != l || res.framer != f || res.nsym != 2 * ne ||
              res.cw_nerr[0] != ne || res.cw_nerr[1] != ne)
            err = {err, $sformatf(" flit %0d %0d errors per codeword not corrected", t, ne)};
        end else begin
          for (int unsigned w = 0; w < NUM_CW; w++) begin
            v = get_cw(bad, w);
            decode_cw(v, o, nerr, unc, intl);
            if (unc) begin
              n_unc++;
            end else begin
              n_miscorr++;
              if (syndromes(o) != '0 || cw_dist(o, v) > T_CORR || cw_dist(o, v) != nerr)
                err = {err, $sformatf(" flit %0d %0d errors: bad miscorrection", t, ne)};
            end
          end
        end
      end
      // Single error: the closed form S_1 / S_0 = X, e = S_0 against the decoder
      bad = l;
      pos = int'(st_next(st) % CW_N);
      do val = 8'(st_next(st)); while (val == 0);
      bad = set_byte(bad, 2 * pos, get_byte(bad, 2 * pos) ^ val);
      s   = syndromes(get_cw(bad, 0));
      if (s[0] != val || gf_mul(s[1], gf_inv(s[0])) != alpha_pow(CW_N - 1 - pos))
        err = {err, $sformatf(" flit %0d single error at %0d: syndromes", t, pos)};
    end
    // Per-lane counts: one error in each of the first two blocks of lane 1 at x4
    l   = encode(null_framer());
    bad = l;
    bad = set_byte(bad, lane_byte(1, 0, 4), 8'h01);
    bad = set_byte(bad, lane_byte(1, 9, 4), 8'h80);
    res = decode(bad, 4);
    if (res.verdict != V_CORR || res.nsym != 2 || res.lane_sym[1] != 2 || res.lane_sym[0] != 0)
      err = {err, " per-lane count at x4"};
    if (lane_byte(1, 9, 4) != 8 * 5 + 1) err = {err, " lane byte mapping"};
    if (n >= 8 && n_miscorr == 0 && n_unc == 0) err = {err, " no beyond-t case decoded"};
    return err;
  endfunction

endpackage
