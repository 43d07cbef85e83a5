// c2c_end: one end of the top-level bench: a gys_c2c with its fabric ports on a c2c_vc_if
// (narrowed to the configuration), the register port on an APB agent's interface, the trace
// master on a memory slave's interface, and the probes that the checks read.
`timescale 1ps / 1fs
module c2c_end #(
    parameter int unsigned CONFIG = gys_cfg_pkg::CFG_SOCKET,
    parameter int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[CONFIG],
    parameter int unsigned NUM_PHY = NUM_LANES + 1
) (
    // Clocks and reset
    input  logic                            i_clk_core,
    input  logic                            i_clk_lane,
    input  logic                            i_clk_apb,
    input  logic                            i_rst_n,
    input  logic                            i_tx_ready,
    // Fabric side and probes
           c2c_vc_if                        vif,
           c2c_probe_if                     probe,
           c2c_tune_if                      tune,
    // PHY
    output logic        [NUM_PHY-1:0][63:0] o_tx_data,
    output logic        [NUM_PHY-1:0][ 1:0] o_tx_hdr,
    input  logic        [NUM_PHY-1:0]       i_rx_clk,
    input  logic        [NUM_PHY-1:0]       i_rx_valid,
    input  logic        [NUM_PHY-1:0][63:0] i_rx_data,
    input  logic        [NUM_PHY-1:0][ 1:0] i_rx_hdr,
    input  logic        [NUM_PHY-1:0]       i_sig_det,
    // Sideband
    output logic                            o_sb_clk,
    output logic                            o_sb_data,
    input  logic                            i_sb_clk,
    input  logic                            i_sb_data,
    // --- register, trace and interrupt ports (register and debug verification) ---
           c2c_apb_if                       apb,
           c2c_axi_if                       axi
    // --- end register, trace and interrupt ports ---
);
  localparam int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[CONFIG];
  localparam int unsigned ROW_W = 64 * NUM_LANES;
  localparam int unsigned MAX_VCS = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned PAD_W = gys_pkg::MAX_ROW_W - ROW_W;

  logic [NUM_VCS-1:0][  ROW_W-1:0] s_tdata;
  logic [NUM_VCS-1:0][ROW_W/8-1:0] s_tkeep;
  logic [NUM_VCS-1:0][  ROW_W-1:0] m_tdata;
  logic [NUM_VCS-1:0][ROW_W/8-1:0] m_tkeep;

  for (genvar v = 0; v < MAX_VCS; v++) begin : g_vc
    if (v < NUM_VCS) begin : g_on
      assign s_tdata[v] = vif.s_tdata[v][ROW_W-1:0];
      assign s_tkeep[v] = vif.s_tkeep[v][ROW_W/8-1:0];
      assign vif.m_tdata[v] = {{PAD_W{1'b0}}, m_tdata[v]};
      assign vif.m_tkeep[v] = {{(PAD_W / 8) {1'b0}}, m_tkeep[v]};
    end else begin : g_off
      assign vif.s_tready[v] = 1'b0;
      assign vif.m_tvalid[v] = 1'b0;
      assign vif.m_tdata[v]  = '0;
      assign vif.m_tkeep[v]  = '0;
      assign vif.m_tlast[v]  = 1'b0;
      assign vif.m_tuser[v]  = 1'b0;
    end
  end

  gys_c2c #(
      .NUM_LANES   (NUM_LANES),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(gys_cfg_pkg::REPLAY_DEPTH_TAB[CONFIG]),
      .RXBUF_BYTES (gys_cfg_pkg::RXBUF_BYTES_TAB[CONFIG]),
      .TRACE_DEPTH (gys_cfg_pkg::TRACE_DEPTH_TAB[CONFIG]),
      .NUM_COUNTERS(gys_cfg_pkg::NUM_COUNTERS_TAB[CONFIG]),
      .DESKEW_DEPTH(gys_cfg_pkg::DESKEW_DEPTH_TAB[CONFIG])
  ) u_dut (
      .i_clk_core     (i_clk_core),
      .i_clk_lane     (i_clk_lane),
      .i_clk_apb      (i_clk_apb),
      .i_rst_n        (i_rst_n),
      .i_s_axis_tvalid(vif.s_tvalid[NUM_VCS-1:0]),
      .o_s_axis_tready(vif.s_tready[NUM_VCS-1:0]),
      .i_s_axis_tdata (s_tdata),
      .i_s_axis_tkeep (s_tkeep),
      .i_s_axis_tlast (vif.s_tlast[NUM_VCS-1:0]),
      .i_s_axis_tuser (vif.s_tuser[NUM_VCS-1:0]),
      .o_m_axis_tvalid(vif.m_tvalid[NUM_VCS-1:0]),
      .i_m_axis_tready(vif.m_tready[NUM_VCS-1:0]),
      .o_m_axis_tdata (m_tdata),
      .o_m_axis_tkeep (m_tkeep),
      .o_m_axis_tlast (vif.m_tlast[NUM_VCS-1:0]),
      .o_m_axis_tuser (vif.m_tuser[NUM_VCS-1:0]),
      .o_phy_tx_data  (o_tx_data),
      .o_phy_tx_hdr   (o_tx_hdr),
      .i_phy_tx_ready ({NUM_PHY{i_tx_ready}}),
      .i_phy_rx_clk   (i_rx_clk),
      .i_phy_rx_valid (i_rx_valid),
      .i_phy_rx_data  (i_rx_data),
      .i_phy_rx_hdr   (i_rx_hdr),
      .i_phy_sig_det  (i_sig_det),
      .o_sb_clk       (o_sb_clk),
      .o_sb_data      (o_sb_data),
      .i_sb_clk       (i_sb_clk),
      .i_sb_data      (i_sb_data),
      // --- APB agent ---
      .i_apb_psel     (apb.psel),
      .i_apb_penable  (apb.penable),
      .i_apb_pwrite   (apb.pwrite),
      .i_apb_paddr    (apb.paddr),
      .i_apb_pwdata   (apb.pwdata),
      .i_apb_pstrb    (apb.pstrb),
      .i_apb_pprot    (apb.pprot),
      .o_apb_pready   (apb.pready),
      .o_apb_prdata   (apb.prdata),
      .o_apb_pslverr  (apb.pslverr),
      // --- end APB agent ---
      // --- trace-memory agent ---
      .o_axi_awvalid  (axi.awvalid),
      .i_axi_awready  (axi.awready),
      .o_axi_awid     (axi.awid),
      .o_axi_awaddr   (axi.awaddr),
      .o_axi_awlen    (axi.awlen),
      .o_axi_awsize   (axi.awsize),
      .o_axi_awburst  (axi.awburst),
      .o_axi_awcache  (axi.awcache),
      .o_axi_awprot   (axi.awprot),
      .o_axi_wvalid   (axi.wvalid),
      .i_axi_wready   (axi.wready),
      .o_axi_wdata    (axi.wdata),
      .o_axi_wstrb    (axi.wstrb),
      .o_axi_wlast    (axi.wlast),
      .i_axi_bvalid   (axi.bvalid),
      .o_axi_bready   (axi.bready),
      .i_axi_bid      (axi.bid),
      .i_axi_bresp    (axi.bresp),
      // --- end trace-memory agent ---
      // --- interrupts ---
      .o_irq_err      (apb.irq_err),
      .o_irq_link     (apb.irq_link),
      .o_irq_dbg      (apb.irq_dbg)
      // --- end interrupts ---
  );

`ifndef GYS_GL
  // Probes into the design.
  assign probe.lanes_up = u_dut.lanes_up;
  assign probe.init_done = u_dut.init_done;
  assign probe.retrain = u_dut.retrain;
  assign probe.evt_replay = u_dut.u_link.evt_replay[2];
  assign probe.evt_replay_flit = u_dut.u_link.evt_replay[3];
  assign probe.evt_timer = u_dut.u_link.evt_replay[4];
  assign probe.evt_nack_sent = u_dut.u_link.evt_replay[5];
  assign probe.evt_crc_err = u_dut.u_link.evt_rx_check[2];
  assign probe.evt_dup = u_dut.u_link.evt_rx_check[4];
  assign probe.evt_retrain = u_dut.u_phy.evt_train[0];
  for (genvar v = 0; v < MAX_VCS; v++) begin : g_probe
    if (v < NUM_VCS) begin : g_on
      assign probe.credit_avail[v] = u_dut.u_fabric.credit_avail[v];
      assign probe.grant_cum[v] = u_dut.u_fabric.grant_cum_core[v];
    end else begin : g_off
      assign probe.credit_avail[v] = '0;
      assign probe.grant_cum[v] = '0;
    end
  end

  // ---- Lane repair and link-layer race probes ----
  assign probe.tx_width = u_dut.tx_width;
  assign probe.rx_width = u_dut.rx_width;
  assign probe.lane_failed = gys_pkg::MAX_PHY'(u_dut.lane_failed);
  for (genvar p = 0; p < gys_pkg::MAX_PHY; p++) begin : g_fail_reason
    if (p < NUM_PHY) begin : g_on
      assign probe.lane_fail_reason[p] = 4'(u_dut.lane_fail_reason[p]);
    end else begin : g_off
      assign probe.lane_fail_reason[p] = 4'd0;
    end
  end
  assign probe.train_state = u_dut.train_state;
  assign probe.evt_nack_rcvd = u_dut.u_link.evt_replay[6];
  assign probe.evt_tx_data = u_dut.u_link.evt_replay[0];
  assign probe.replay_active = u_dut.u_link.u_replay.replay_active_r;
  assign probe.ack_seq = u_dut.u_link.u_replay.ack_r;
  assign probe.next_seq = u_dut.u_link.u_replay.sent_r;
  for (genvar p = 0; p < gys_pkg::MAX_PHY; p++) begin : g_skip_del
    if (p < NUM_PHY) begin : g_on
      assign probe.skip_del[p] = u_dut.u_phy.g_pcs[p].u_pcs.u_eb.o_wr_skip_del;
      // Counted in the lane's receive clock, where the elastic buffer deletes the SKIP.
      always @(posedge i_rx_clk[p]) begin
        if (probe.skip_del[p] === 1'b1) probe.n_skip_del[p]++;
      end
    end else begin : g_off
      assign probe.skip_del[p] = 1'b0;
    end
  end

  // Lane tuning values other than the reset values: forced on the register unit's applied
  // lane set (read by the lanes and the sideband) while the test sets them, before the block
  // reset.
  initial begin
    wait (tune.en === 1'b1);
    force u_dut.u_mgmt.lane_cfg.am_interval = tune.am_interval;
    force u_dut.u_mgmt.lane_cfg.skip_interval = tune.skip_interval;
    force u_dut.u_mgmt.lane_cfg.join_hold = tune.join_hold;
    force u_dut.u_mgmt.lane_cfg.watchdog = tune.watchdog;
  end

`else
  // Gate level (make gl): u_dut is the synthesized netlist, whose internal names are those of
  // its flops; the probes read the flops that hold the probed registers (dv/gl/run_gl writes
  // the assignments from the netlist). The tuning forces need the RTL and are left out.
  `include "c2c_end_gl_probes.svh"
`endif

endmodule
