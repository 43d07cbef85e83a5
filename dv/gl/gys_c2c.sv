// gys_c2c (gate level): the synthesized TESTCHIP netlist in place of the RTL top level.
//
// Function:   the RTL's parameter and port list around gys_c2c_netlist, the flow's flattened
//             gys_c2c renamed by dv/gl/run_gl. The netlist keeps the RTL's port names; a packed
//             array port is one vector of the same bits in the same order, so each port
//             connects straight. The parameters must be those of CFG_TESTCHIP (the netlist's
//             own): any other set fails at elaboration.
// Latency:    that of the RTL.
// Handshakes: those of the RTL.
module gys_c2c #(
    parameter int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned REPLAY_DEPTH = gys_cfg_pkg::REPLAY_DEPTH_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned RXBUF_BYTES = gys_cfg_pkg::RXBUF_BYTES_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned TRACE_DEPTH = gys_cfg_pkg::TRACE_DEPTH_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned NUM_COUNTERS = gys_cfg_pkg::NUM_COUNTERS_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned DESKEW_DEPTH = gys_cfg_pkg::DESKEW_DEPTH_TAB[gys_cfg_pkg::CFG_SOCKET],
    // Derived; not to be overridden.
    parameter int unsigned ROW_W = 64 * NUM_LANES,
    parameter int unsigned NUM_PHY = NUM_LANES + 1,
    parameter int unsigned APB_ADDR_W = 16,
    parameter int unsigned AXI_ADDR_W = 48,
    parameter int unsigned AXI_ID_W = 4,
    parameter int unsigned AXI_DATA_W = 128
) (
    // Clocks and reset
    input  logic                                               i_clk_core,
    input  logic                                               i_clk_lane,
    input  logic                                               i_clk_apb,
    input  logic                                               i_rst_n,
    // Fabric ingress: AXI4-Stream slave per VC
    input  logic               [     NUM_VCS-1:0]              i_s_axis_tvalid,
    output logic               [     NUM_VCS-1:0]              o_s_axis_tready,
    input  logic               [     NUM_VCS-1:0][  ROW_W-1:0] i_s_axis_tdata,
    input  logic               [     NUM_VCS-1:0][ROW_W/8-1:0] i_s_axis_tkeep,
    input  logic               [     NUM_VCS-1:0]              i_s_axis_tlast,
    input  logic               [     NUM_VCS-1:0]              i_s_axis_tuser,
    // Fabric egress: AXI4-Stream master per VC
    output logic               [     NUM_VCS-1:0]              o_m_axis_tvalid,
    input  logic               [     NUM_VCS-1:0]              i_m_axis_tready,
    output logic               [     NUM_VCS-1:0][  ROW_W-1:0] o_m_axis_tdata,
    output logic               [     NUM_VCS-1:0][ROW_W/8-1:0] o_m_axis_tkeep,
    output logic               [     NUM_VCS-1:0]              o_m_axis_tlast,
    output logic               [     NUM_VCS-1:0]              o_m_axis_tuser,
    // PHY transmit, per physical lane, in i_clk_lane
    output logic               [     NUM_PHY-1:0][       63:0] o_phy_tx_data,
    output gys_pkg::sync_hdr_t [     NUM_PHY-1:0]              o_phy_tx_hdr,
    input  logic               [     NUM_PHY-1:0]              i_phy_tx_ready,
    // PHY receive, per physical lane, in that lane's recovered clock
    input  logic               [     NUM_PHY-1:0]              i_phy_rx_clk,
    input  logic               [     NUM_PHY-1:0]              i_phy_rx_valid,
    input  logic               [     NUM_PHY-1:0][       63:0] i_phy_rx_data,
    input  logic               [     NUM_PHY-1:0][        1:0] i_phy_rx_hdr,
    input  logic               [     NUM_PHY-1:0]              i_phy_sig_det,
    // Sideband: forwarded clock and data each way
    output logic                                               o_sb_clk,
    output logic                                               o_sb_data,
    input  logic                                               i_sb_clk,
    input  logic                                               i_sb_data,
    // APB4 register slave, in i_clk_apb
    input  logic                                               i_apb_psel,
    input  logic                                               i_apb_penable,
    input  logic                                               i_apb_pwrite,
    input  logic               [  APB_ADDR_W-1:0]              i_apb_paddr,
    input  logic               [            31:0]              i_apb_pwdata,
    input  logic               [             3:0]              i_apb_pstrb,
    input  logic               [             2:0]              i_apb_pprot,
    output logic                                               o_apb_pready,
    output logic               [            31:0]              o_apb_prdata,
    output logic                                               o_apb_pslverr,
    // AXI4 write master for the trace drain, in i_clk_core
    output logic                                               o_axi_awvalid,
    input  logic                                               i_axi_awready,
    output logic               [    AXI_ID_W-1:0]              o_axi_awid,
    output logic               [  AXI_ADDR_W-1:0]              o_axi_awaddr,
    output logic               [             7:0]              o_axi_awlen,
    output logic               [             2:0]              o_axi_awsize,
    output logic               [             1:0]              o_axi_awburst,
    output logic               [             3:0]              o_axi_awcache,
    output logic               [             2:0]              o_axi_awprot,
    output logic                                               o_axi_wvalid,
    input  logic                                               i_axi_wready,
    output logic               [  AXI_DATA_W-1:0]              o_axi_wdata,
    output logic               [AXI_DATA_W/8-1:0]              o_axi_wstrb,
    output logic                                               o_axi_wlast,
    input  logic                                               i_axi_bvalid,
    output logic                                               o_axi_bready,
    input  logic               [    AXI_ID_W-1:0]              i_axi_bid,
    input  logic               [             1:0]              i_axi_bresp,
    // Level interrupts, in i_clk_core
    output logic                                               o_irq_err,
    output logic                                               o_irq_link,
    output logic                                               o_irq_dbg
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks: the netlist was synthesized with the TESTCHIP set
  // ---------------------------------------------------------------------------------------
  localparam int unsigned TC = gys_cfg_pkg::CFG_TESTCHIP;

  if (!((NUM_LANES == gys_cfg_pkg::NUM_LANES_TAB[TC]) &&
        (NUM_VCS == gys_cfg_pkg::NUM_VCS_TAB[TC]) &&
        (REPLAY_DEPTH == gys_cfg_pkg::REPLAY_DEPTH_TAB[TC]) &&
        (RXBUF_BYTES == gys_cfg_pkg::RXBUF_BYTES_TAB[TC]) &&
        (TRACE_DEPTH == gys_cfg_pkg::TRACE_DEPTH_TAB[TC]) &&
        (NUM_COUNTERS == gys_cfg_pkg::NUM_COUNTERS_TAB[TC]) &&
        (DESKEW_DEPTH == gys_cfg_pkg::DESKEW_DEPTH_TAB[TC]))) begin : g_bad_params
    $error("gys_c2c (gate level): the netlist is the TESTCHIP configuration only");
  end

  gys_c2c_netlist u_net (
      .i_clk_core(i_clk_core),
      .i_clk_lane(i_clk_lane),
      .i_clk_apb(i_clk_apb),
      .i_rst_n(i_rst_n),
      .i_s_axis_tvalid(i_s_axis_tvalid),
      .o_s_axis_tready(o_s_axis_tready),
      .i_s_axis_tdata(i_s_axis_tdata),
      .i_s_axis_tkeep(i_s_axis_tkeep),
      .i_s_axis_tlast(i_s_axis_tlast),
      .i_s_axis_tuser(i_s_axis_tuser),
      .o_m_axis_tvalid(o_m_axis_tvalid),
      .i_m_axis_tready(i_m_axis_tready),
      .o_m_axis_tdata(o_m_axis_tdata),
      .o_m_axis_tkeep(o_m_axis_tkeep),
      .o_m_axis_tlast(o_m_axis_tlast),
      .o_m_axis_tuser(o_m_axis_tuser),
      .o_phy_tx_data(o_phy_tx_data),
      .o_phy_tx_hdr(o_phy_tx_hdr),
      .i_phy_tx_ready(i_phy_tx_ready),
      .i_phy_rx_clk(i_phy_rx_clk),
      .i_phy_rx_valid(i_phy_rx_valid),
      .i_phy_rx_data(i_phy_rx_data),
      .i_phy_rx_hdr(i_phy_rx_hdr),
      .i_phy_sig_det(i_phy_sig_det),
      .o_sb_clk(o_sb_clk),
      .o_sb_data(o_sb_data),
      .i_sb_clk(i_sb_clk),
      .i_sb_data(i_sb_data),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .i_apb_pprot(i_apb_pprot),
      .o_apb_pready(o_apb_pready),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pslverr(o_apb_pslverr),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot(o_axi_awprot),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(i_axi_wready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(o_axi_bready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .o_irq_err(o_irq_err),
      .o_irq_link(o_irq_link),
      .o_irq_dbg(o_irq_dbg)
  );

endmodule
