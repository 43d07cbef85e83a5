// gys_dbg_cnt: the event counters of gys_dbg: per-counter event select, increment, snapshot,
//              overflow and the counter-threshold compare of the trace trigger.
//
// Function: each counter selects one code of the flat event vector in two registered mux
//           levels (S1: chunk of 16 codes by code[8:4], and the count of a weighted code:
//           SLOTS_IN 0..5 or FEC_SYM 0..8; S2: one code by code[3:0], or the count), gated by
//           its enable and the global enable and freeze at S2.
//           The CNT_W-bit value is a low half updated every cycle and a high half that takes
//           the registered carry one cycle later, so no adder is longer than CNT_W/2 bits.
//           Value = {hi + carry, lo} at any cycle. The snapshot latches lo, hi and carry of all
//           counters in the same cycle; the read port adds the carry after its mux.
// Latency:  event vector register (S0) to S1 1 cycle, S2 2, low half 3, full value 4 (counted
//           from i_ev). Read port: o_rd_val in the cycle after i_rd_idx. o_thr_hit 3 cycles
//           after the counter value.
// Handshakes: none; i_clear and i_snapshot are single-cycle pulses, o_ovf pulses per counter.
module gys_dbg_cnt #(
    parameter int unsigned NUM_COUNTERS = 64,
    parameter int unsigned CNT_W = 48,
    localparam int unsigned IDX_W = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1
) (
    // Clock and reset, core domain
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Event vector (registered by gys_dbg, both domains aligned)
    input  gys_dbg_pkg::ev_vec_t                      i_ev,
    input  gys_dbg_pkg::ev_slots_t                    i_slots,
    input  gys_dbg_pkg::ev_sym_t                      i_sym,
    // Configuration
    input  logic                   [NUM_COUNTERS-1:0] i_sel_en,
    input  gys_evt_pkg::evt_code_t [NUM_COUNTERS-1:0] i_sel_code,
    input  logic                                      i_glob_en,
    input  logic                                      i_freeze,
    // Commands, single-cycle pulses
    input  logic                                      i_clear,
    input  logic                                      i_snapshot,
    // Snapshot read port
    input  logic                   [       IDX_W-1:0] i_rd_idx,
    output logic                   [            47:0] o_rd_val,
    // Overflow, one pulse per wrap of a counter
    output logic                   [NUM_COUNTERS-1:0] o_ovf,
    // Threshold compare of one counter (trace trigger)
    input  logic                   [       IDX_W-1:0] i_thr_idx,
    input  logic                   [            47:0] i_thr,
    output logic                                      o_thr_hit
);
  import gys_dbg_pkg::*;

  localparam int unsigned LO_W = CNT_W / 2;
  localparam int unsigned HI_W = CNT_W - LO_W;
  localparam int unsigned INC_W = CNT_INC_W;
  localparam int unsigned SYM_SEL = 16;  // lanes a code[3:0] names; above MAX_PHY: zero

  typedef logic [LO_W-1:0] lo_t;
  typedef logic [HI_W-1:0] hi_t;
  typedef logic [INC_W-1:0] inc_t;
  typedef logic [EV_CHUNK-1:0] chunk_t;
  typedef logic [SYM_SEL-1:0][gys_evt_pkg::FEC_SYM_W-1:0] sym_sel_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_COUNTERS >= 1) && (NUM_COUNTERS <= 64))) begin : g_bad_param
    $error("gys_dbg_cnt: NUM_COUNTERS must be 1..64");
  end
  if (!((CNT_W >= 8) && (CNT_W <= 48) && (CNT_W % 2 == 0))) begin : g_bad_width
    $error("gys_dbg_cnt: CNT_W must be even, 8..48");
  end
  // The increment holds the largest weighted count: 8 corrected symbols of one lane.
  if (!((1 << INC_W) > 8) || (INC_W > CNT_W / 2)) begin : g_bad_inc
    $error("gys_dbg_cnt: increment width does not hold a count of 8");
  end
  if (!((SYM_CODE_BASE % EV_CHUNK == 0) && (gys_evt_pkg::MAX_PHY <= SYM_SEL))) begin : g_bad_sym
    $error("gys_dbg_cnt: the FEC_SYM codes must fill one chunk from its start");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  chunk_t   [NUM_COUNTERS-1:0]      s1_chunk_r;  // S1: the selected chunk of 16 codes
  inc_t     [NUM_COUNTERS-1:0]      s1_wt_r;  // S1: the count of the selected weighted code
  logic     [NUM_COUNTERS-1:0]      s1_is_wt_r;
  logic     [NUM_COUNTERS-1:0][3:0] s1_bit_r;  // code[3:0] that selected S1
  inc_t     [NUM_COUNTERS-1:0]      s2_inc_r;  // S2: increment of the counter
  inc_t     [NUM_COUNTERS-1:0]      s2_inc_nxt;
  lo_t      [NUM_COUNTERS-1:0]      lo_r;
  lo_t      [NUM_COUNTERS-1:0]      lo_nxt;
  hi_t      [NUM_COUNTERS-1:0]      hi_r;
  hi_t      [NUM_COUNTERS-1:0]      hi_nxt;
  logic     [NUM_COUNTERS-1:0]      cy_r;  // carry of the low half, taken by the high half next
  logic     [NUM_COUNTERS-1:0]      cy_nxt;
  logic     [NUM_COUNTERS-1:0]      ovf_nxt;
  logic     [NUM_COUNTERS-1:0]      ovf_r;
  lo_t      [NUM_COUNTERS-1:0]      snap_lo_r;
  hi_t      [NUM_COUNTERS-1:0]      snap_hi_r;
  logic     [NUM_COUNTERS-1:0]      snap_cy_r;
  logic                             count_on;
  lo_t                              rd_lo_r;
  hi_t                              rd_hi_r;
  logic                             rd_cy_r;
  lo_t                              thr_lo_r;
  hi_t                              thr_hi_r;
  logic                             thr_hi_gt_r;
  logic                             thr_hi_eq_r;
  logic                             thr_lo_ge_r;
  logic                             thr_hit_r;

  chunk_t   [   EV_CHUNKS-1:0]      ev_chunks;
  sym_sel_t                         sym_sel;
  inc_t     [NUM_COUNTERS-1:0]      s1_wt_nxt;
  logic     [NUM_COUNTERS-1:0]      s1_is_wt_nxt;

  assign ev_chunks = i_ev;
  assign count_on  = i_glob_en && !i_freeze;

  always_comb begin : c_sym_sel
    sym_sel = '0;
    for (int p = 0; p < gys_evt_pkg::MAX_PHY; p++) sym_sel[p] = i_sym[p];
  end

  // ---------------------------------------------------------------------------------------
  // Select pipeline. S1 and S2 are datapath registers loaded every cycle (no reset needed:
  // the increment S2 produces is gated by the reset-held enables until valid). The weighted
  // count is an 8:1 mux of 3 bits and a 16:1 mux of 4 bits beside the 32:1 chunk mux of 16
  // bits, then one 2:1 select: shallower than the chunk mux.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_s1_wt
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (i_sel_code[c][8:4] == 5'(SYM_CODE_BASE >> 4)) begin
        s1_wt_nxt[c] = inc_t'(sym_sel[i_sel_code[c][3:0]]);
      end else begin
        s1_wt_nxt[c] = inc_t'(i_slots[i_sel_code[c][2:0]]);
      end
      s1_is_wt_nxt[c] = (i_sel_code[c][8:3] == 6'(SLOT_CODE_BASE >> 3)) ||
          (i_sel_code[c][8:4] == 5'(SYM_CODE_BASE >> 4));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      s1_chunk_r[c] <= ev_chunks[i_sel_code[c][8:4]];
      s1_wt_r[c]    <= s1_wt_nxt[c];
      s1_is_wt_r[c] <= s1_is_wt_nxt[c];
      s1_bit_r[c]   <= i_sel_code[c][3:0];
    end
  end

  always_comb begin : c_s2_inc
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      if (!(count_on && i_sel_en[c])) begin
        s2_inc_nxt[c] = '0;
      end else if (s1_is_wt_r[c]) begin
        s2_inc_nxt[c] = s1_wt_r[c];
      end else begin
        s2_inc_nxt[c] = inc_t'(s1_chunk_r[c][s1_bit_r[c]]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_inc_r <= '0;
    else s2_inc_r <= s2_inc_nxt;
  end

  // ---------------------------------------------------------------------------------------
  // Counters: low half plus increment, high half plus the carry of the cycle before. A clear
  // zeroes both halves and the pending carry in one cycle.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_count
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      {cy_nxt[c], lo_nxt[c]}  = {1'b0, lo_r[c]} + (LO_W + 1)'(s2_inc_r[c]);
      {ovf_nxt[c], hi_nxt[c]} = {1'b0, hi_r[c]} + (HI_W + 1)'(cy_r[c]);
      if (i_clear) begin
        lo_nxt[c]  = '0;
        hi_nxt[c]  = '0;
        cy_nxt[c]  = 1'b0;
        ovf_nxt[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lo_r  <= '0;
      hi_r  <= '0;
      cy_r  <= '0;
      ovf_r <= '0;
    end else begin
      lo_r  <= lo_nxt;
      hi_r  <= hi_nxt;
      cy_r  <= cy_nxt;
      ovf_r <= ovf_nxt;
    end
  end

  assign o_ovf = ovf_r;

  // ---------------------------------------------------------------------------------------
  // Snapshot: every counter's lo, hi and carry of the same cycle, so the set is consistent
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_lo_r <= '0;
      snap_hi_r <= '0;
      snap_cy_r <= '0;
    end else if (i_snapshot) begin
      snap_lo_r <= lo_r;
      snap_hi_r <= hi_r;
      snap_cy_r <= cy_r;
    end
  end

  // Read port: registered mux, then the carry added into the high half after it.
  always_ff @(posedge i_clk) begin
    rd_lo_r <= snap_lo_r[i_rd_idx];
    rd_hi_r <= snap_hi_r[i_rd_idx];
    rd_cy_r <= snap_cy_r[i_rd_idx];
  end

  always_comb begin : c_rd_val
    o_rd_val = '0;
    o_rd_val[CNT_W-1:0] = {rd_hi_r + hi_t'(rd_cy_r), rd_lo_r};
  end

  // ---------------------------------------------------------------------------------------
  // Threshold compare: mux of one counter, compare of the halves, combine. {hi, lo} without
  // the pending carry is at most one carry low for one cycle: the hit comes a cycle late,
  // never early.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    thr_lo_r    <= lo_r[i_thr_idx];
    thr_hi_r    <= hi_r[i_thr_idx];
    thr_hi_gt_r <= 48'(thr_hi_r) > 48'(i_thr[47:LO_W]);
    thr_hi_eq_r <= 48'(thr_hi_r) == 48'(i_thr[47:LO_W]);
    thr_lo_ge_r <= thr_lo_r >= i_thr[LO_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) thr_hit_r <= 1'b0;
    else thr_hit_r <= thr_hi_gt_r || (thr_hi_eq_r && thr_lo_ge_r);
  end

  assign o_thr_hit = thr_hit_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The high half moves by at most one per cycle, and only with a carry or a clear.
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_chk
    a_hi_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
        i_clear
    ) && !$past(
        cy_r[c]
    ) |-> $stable(
        hi_r[c]
    ))
    else $error("gys_dbg_cnt: high half moved without a carry");
  end
`endif

endmodule
