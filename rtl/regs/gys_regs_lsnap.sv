// gys_regs_lsnap: lane-domain status of gys_regs: the PRBS error counters and the continuous
// snapshot of the lane status into the core domain.
//
// Function:   counts PRBS errors per physical lane (16 bits, saturating) from the lane events;
//             a clear set from the core domain (a write to PRBS_ERR_CNT) crosses through a
//             gys_bus_sync and clears those counters (an error in the clear cycle counts one).
//             The lane status and the counters cross together through a gys_bus_sync that is
//             offered every cycle, so the core domain holds a snapshot refreshed every round
//             trip; it reads zero until the first snapshot arrives. Clear sets written while
//             the previous one is crossing are merged.
// Latency:    snapshot age at most one round trip (about 2 * (STAGES+1) cycles of each clock);
//             a clear reaches the counters STAGES+2 lane cycles after its write and shows in
//             the snapshot one round trip later.
// Handshakes: i_prbs_clr is a single-cycle core pulse per lane.
module gys_regs_lsnap #(
    parameter int unsigned NUM_PHY = 9
) (
    // Lane domain: clock, reset, status and events
    input  logic                                                       i_clk_lane,
    input  logic                                                       i_rst_lane_n,
    input  gys_reg_pkg::lane_status_t                                  i_lane_status,
    input  logic                      [             NUM_PHY-1:0]       i_prbs_err,
    // Core domain: clock, reset, snapshot and clear
    input  logic                                                       i_clk_core,
    input  logic                                                       i_rst_core_n,
    output gys_reg_pkg::lane_status_t                                  o_lane_status,
    output logic                      [gys_reg_pkg::MAX_PHY-1:0][15:0] o_prbs_cnt,
    input  logic                      [             NUM_PHY-1:0]       i_prbs_clr
);

  import gys_reg_pkg::*;

  if ((NUM_PHY < 2) || (NUM_PHY > MAX_PHY)) begin : g_bad_params
    $error("gys_regs_lsnap: NUM_PHY out of range");
  end

  typedef logic [MAX_PHY-1:0][15:0] cnt_vec_t;
  localparam int unsigned SNAP_W = $bits(lane_status_t) + $bits(cnt_vec_t);

  cnt_vec_t                   cnt_r;
  cnt_vec_t                   cnt_nxt;
  logic         [NUM_PHY-1:0] clr_pend_r;  // core domain: lanes to clear, not yet handed over
  logic                       clr_ready;
  logic                       clr_valid;
  logic         [NUM_PHY-1:0] clr_data;
  logic         [NUM_PHY-1:0] clr;
  logic                       snap_ready;
  logic                       snap_valid;
  lane_status_t               snap_status;
  cnt_vec_t                   snap_cnt;
  logic                       snap_ok_r;  // a snapshot has arrived since the core reset

  // ---------------------------------------------------------------------------------------
  // Clear sets, core to lane
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      clr_pend_r <= '0;
    end else begin
      clr_pend_r <= i_prbs_clr | (clr_ready ? '0 : clr_pend_r);
    end
  end

  gys_bus_sync #(
      .WIDTH(NUM_PHY)
  ) u_clr_sync (
      .i_src_clk  (i_clk_core),
      .i_src_rst_n(i_rst_core_n),
      .i_src_valid(clr_pend_r != '0),
      .o_src_ready(clr_ready),
      .i_src_data (clr_pend_r),
      .i_dst_clk  (i_clk_lane),
      .i_dst_rst_n(i_rst_lane_n),
      .o_dst_valid(clr_valid),
      .o_dst_data (clr_data)
  );

  assign clr = clr_valid ? clr_data : '0;

  // ---------------------------------------------------------------------------------------
  // PRBS error counters (lane domain)
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_cnt
    cnt_nxt = '0;
    for (int p = 0; p < NUM_PHY; p++) begin
      if (clr[p]) begin
        cnt_nxt[p] = 16'(i_prbs_err[p]);
      end else if (i_prbs_err[p] && (cnt_r[p] != '1)) begin
        cnt_nxt[p] = cnt_r[p] + 16'd1;
      end else begin
        cnt_nxt[p] = cnt_r[p];
      end
    end
  end

  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Snapshot, lane to core
  // ---------------------------------------------------------------------------------------
  gys_bus_sync #(
      .WIDTH(SNAP_W)
  ) u_snap_sync (
      .i_src_clk  (i_clk_lane),
      .i_src_rst_n(i_rst_lane_n),
      .i_src_valid(1'b1),
      .o_src_ready(snap_ready),
      .i_src_data ({i_lane_status, cnt_r}),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_rst_core_n),
      .o_dst_valid(snap_valid),
      .o_dst_data ({snap_status, snap_cnt})
  );

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      snap_ok_r <= 1'b0;
    end else if (snap_valid) begin
      snap_ok_r <= 1'b1;
    end
  end

  assign o_lane_status = snap_ok_r ? snap_status : '0;
  assign o_prbs_cnt    = snap_ok_r ? snap_cnt : '0;

  logic unused_snap_ready;
  assign unused_snap_ready = snap_ready;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Counters of absent lanes stay zero.
  for (genvar p = NUM_PHY; p < MAX_PHY; p++) begin : g_a_absent
    a_absent_zero :
    assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n) cnt_r[p] == '0);
  end

  // A clear set is delivered as a single-cycle pulse.
  a_clr_pulse :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n) (clr != '0) |=> (clr == '0));
`endif

endmodule
