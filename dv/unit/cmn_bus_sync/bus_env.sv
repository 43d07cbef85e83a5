// bus_env: one gys_bus_sync with its resets, source driver and checks.
//
// The block reset reaches each side through its own random extra delay and a gys_rst_sync.
// The source offers random words at a random rate, or in snapshot mode a counter that changes
// every cycle with i_src_valid always high. Checked: every strobe carries the oldest word sent,
// in order, with the expected latency; o_dst_data holds between strobes; o_src_ready drops the
// cycle after a transfer and returns only after delivery; in snapshot mode each delivered value
// is newer than the previous one; after a destination reset o_dst_data is zero (the reset
// value) until the first strobe. Strobes between a block reset assertion and the moment both
// sides are in reset are ignored (documented entry hazard).
module bus_env #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned STAGES = 2,
    parameter string NAME = "bus"
) (
    input logic i_src_clk,
    input logic i_dst_clk,
    input logic i_blk_rst_n,
    input int unsigned i_src_half,  // ps
    input int unsigned i_dst_half,  // ps
    input bit i_run,  // source may offer words
    input bit i_snapshot,  // offer every cycle, data a running counter
    input int unsigned i_rate  // offer probability when not in snapshot mode, percent
);

  localparam int unsigned RST_STAGES = 2;  // stages of the reset synchronizers

  // ---------------------------------------------------------------------------------------
  // Skewed resets
  // ---------------------------------------------------------------------------------------
  logic blk_src_n;
  logic blk_dst_n;
  logic src_sync_n;  // gys_rst_sync output
  logic src_rst_n;  // reset of the unit
  logic dst_sync_n;  // gys_rst_sync output
  logic dst_rst_n;  // reset of the unit
  int unsigned slow_half;

  assign slow_half = (i_src_half > i_dst_half) ? i_src_half : i_dst_half;

  initial begin
    blk_src_n = 1'b0;
    blk_dst_n = 1'b0;
  end

  always @(posedge i_blk_rst_n or negedge i_blk_rst_n) begin
    fork
      begin
        automatic logic v = i_blk_rst_n;
        #(2 * slow_half * $urandom_range(6, 0) + 1);
        blk_src_n = v;
      end
      begin
        automatic logic v = i_blk_rst_n;
        #(2 * slow_half * $urandom_range(6, 0) + 1);
        blk_dst_n = v;
      end
    join_none
  end

  gys_rst_sync #(
      .STAGES(RST_STAGES)
  ) u_src_rst (
      .i_clk  (i_src_clk),
      .i_rst_n(blk_src_n),
      .o_rst_n(src_sync_n)
  );

  gys_rst_sync #(
      .STAGES(RST_STAGES)
  ) u_dst_rst (
      .i_clk  (i_dst_clk),
      .i_rst_n(blk_dst_n),
      .o_rst_n(dst_sync_n)
  );

  // Power-on term: the synchronizer chains power up with random contents, so their outputs are
  // undefined until the low block reset has passed through; the unit is held in reset until then
  // (a reset controller does the same at power-up).
  bit por_n;

  initial begin
    por_n = 1'b0;
    repeat (RST_STAGES + 1) @(posedge i_src_clk);
    repeat (RST_STAGES + 1) @(posedge i_dst_clk);
    por_n = 1'b1;
  end

  assign src_rst_n = src_sync_n && por_n;
  assign dst_rst_n = dst_sync_n && por_n;

  // ---------------------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------------------
  logic             src_valid;
  logic             src_ready;
  logic [WIDTH-1:0] src_data;
  logic             dst_valid;
  logic [WIDTH-1:0] dst_data;

  gys_bus_sync #(
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) u_dut (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(src_rst_n),
      .i_src_valid(src_valid),
      .o_src_ready(src_ready),
      .i_src_data (src_data),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(dst_rst_n),
      .o_dst_valid(dst_valid),
      .o_dst_data (dst_data)
  );

  // ---------------------------------------------------------------------------------------
  // Reset window: from a block reset assertion until both sides are in reset, ended at the
  // first destination edge at which both resets are sampled low (the destination registers
  // are then being reset, and an output set at the edge the reset arrived is inside the window)
  // ---------------------------------------------------------------------------------------
  bus_scoreboard sb;
  bit window;
  bit cleared;

  initial begin
    sb = new(NAME);
    window = 1'b1;
    cleared = 1'b0;
  end

  always @(negedge i_blk_rst_n) begin
    window  = 1'b1;
    cleared = 1'b0;
  end

  // ---------------------------------------------------------------------------------------
  // Source driver and ready checks
  // ---------------------------------------------------------------------------------------
  logic [WIDTH-1:0] counter;
  bit xfer_prev;
  bit ready_prev;
  bit in_trip;  // ready is low because of a transfer
  bit src_up;  // the previous source edge sampled the source reset released
  int unsigned src_cycles;
  int unsigned trip_len;
  int unsigned trip_min;
  int unsigned trip_max;
  int unsigned n_snap;

  initial begin
    src_valid = 1'b0;
    counter = '0;
    xfer_prev = 1'b0;
    ready_prev = 1'b0;
    in_trip = 1'b0;
    src_up = 1'b0;
    src_cycles = 0;
    trip_len = 0;
    trip_min = '1;
    trip_max = 0;
    n_snap = 0;
  end

  always @(posedge i_src_clk) begin
    bit xfer;
    xfer = src_rst_n && src_valid && src_ready;
    src_cycles++;
    // Ready is low from the cycle after the reset is sampled low to the first cycle after release.
    if ((src_cycles > 1) && !src_up && src_ready) $fatal(1, "%s: ready high in reset", NAME);
    src_up = src_rst_n;
    if (src_rst_n && !window) begin
      if (xfer_prev && src_ready) $fatal(1, "%s: ready not dropped after a transfer", NAME);
      if (!ready_prev && src_ready && xfer_prev == 1'b0 && sb.in_flight() != 0) begin
        $fatal(1, "%s: ready back before delivery", NAME);
      end
      if (!ready_prev && src_ready && in_trip) begin
        if (trip_len < trip_min) trip_min = trip_len;
        if (trip_len > trip_max) trip_max = trip_len;
      end
    end
    if (xfer && !window) sb.send(64'(src_data), $time, dst_rst_n);
    if (xfer && !window) in_trip = 1'b1;
    else if (src_ready || !src_rst_n || window) in_trip = 1'b0;
    trip_len   = (src_rst_n && !src_ready) ? trip_len + 1 : 0;
    xfer_prev  = xfer && !window;
    ready_prev = src_rst_n && src_ready;
    counter    = counter + 1'b1;
    if (i_snapshot) begin
      src_valid <= src_rst_n && i_run && !window;
      src_data  <= counter;
    end else if (!src_valid || xfer) begin
      src_valid <= src_rst_n && i_run && !window && ($urandom_range(99, 0) < i_rate);
      src_data  <= WIDTH'({$urandom(), $urandom()});
    end
  end

  // ---------------------------------------------------------------------------------------
  // Destination checks
  // ---------------------------------------------------------------------------------------
  logic [WIDTH-1:0] last_data;
  bit have_last;
  bit last_snap;  // the previous strobe was in snapshot mode

  initial begin
    have_last = 1'b0;
    last_snap = 1'b0;
  end

  always @(posedge i_dst_clk) begin
    sb.dst_edge($time);
    if (window && !cleared && !src_rst_n && !dst_rst_n) begin
      sb.clear();
      cleared = 1'b1;
      window  = 1'b0;
    end
    if (dst_rst_n && !window && have_last && !dst_valid && (dst_data !== last_data)) begin
      $fatal(1, "%s: destination data changed between strobes", NAME);
    end
    if (window || !dst_rst_n) have_last = 1'b0;
  end

  // After a destination reset the data is the reset value (zero) until the first strobe: no
  // word of before the reset is shown (a snapshot user reads o_dst_data in every cycle).
  // Sampled at the falling edge, where the registers of the last rising edge have settled; the
  // reset input is a register of the rising edge too.
  bit dst_rst_at_edge;  // the destination reset as sampled at the last rising edge
  bit after_rst;  // reset applied, no strobe since
  int unsigned n_rst_checked;

  initial begin
    dst_rst_at_edge = 1'b1;
    after_rst = 1'b0;
    n_rst_checked = 0;
  end

  always @(posedge i_dst_clk) dst_rst_at_edge <= dst_rst_n;

  always @(negedge i_dst_clk) begin
    if (!dst_rst_at_edge) begin
      after_rst = 1'b1;
    end else if (dst_valid === 1'b1) begin
      after_rst = 1'b0;
    end
    if (after_rst && por_n) begin
      n_rst_checked++;
      if (dst_data !== '0) begin
        $fatal(1, "%s: destination data 0x%0h after the destination reset, before a strobe", NAME,
               dst_data);
      end
    end
  end

  // The strobe register rises after this edge's testbench process has counted the edge.
  always @(posedge dst_valid) begin
    if (!window) begin
      // Counter values, compared modulo 2^WIDTH: a round trip is far shorter than half a wrap.
      if (i_snapshot && have_last && last_snap) begin
        logic [WIDTH-1:0] step;
        step = dst_data - last_data;
        if ((step == '0) || step[WIDTH-1]) begin
          $fatal(1, "%s: snapshot value not newer than the previous one", NAME);
        end
      end
      if (i_snapshot) n_snap++;
      sb.recv(64'(dst_data), STAGES + 1, STAGES + 1);
      last_data = dst_data;
      last_snap = i_snapshot;
      have_last = 1'b1;
    end
  end

  function automatic void final_check(int unsigned min_words);
    $display("MEASURED tb_cmn_bus_sync %s_words %0d", NAME, sb.n_total);
    $display("MEASURED tb_cmn_bus_sync %s_snapshot_words %0d", NAME, n_snap);
    $display("MEASURED tb_cmn_bus_sync %s_latency_dst_cycles %0d", NAME, sb.lat_max);
    $display("MEASURED tb_cmn_bus_sync %s_ready_low_min_src_cycles %0d", NAME, trip_min);
    $display("MEASURED tb_cmn_bus_sync %s_ready_low_max_src_cycles %0d", NAME, trip_max);
    $display("MEASURED tb_cmn_bus_sync %s_reset_value_cycles %0d", NAME, n_rst_checked);
    if (sb.n_sent != sb.n_recv) begin
      $fatal(1, "%s: %0d sent, %0d received", NAME, sb.n_sent, sb.n_recv);
    end
    if (sb.n_total < min_words) $fatal(1, "%s: too few words", NAME);
    if (n_snap < min_words / 4) $fatal(1, "%s: too few snapshot words", NAME);
    if (sb.lat_min != STAGES + 1) $fatal(1, "%s: latency not measured", NAME);
    if (n_rst_checked == 0) $fatal(1, "%s: reset value never checked", NAME);
  endfunction

endmodule
