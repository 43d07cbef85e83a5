// c2c_hist_check: the debug unit's ACK round-trip histogram of one end against the round trips
// the bench measured itself (c2c_rtt_watch). The bin rule is the register map's (DBG block,
// HIST_CFG and HIST_THRESH) and the debug unit page's: uniform mode (rtt - base) >> log2 width,
// clamped to 0..15, a sample below the base in bin 0; threshold mode the first bin i (0..14)
// with rtt < thresh[i], else bin 15. Every register is compared exactly: the sample count,
// each bin, the minimum, the maximum, the last sample and the 48-bit sum.
class c2c_hist_check;
  localparam int unsigned NUM_BINS = 16;
  localparam logic [15:0] R_HIST_CFG = 16'h1400;
  localparam logic [15:0] R_HIST_COUNT = 16'h1404;
  localparam logic [15:0] R_HIST_MIN = 16'h1408;
  localparam logic [15:0] R_HIST_MAX = 16'h140C;
  localparam logic [15:0] R_HIST_LAST = 16'h1410;
  localparam logic [15:0] R_HIST_SUM_LO = 16'h1414;
  localparam logic [15:0] R_HIST_SUM_HI = 16'h1418;
  localparam logic [15:0] R_HIST_BIN = 16'h1440;
  localparam logic [15:0] R_HIST_THRESH = 16'h1480;

  logic [15:0] base;
  int unsigned log2w;
  bit use_thresh;
  logic [15:0] thresh[NUM_BINS-1];

  function new();
    base = 0;
    log2w = 2;
    use_thresh = 0;
    foreach (thresh[i]) thresh[i] = 16'(16 * (i + 1));
  endfunction

  function int unsigned bin_of(logic [15:0] rtt);
    if (use_thresh) begin
      foreach (thresh[i]) if (rtt < thresh[i]) return i;
      return NUM_BINS - 1;
    end
    if (rtt < base) return 0;
    begin
      int unsigned b;
      b = int'(rtt - base) >> log2w;
      return (b > NUM_BINS - 1) ? NUM_BINS - 1 : b;
    end
  endfunction

  // HIST_CFG and, in threshold mode, the thresholds, then a HIST_CLEAR.
  task automatic setup(c2c_reg_agent ag);
    if (use_thresh) begin
      foreach (thresh[i]) ag.check_wr(16'(R_HIST_THRESH + 4 * i), 32'(thresh[i]));
    end
    ag.check_wr(R_HIST_CFG, {7'd0, use_thresh, 4'd0, 4'(log2w), base});
    ag.check_wr(16'h1004, 32'd1 << gys_reg_pkg::DC_HIST_CLEAR);
  endtask

  task automatic rd32(c2c_reg_agent ag, logic [15:0] a, output logic [31:0] v);
    logic err;
    ag.rd(a, v, err);
    if (err) $fatal(1, "%s: read of 0x%04h gave PSLVERR", ag.name, a);
  endtask

  // Returns the number of bins that hold samples.
  task automatic check(c2c_reg_agent ag, logic [15:0] samples[$], string name,
                       output int unsigned bins_used);
    longint unsigned want_bin[NUM_BINS];
    longint unsigned want_sum;
    logic [15:0] want_min;
    logic [15:0] want_max;
    logic [15:0] want_last;
    logic [31:0] v;
    logic [31:0] hi;
    string line;
    foreach (want_bin[i]) want_bin[i] = 0;
    want_sum  = 0;
    want_min  = 16'hFFFF;
    want_max  = 16'h0000;
    want_last = 16'h0000;
    foreach (samples[i]) begin
      want_bin[bin_of(samples[i])]++;
      want_sum += samples[i];
      if (samples[i] < want_min) want_min = samples[i];
      if (samples[i] > want_max) want_max = samples[i];
      want_last = samples[i];
    end
    rd32(ag, R_HIST_COUNT, v);
    if (v != 32'(samples.size())) begin
      $fatal(1, "%s: %s HIST_COUNT %0d, the bench measured %0d ACK round trips", name, ag.name, v,
             samples.size());
    end
    bins_used = 0;
    line = "";
    for (int i = 0; i < NUM_BINS; i++) begin
      rd32(ag, 16'(R_HIST_BIN + 4 * i), v);
      line = {line, $sformatf(" %0d", v)};
      if (v != 32'(want_bin[i])) begin
        $fatal(1, "%s: %s HIST_BIN[%0d] %0d, the bench's round trips give %0d (cfg %s)", name,
               ag.name, i, v, want_bin[i], sprint());
      end
      if (v != 0) bins_used++;
    end
    rd32(ag, R_HIST_MIN, v);
    if (v[15:0] != want_min) $fatal(1, "%s: %s HIST_MIN %0d, want %0d", name, ag.name, v, want_min);
    rd32(ag, R_HIST_MAX, v);
    if (v[15:0] != want_max) $fatal(1, "%s: %s HIST_MAX %0d, want %0d", name, ag.name, v, want_max);
    rd32(ag, R_HIST_LAST, v);
    if (v[15:0] != want_last) begin
      $fatal(1, "%s: %s HIST_LAST %0d, want %0d", name, ag.name, v, want_last);
    end
    rd32(ag, R_HIST_SUM_LO, v);
    rd32(ag, R_HIST_SUM_HI, hi);
    if ({hi[15:0], v} != 48'(want_sum)) begin
      $fatal(1, "%s: %s HIST_SUM %0d, want %0d", name, ag.name, {hi[15:0], v}, want_sum);
    end
    $display("MEASURED %s %s hist %s: %0d samples, min %0d max %0d, bins%s", name, ag.name,
             sprint(), samples.size(), want_min, want_max, line);
  endtask

  function string sprint();
    if (!use_thresh) return $sformatf("uniform base %0d width %0d", base, 1 << log2w);
    return $sformatf("thresholds %0d..%0d", thresh[0], thresh[NUM_BINS-2]);
  endfunction
endclass
