// gys_dbg_hist: the 16-bin histogram of ACK round-trip samples of gys_dbg.
//
// Function: each sample gets a bin and updates the statistics. Uniform mode: bin =
//           (rtt - base) >> log2w clamped to 0..15 (below base is bin 0). Threshold mode: the
//           first bin i (0..14) with rtt < thresh[i], else bin 15. Bins and the sample count
//           saturate at 2^32-1; min, max, last; the 48-bit sum adds in two 24-bit halves with
//           a registered carry. i_clear restores the reset values.
// Latency:  H1 registers the compares, H2 the bin, H3 updates the statistics: a sample is
//           visible in the outputs 3 cycles after i_valid, the sum 4.
// Handshakes: none; at most one sample per cycle (no back-pressure, none lost).
module gys_dbg_hist (
    // Clock and reset, core domain
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Samples
    input  logic              i_valid,
    input  logic [15:0]       i_rtt,
    // Configuration
    input  logic [15:0]       i_base,
    input  logic [ 3:0]       i_log2w,
    input  logic              i_thr_mode,
    input  logic [14:0][15:0] i_thresh,
    // Command
    input  logic              i_clear,
    // Statistics
    output logic [15:0][31:0] o_bins,
    output logic [31:0]       o_count,
    output logic [15:0]       o_min,
    output logic [15:0]       o_max,
    output logic [15:0]       o_last,
    output logic [47:0]       o_sum
);
  localparam int unsigned NUM_BINS = 16;
  localparam int unsigned HALF_W = 24;

  typedef logic [3:0] bin_t;
  typedef logic [31:0] sat_t;
  typedef logic [HALF_W-1:0] half_t;

  localparam sat_t SAT_MAX = '1;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                 h1_valid_r;
  logic  [        15:0] h1_rtt_r;
  logic  [        14:0] h1_lt_r;  // rtt < thresh[i]
  logic  [        16:0] h1_diff_r;  // rtt - base, sign in bit 16
  logic                 h2_valid_r;
  logic  [        15:0] h2_rtt_r;
  bin_t                 h2_bin_r;
  bin_t                 h2_bin_nxt;
  logic  [        15:0] h2_quot;

  sat_t  [NUM_BINS-1:0] bins_r;
  sat_t  [NUM_BINS-1:0] bins_nxt;
  sat_t                 count_r;
  sat_t                 count_nxt;
  logic  [        15:0] min_r;
  logic  [        15:0] min_nxt;
  logic  [        15:0] max_r;
  logic  [        15:0] max_nxt;
  logic  [        15:0] last_r;
  logic  [        15:0] last_nxt;
  half_t                sum_lo_r;
  half_t                sum_lo_nxt;
  half_t                sum_hi_r;
  half_t                sum_hi_nxt;
  logic                 sum_cy_r;
  logic                 sum_cy_nxt;
  logic  [        47:0] sum_rd_r;

  // ---------------------------------------------------------------------------------------
  // H1: compares of the sample
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) h1_valid_r <= 1'b0;
    else h1_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      h1_rtt_r  <= i_rtt;
      h1_diff_r <= {1'b0, i_rtt} - {1'b0, i_base};
      for (int i = 0; i < 15; i++) h1_lt_r[i] <= (i_rtt < i_thresh[i]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // H2: bin
  // ---------------------------------------------------------------------------------------
  assign h2_quot = h1_diff_r[15:0] >> i_log2w;

  always_comb begin : c_bin
    h2_bin_nxt = bin_t'(NUM_BINS - 1);
    if (i_thr_mode) begin
      for (int i = 14; i >= 0; i--) begin
        if (h1_lt_r[i]) h2_bin_nxt = bin_t'(i);
      end
    end else if (h1_diff_r[16]) begin
      h2_bin_nxt = '0;
    end else if (h2_quot < 16'(NUM_BINS)) begin
      h2_bin_nxt = h2_quot[3:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) h2_valid_r <= 1'b0;
    else h2_valid_r <= h1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (h1_valid_r) begin
      h2_rtt_r <= h1_rtt_r;
      h2_bin_r <= h2_bin_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // H3: statistics
  // ---------------------------------------------------------------------------------------
  function automatic sat_t sat_inc(sat_t v);
    return (v == SAT_MAX) ? v : v + sat_t'(1);
  endfunction

  always_comb begin : c_bins
    bins_nxt  = bins_r;
    count_nxt = count_r;
    if (i_clear) begin
      bins_nxt  = '0;
      count_nxt = '0;
    end else if (h2_valid_r) begin
      // One incrementer per bin, selected by the bin index: no read mux before the add.
      for (int i = 0; i < NUM_BINS; i++) begin
        if (h2_bin_r == bin_t'(i)) bins_nxt[i] = sat_inc(bins_r[i]);
      end
      count_nxt = sat_inc(count_r);
    end
  end

  always_comb begin : c_minmax
    min_nxt  = min_r;
    max_nxt  = max_r;
    last_nxt = last_r;
    if (i_clear) begin
      min_nxt  = '1;
      max_nxt  = '0;
      last_nxt = '0;
    end else if (h2_valid_r) begin
      if (h2_rtt_r < min_r) min_nxt = h2_rtt_r;
      if (h2_rtt_r > max_r) max_nxt = h2_rtt_r;
      last_nxt = h2_rtt_r;
    end
  end

  always_comb begin : c_sum
    sum_hi_nxt = sum_hi_r + half_t'(sum_cy_r);
    {sum_cy_nxt, sum_lo_nxt} = {1'b0, sum_lo_r} + (HALF_W + 1)'(h2_valid_r ? h2_rtt_r : 16'd0);
    if (i_clear) begin
      sum_hi_nxt = '0;
      sum_lo_nxt = '0;
      sum_cy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bins_r   <= '0;
      count_r  <= '0;
      min_r    <= '1;
      max_r    <= '0;
      last_r   <= '0;
      sum_lo_r <= '0;
      sum_hi_r <= '0;
      sum_cy_r <= 1'b0;
      sum_rd_r <= '0;
    end else begin
      bins_r   <= bins_nxt;
      count_r  <= count_nxt;
      min_r    <= min_nxt;
      max_r    <= max_nxt;
      last_r   <= last_nxt;
      sum_lo_r <= sum_lo_nxt;
      sum_hi_r <= sum_hi_nxt;
      sum_cy_r <= sum_cy_nxt;
      sum_rd_r <= {sum_hi_r + half_t'(sum_cy_r), sum_lo_r};
    end
  end

  assign o_bins  = bins_r;
  assign o_count = count_r;
  assign o_min   = min_r;
  assign o_max   = max_r;
  assign o_last  = last_r;
  assign o_sum   = sum_rd_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The sample count is the sum of the bins while neither saturates.
  a_count_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r != SAT_MAX) |-> (64'(count_r) == (64'(bins_r[0]) + 64'(bins_r[1]) +
      64'(bins_r[2]) + 64'(bins_r[3]) + 64'(bins_r[4]) + 64'(bins_r[5]) + 64'(bins_r[6]) +
      64'(bins_r[7]) + 64'(bins_r[8]) + 64'(bins_r[9]) + 64'(bins_r[10]) + 64'(bins_r[11]) +
      64'(bins_r[12]) + 64'(bins_r[13]) + 64'(bins_r[14]) + 64'(bins_r[15]))))
  else $error("gys_dbg_hist: sample count differs from the sum of the bins");

  // The minimum never exceeds the maximum once a sample has been taken.
  a_min_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) |-> (min_r <= max_r))
  else $error("gys_dbg_hist: minimum above maximum");
`endif

endmodule
