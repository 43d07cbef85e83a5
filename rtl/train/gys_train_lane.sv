// gys_train_lane: receive-side training tracker of one physical lane.
//
// Function: qualifies the TS blocks decoded on one physical lane (pattern, type, configuration
//           identity, far-end physical lane number), declares the lane ready after READY_CNT
//           good TS in a row while block lock holds, keeps the far-end physical lane number and
//           good-lane set from the last good TS, counts identical TS2 in a row (logical lane and
//           width) and keeps the far end's AM interval field of the last good TS2 and the
//           FEC offer of the last good TS (with o_ts_pulse per TS; TS1F and TS2F count as TS1
//           and TS2 that offer FEC) and the lane-state generation of the last TS of either
//           polarity (o_ts1_any_pulse per TS1 of either polarity), detects receive polarity from
//           inverted TS and flips o_rx_invert after INV_CNT inverted TS in a row, then ignores
//           TS for POL_HOLD cycles while the PCS applies the change.
//           i_clear restarts every count (not the polarity).
// Latency:  one cycle from a TS block to every status output (registered); o_ready also
//           falls in the cycle i_rx_locked falls.
// Handshakes: none; i_ts_valid is a single-cycle strobe per decoded TS block.
module gys_train_lane #(
    parameter int unsigned NUM_LANES = 8,
    parameter logic [7:0] CFG_ID = 8'h77
) (
    // Clock and reset
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Control from the link state machine
    input  logic                                      i_clear,
    input  logic                                      i_pol_en,
    // PCS and gys_mlane status of this lane
    input  logic                                      i_rx_locked,
    input  logic                                      i_ts_valid,
    input  gys_pkg::ts_blk_t                          i_ts,
    input  logic                                      i_ts_inv,
    // Lane status
    output logic                                      o_ready,
    output logic             [gys_pkg::LANE_ID_W-1:0] o_far_phy,
    output logic             [  gys_pkg::MAX_PHY-1:0] o_far_rx_good,
    output logic                                      o_ts1_pulse,
    output logic                                      o_ts_pulse,       // a good TS, either type
    output logic                                      o_ts1_any_pulse,  // a TS1, either polarity
    output gys_pkg::lsg_t                             o_ts_lsg,         // its lane-state generation
    output logic                                      o_ts_fec,         // its FEC offer
    output logic                                      o_silent,
    output logic                                      o_ts2_seen,
    output logic                                      o_ts2_join,
    output logic                                      o_ts2_ok,
    output logic             [gys_pkg::LANE_ID_W-1:0] o_ts2_log,
    output gys_pkg::width_e                           o_ts2_width,
    output logic             [  gys_pkg::TS_AM_W-1:0] o_ts2_am_int,
    output logic                                      o_rx_invert
);

  import gys_pkg::*;

  // Good TS in a row before the lane counts as ready.
  localparam int unsigned READY_CNT = 4;
  // Identical TS2 in a row that end the join hold early (the far end has settled).
  localparam int unsigned TS2_JOIN_CNT = 4;
  // Identical TS2 in a row that make the lane's numbering consistent (protocol page).
  localparam int unsigned TS2_RX_CNT = 16;
  // Inverted TS in a row before the receive polarity flips.
  localparam int unsigned INV_CNT = 4;
  // Cycles TS are ignored after a polarity flip: covers the PCS and gys_mlane pipelines.
  localparam int unsigned POL_HOLD = 64;

  // Cycles of block lock without any TS that mark the lane as not trained by the far end.
  localparam int unsigned SILENT_CYCLES = 128;

  localparam int unsigned RDY_W = $clog2(READY_CNT + 1);
  localparam int unsigned SIL_W = $clog2(SILENT_CYCLES + 1);
  localparam int unsigned TS2_W = $clog2(TS2_RX_CNT + 1);
  localparam int unsigned INV_W = $clog2(INV_CNT + 1);
  localparam int unsigned POLH_W = $clog2(POL_HOLD + 1);

  generate
    if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES) && gys_cfg_pkg::is_pow2(
            NUM_LANES
        ))) begin : g_bad_param
      $error("gys_train_lane: NUM_LANES must be a power of two in 2..MAX_LANES");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Qualification of the received block
  // ---------------------------------------------------------------------------------------
  logic ts_form_ok;
  logic ts_good;
  logic ts_bad;
  logic ts_inv;
  logic ts1_good;
  logic ts2_good;
  logic ts_any;  // a well-formed TS of either polarity
  logic ts1_any;
  logic pol_busy;

  always_comb begin
    ts_form_ok = (i_ts.pattern == TS_PATTERN) && (i_ts.cfg_id == CFG_ID) &&
        (is_ts1(i_ts.btype) || is_ts2(i_ts.btype)) && (32'(i_ts.phy_lane) <= NUM_LANES);
    ts_good = i_ts_valid && !i_ts_inv && ts_form_ok && !pol_busy;
    ts_bad = i_ts_valid && !pol_busy && (i_ts_inv || !ts_form_ok);
    ts_inv = i_ts_valid && i_ts_inv && !pol_busy;
    ts1_good = ts_good && is_ts1(i_ts.btype);
    ts2_good = ts_good && is_ts2(i_ts.btype);
    ts_any = i_ts_valid && ts_form_ok && !pol_busy;
    ts1_any = ts_any && is_ts1(i_ts.btype);
  end

  // ---------------------------------------------------------------------------------------
  // Readiness: READY_CNT good TS in a row from the same far-end physical lane, under lock
  // ---------------------------------------------------------------------------------------
  logic [RDY_W-1:0] rdy_cnt_r;
  logic [RDY_W-1:0] rdy_cnt_nxt;
  logic [LANE_ID_W-1:0] far_phy_r;
  logic [LANE_ID_W-1:0] far_phy_nxt;
  logic [MAX_PHY-1:0] far_good_r;
  logic [MAX_PHY-1:0] far_good_nxt;

  always_comb begin
    rdy_cnt_nxt  = rdy_cnt_r;
    far_phy_nxt  = far_phy_r;
    far_good_nxt = far_good_r;
    if (i_clear || !i_rx_locked) begin
      rdy_cnt_nxt = '0;
    end else if (ts_bad) begin
      rdy_cnt_nxt = '0;
    end else if (ts_good) begin
      far_good_nxt = i_ts.rx_good;
      far_phy_nxt  = i_ts.phy_lane;
      if (i_ts.phy_lane != far_phy_r) begin
        rdy_cnt_nxt = RDY_W'(1);
      end else if (rdy_cnt_r != RDY_W'(READY_CNT)) begin
        rdy_cnt_nxt = rdy_cnt_r + RDY_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // TS2 numbering: identical (logical lane, width) in a row
  // ---------------------------------------------------------------------------------------
  logic [TS2_W-1:0] ts2_cnt_r;
  logic [TS2_W-1:0] ts2_cnt_nxt;
  logic [LANE_ID_W-1:0] ts2_log_r;
  logic [LANE_ID_W-1:0] ts2_log_nxt;
  width_e ts2_width_r;
  width_e ts2_width_nxt;
  logic [TS_AM_W-1:0] ts2_am_int_r;  // AM interval field of the last good TS2
  logic ts2_seen_r;
  logic ts2_seen_nxt;

  always_comb begin
    ts2_cnt_nxt   = ts2_cnt_r;
    ts2_log_nxt   = ts2_log_r;
    ts2_width_nxt = ts2_width_r;
    ts2_seen_nxt  = ts2_seen_r;
    if (i_clear) begin
      ts2_cnt_nxt  = '0;
      ts2_seen_nxt = 1'b0;
    end else if (!i_rx_locked || ts_bad || ts1_good) begin
      ts2_cnt_nxt = '0;
    end else if (ts2_good) begin
      ts2_seen_nxt  = 1'b1;
      ts2_log_nxt   = i_ts.log_lane;
      ts2_width_nxt = i_ts.width;
      if ((i_ts.log_lane != ts2_log_r) || (i_ts.width != ts2_width_r)) begin
        ts2_cnt_nxt = TS2_W'(1);
      end else if (ts2_cnt_r != TS2_W'(TS2_RX_CNT)) begin
        ts2_cnt_nxt = ts2_cnt_r + TS2_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Receive polarity: INV_CNT inverted TS in a row flip the inversion, then a hold-off
  // ---------------------------------------------------------------------------------------
  logic [INV_W-1:0] inv_cnt_r;
  logic [INV_W-1:0] inv_cnt_nxt;
  logic [POLH_W-1:0] polh_cnt_r;
  logic [POLH_W-1:0] polh_cnt_nxt;
  logic rx_invert_r;
  logic rx_invert_nxt;

  assign pol_busy = (polh_cnt_r != '0);

  always_comb begin
    inv_cnt_nxt   = inv_cnt_r;
    polh_cnt_nxt  = polh_cnt_r;
    rx_invert_nxt = rx_invert_r;
    if (pol_busy) begin
      polh_cnt_nxt = polh_cnt_r - POLH_W'(1);
    end
    if (i_clear || !i_pol_en || !i_rx_locked) begin
      inv_cnt_nxt = '0;
    end else if (ts_inv) begin
      if (inv_cnt_r == INV_W'(INV_CNT - 1)) begin
        inv_cnt_nxt   = '0;
        rx_invert_nxt = !rx_invert_r;
        polh_cnt_nxt  = POLH_W'(POL_HOLD);
      end else begin
        inv_cnt_nxt = inv_cnt_r + INV_W'(1);
      end
    end else if (ts_good) begin
      inv_cnt_nxt = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Silent lane: block lock held for SILENT_CYCLES without any TS (also inverted or
  // malformed): the far end does not train this lane (it sends LIDLE on its failed lanes)
  // ---------------------------------------------------------------------------------------
  logic [SIL_W-1:0] sil_cnt_r;
  logic [SIL_W-1:0] sil_cnt_nxt;

  always_comb begin
    sil_cnt_nxt = sil_cnt_r;
    if (i_clear || !i_rx_locked || i_ts_valid) begin
      sil_cnt_nxt = '0;
    end else if (sil_cnt_r != SIL_W'(SILENT_CYCLES)) begin
      sil_cnt_nxt = sil_cnt_r + SIL_W'(1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  logic ts1_pulse_r;
  logic ts_pulse_r;
  logic ts1_any_r;
  lsg_t ts_lsg_r;
  logic ts_fec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdy_cnt_r   <= '0;
      ts2_cnt_r   <= '0;
      ts2_seen_r  <= 1'b0;
      sil_cnt_r   <= '0;
      inv_cnt_r   <= '0;
      polh_cnt_r  <= '0;
      rx_invert_r <= 1'b0;
      ts1_pulse_r <= 1'b0;
      ts_pulse_r  <= 1'b0;
      ts1_any_r   <= 1'b0;
      ts_lsg_r    <= '0;
      ts_fec_r    <= 1'b0;
      far_phy_r   <= LANE_UNUSED;
      ts2_log_r   <= LANE_UNUSED;
    end else begin
      rdy_cnt_r   <= rdy_cnt_nxt;
      ts2_cnt_r   <= ts2_cnt_nxt;
      ts2_seen_r  <= ts2_seen_nxt;
      sil_cnt_r   <= sil_cnt_nxt;
      inv_cnt_r   <= inv_cnt_nxt;
      polh_cnt_r  <= polh_cnt_nxt;
      rx_invert_r <= rx_invert_nxt;
      ts1_pulse_r <= ts1_good && !i_clear;
      ts_pulse_r  <= ts_good;
      ts1_any_r   <= ts1_any && !i_clear;
      if (ts_any) begin
        ts_lsg_r <= i_ts.lsg;
      end
      if (ts_good) begin
        ts_fec_r <= ts_fec_offer(i_ts.btype);
      end
      far_phy_r <= far_phy_nxt;
      ts2_log_r <= ts2_log_nxt;
    end
  end

  // Field copies: only read when the counts above qualify them.
  always_ff @(posedge i_clk) begin
    if (ts_good) begin
      far_good_r <= far_good_nxt;
    end
    if (ts2_good) begin
      ts2_width_r  <= ts2_width_nxt;
      ts2_am_int_r <= i_ts.am_int;
    end
  end

  assign o_ready = i_rx_locked && (rdy_cnt_r == RDY_W'(READY_CNT));
  assign o_far_phy = far_phy_r;
  assign o_far_rx_good = far_good_r;
  assign o_ts1_pulse = ts1_pulse_r;
  assign o_ts_pulse = ts_pulse_r;
  assign o_ts1_any_pulse = ts1_any_r;
  assign o_ts_lsg = ts_lsg_r;
  assign o_ts_fec = ts_fec_r;
  assign o_silent = (sil_cnt_r == SIL_W'(SILENT_CYCLES));
  assign o_ts2_seen = ts2_seen_r;
  assign o_ts2_join = (ts2_cnt_r >= TS2_W'(TS2_JOIN_CNT));
  assign o_ts2_ok = (ts2_cnt_r == TS2_W'(TS2_RX_CNT));
  assign o_ts2_log = ts2_log_r;
  assign o_ts2_width = ts2_width_r;
  assign o_ts2_am_int = ts2_am_int_r;
  assign o_rx_invert = rx_invert_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Counters stay in range.
  a_rdy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rdy_cnt_r <= RDY_W'(READY_CNT));
  a_ts2_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ts2_cnt_r <= TS2_W'(TS2_RX_CNT));
  a_inv_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_cnt_r < INV_W'(INV_CNT));
  // A consistent TS2 count implies a TS2 was seen since the last clear.
  a_ts2_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ts2_cnt_r != '0) |-> ts2_seen_r);
  // Polarity flips only through the inverted-TS count and then holds off.
  a_pol_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rx_invert_r != $past(
      rx_invert_r
  )) |-> (polh_cnt_r == POLH_W'(POL_HOLD)));
  // The far-end physical lane number of a ready lane is a legal lane.
  a_far_phy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ready |-> (32'(far_phy_r) <= NUM_LANES));
`endif

endmodule
