// gys_fec_bm: error locator and evaluator of both codewords of a flit (pipelined solver).
//
// Function:   inversionless Berlekamp-Massey over the syndromes S_0..S_7 of each codeword,
//             one of the 2t = 8 iterations per pipeline stage: discrepancy
//             d = sum_i lambda_i S_(r-i); lambda <- gamma lambda + d x B; when d != 0 and
//             2L <= r, B <- the old lambda, L <- r + 1 - L, gamma <- d, else B <- x B. The
//             locator is kept to degree 4 (a length above 4 marks the codeword
//             uncorrectable, and then the truncation does not matter). At the output the
//             evaluator Omega = S Lambda mod x^4 is formed combinationally from the last
//             stage. Both codewords in parallel; a new flit may enter every cycle.
// Latency:    o_valid and o_res 8 cycles after i_valid (Omega combinational at the output).
// Handshakes: none: i_valid is taken every cycle; i_flush empties the pipeline.
module gys_fec_bm (
    // Clock and reset (link reset)
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_flush,
    // Syndromes of a flit
    input  logic                                           i_valid,
    input  gys_fec_pkg::syn_t    [gys_fec_pkg::NUM_CW-1:0] i_syn,
    // Result
    output logic                                           o_valid,
    output gys_fec_pkg::cw_res_t [gys_fec_pkg::NUM_CW-1:0] o_res
);

  import gys_fec_pkg::*;

  localparam int unsigned STAGES = NPAR;  // one iteration per stage

  // State of one codeword between iterations.
  typedef struct packed {
    lam_t lam;  // locator
    lam_t bp;   // correction polynomial
    gf_t  gam;  // scale of the last length change
    len_t len;  // length L
    syn_t syn;  // syndromes, carried for the later iterations and Omega
  } bm_st_t;

  typedef bm_st_t [NUM_CW-1:0] bm_row_t;

  // One iteration (r fixed per stage).
  function automatic bm_st_t bm_step(bm_st_t s, int unsigned r);
    bm_st_t n;
    gf_t d;
    d = '0;
    for (int unsigned i = 0; i <= FEC_T; i++) begin
      if (i <= r) d = d ^ gf_mul(s.lam[i], s.syn[r-i]);
    end
    n = s;
    for (int unsigned i = 0; i <= FEC_T; i++) begin
      n.lam[i] = gf_mul(s.gam, s.lam[i]) ^ ((i == 0) ? '0 : gf_mul(d, s.bp[i-1]));
    end
    if ((d != '0) && (2 * int'(s.len) <= int'(r))) begin
      n.bp  = s.lam;
      n.len = len_t'(r + 1) - s.len;
      n.gam = d;
    end else begin
      n.bp = {s.bp[FEC_T-1:0], 8'h00};
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  bm_row_t st_r[STAGES];  // state after iteration k
  logic [STAGES-1:0] vld_r;
  bm_row_t st_in;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CW; c++) begin
      st_in[c].lam = lam_t'(1);
      st_in[c].bp  = lam_t'(1);
      st_in[c].gam = 8'h01;
      st_in[c].len = '0;
      st_in[c].syn = i_syn[c];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------------------
  bm_row_t st_i[STAGES];  // input of stage k
  logic [STAGES-1:0] vld_i;

  assign st_i[0]  = st_in;
  assign vld_i[0] = i_valid;

  for (genvar k = 1; k < STAGES; k++) begin : g_link
    assign st_i[k]  = st_r[k-1];
    assign vld_i[k] = vld_r[k-1];
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    bm_row_t st_nxt;
    always_comb begin
      for (int unsigned c = 0; c < NUM_CW; c++) begin
        st_nxt[c] = bm_step(st_i[k][c], k);
      end
    end
    // Datapath stage registers, loaded with a valid flit.
    always_ff @(posedge i_clk) begin
      if (vld_i[k]) begin
        st_r[k] <= st_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else if (i_flush) begin
      vld_r <= '0;
    end else begin
      vld_r <= vld_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output: Omega = S Lambda mod x^4 and the length check
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < NUM_CW; c++) begin
      o_res[c].lam  = st_r[STAGES-1][c].lam;
      o_res[c].len  = st_r[STAGES-1][c].len;
      o_res[c].fail = (st_r[STAGES-1][c].len > len_t'(FEC_T));
      for (int unsigned j = 0; j < FEC_T; j++) begin
        o_res[c].omg[j] = '0;
        for (int unsigned i = 0; i <= j; i++) begin
          o_res[c].omg[j] = o_res[c].omg[j] ^
              gf_mul(st_r[STAGES-1][c].lam[i], st_r[STAGES-1][c].syn[j-i]);
        end
      end
    end
  end

  assign o_valid = vld_r[STAGES-1];

`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_res))
  else $error("gys_fec_bm: unknown result");
`endif

endmodule
