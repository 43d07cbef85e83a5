// gys_regs_ctrl: link controls of gys_regs, from the APB domain into the lane domain.
//
// Function:   CMD.SW_RETRAIN and CMD.CLEAR_FAILED become single-cycle lane pulses through a
//             gys_pulse_sync each; FORCE_FAIL's lane set crosses through a gys_bus_sync and
//             becomes a single-cycle pulse per lane; CONTROL.LINK_DISABLE crosses as a level
//             through gys_sync. A command written while the previous one of its kind is still
//             crossing is kept pending and merged (FORCE_FAIL sets are ORed), never dropped.
// Latency:    pulses STAGES+1 to STAGES+2 lane cycles after the command, plus sampling
//             uncertainty; LINK_DISABLE STAGES lane cycles.
// Handshakes: inputs are single-cycle APB pulses and a level; outputs are lane pulses and a
//             lane level.
module gys_regs_ctrl #(
    parameter int unsigned NUM_PHY = 9
) (
    // APB domain: clock, reset and commands
    input  logic               i_clk_apb,
    input  logic               i_rst_apb_n,
    input  logic               i_sw_retrain,
    input  logic               i_clear_failed,
    input  logic [NUM_PHY-1:0] i_force_fail,
    input  logic               i_link_disable,
    // Lane domain: clock, reset and controls
    input  logic               i_clk_lane,
    input  logic               i_rst_lane_n,
    output logic               o_sw_retrain,
    output logic               o_clear_failed,
    output logic [NUM_PHY-1:0] o_force_fail,
    output logic               o_link_disable
);

  if (NUM_PHY < 2) begin : g_bad_params
    $error("gys_regs_ctrl: NUM_PHY must be at least 2");
  end

  logic               rt_pend_r;  // retrain command waiting for its crossing
  logic               rt_busy;
  logic               cf_pend_r;
  logic               cf_busy;
  logic [NUM_PHY-1:0] ff_pend_r;  // lanes to fail, not yet handed to the crossing
  logic               ff_ready;
  logic               ff_valid;
  logic [NUM_PHY-1:0] ff_data;

  // ---------------------------------------------------------------------------------------
  // Pending commands (APB domain)
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk_apb) begin
    if (!i_rst_apb_n) begin
      rt_pend_r <= 1'b0;
      cf_pend_r <= 1'b0;
      ff_pend_r <= '0;
    end else begin
      rt_pend_r <= i_sw_retrain || (rt_pend_r && rt_busy);
      cf_pend_r <= i_clear_failed || (cf_pend_r && cf_busy);
      ff_pend_r <= i_force_fail | (ff_ready ? '0 : ff_pend_r);
    end
  end

  gys_pulse_sync u_rt_sync (
      .i_src_clk  (i_clk_apb),
      .i_src_rst_n(i_rst_apb_n),
      .i_src_pulse(rt_pend_r && !rt_busy),
      .o_src_busy (rt_busy),
      .i_dst_clk  (i_clk_lane),
      .i_dst_rst_n(i_rst_lane_n),
      .o_dst_pulse(o_sw_retrain)
  );

  gys_pulse_sync u_cf_sync (
      .i_src_clk  (i_clk_apb),
      .i_src_rst_n(i_rst_apb_n),
      .i_src_pulse(cf_pend_r && !cf_busy),
      .o_src_busy (cf_busy),
      .i_dst_clk  (i_clk_lane),
      .i_dst_rst_n(i_rst_lane_n),
      .o_dst_pulse(o_clear_failed)
  );

  gys_bus_sync #(
      .WIDTH(NUM_PHY)
  ) u_ff_sync (
      .i_src_clk  (i_clk_apb),
      .i_src_rst_n(i_rst_apb_n),
      .i_src_valid(ff_pend_r != '0),
      .o_src_ready(ff_ready),
      .i_src_data (ff_pend_r),
      .i_dst_clk  (i_clk_lane),
      .i_dst_rst_n(i_rst_lane_n),
      .o_dst_valid(ff_valid),
      .o_dst_data (ff_data)
  );

  assign o_force_fail = ff_valid ? ff_data : '0;

  gys_sync #(
      .WIDTH(1)
  ) u_ld_sync (
      .i_clk  (i_clk_lane),
      .i_rst_n(i_rst_lane_n),
      .i_d    (i_link_disable),
      .o_q    (o_link_disable)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The pulse crossings are only pulsed while free.
  a_rt_free :
  assert property (@(posedge i_clk_apb) disable iff (!i_rst_apb_n)
      (rt_pend_r && !rt_busy) |=> rt_busy || !i_rst_apb_n);

  // A failed-lane set reaches the lane domain as one pulse per lane.
  a_ff_pulse :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n)
      (o_force_fail != '0) |=> (o_force_fail == '0));
`endif

endmodule
