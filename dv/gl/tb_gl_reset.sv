// tb_gl_reset: the synthesized TESTCHIP netlist leaves reset with every control output known.
//
// Function:   the netlist (gys_c2c_netlist: the flow's gys_c2c renamed by dv/gl/run_gl) starts
//             from X, as Icarus starts every flop and RAM word, with the ASAP7 cell models and
//             the project's fake-RAM models. The block reset is held for RST_APB_CYCLES APB
//             cycles with every input idle (valids, selects and the PHY's valid and signal
//             detect low, readies high), then released; the PHY receives nothing, so the link
//             trains without a far end. Each domain's control outputs (below) are sampled at
//             every rising edge of their clock from the release on: a group must be known
//             (no X or Z bit) from KNOWN_LIMIT cycles after the release of its domain's
//             synchronized reset (gys_rst_sync, RST_SYNC_STAGES cycles after i_rst_n) up to the
//             end of the run, RUN_CORE_CYCLES core cycles. Prints for each group the first
//             cycle from which it stayed known ("MEASURED gl_reset <group> <cycles>"), then
//             TEST PASSED, or TEST FAILED with the groups that were not.
//             Core domain: fabric tready and tvalid, AXI4 master valids and BREADY, the three
//             interrupts, the sideband outputs (divided from the core clock). Lane domain: the
//             PHY transmit headers and data. APB domain: PREADY and PSLVERR.
// Latency:    none (a bench).
// Handshakes: none; every input is idle.
`timescale 1ps / 1ps
module tb_gl_reset;
  localparam int unsigned NUM_VCS = 2;  // CFG_TESTCHIP
  localparam int unsigned NUM_PHY = 3;
  localparam int unsigned ROW_W = 128;
  localparam int unsigned RST_APB_CYCLES = 16;
  localparam int unsigned RST_SYNC_STAGES = 2;
  localparam int unsigned KNOWN_LIMIT = 8;
  localparam int unsigned RUN_CORE_CYCLES = 2000;
  localparam int unsigned NUM_GROUPS = 10;
  localparam int unsigned CORE_HALF_PS = 1000;  // 500 MHz
  localparam int unsigned LANE_HALF_PS = 1280;  // 390.625 MHz
  localparam int unsigned APB_HALF_PS = 5000;  // 100 MHz

  // Output groups: index, name and domain (0 core, 1 lane, 2 APB)
  localparam int unsigned G_S_TREADY = 0;
  localparam int unsigned G_M_TVALID = 1;
  localparam int unsigned G_AXI_VALID = 2;
  localparam int unsigned G_AXI_BREADY = 3;
  localparam int unsigned G_IRQ = 4;
  localparam int unsigned G_SB = 5;
  localparam int unsigned G_PHY_HDR = 6;
  localparam int unsigned G_PHY_DATA = 7;
  localparam int unsigned G_PREADY = 8;
  localparam int unsigned G_PSLVERR = 9;
  localparam int unsigned D_CORE = 0;
  localparam int unsigned D_LANE = 1;
  localparam int unsigned D_APB = 2;

  // ---------------------------------------------------------------------------------------
  // Clocks and reset
  // ---------------------------------------------------------------------------------------
  reg clk_core = 1'b0;
  reg clk_lane = 1'b0;
  reg clk_apb = 1'b0;
  reg rst_n = 1'b0;
  always #(CORE_HALF_PS) clk_core = ~clk_core;
  always #(LANE_HALF_PS) clk_lane = ~clk_lane;
  always #(APB_HALF_PS) clk_apb = ~clk_apb;

  // ---------------------------------------------------------------------------------------
  // The netlist with idle inputs
  // ---------------------------------------------------------------------------------------
  wire [NUM_VCS-1:0] s_tready;
  wire [NUM_VCS-1:0] m_tvalid;
  wire [NUM_VCS*ROW_W-1:0] m_tdata;
  wire [NUM_VCS*ROW_W/8-1:0] m_tkeep;
  wire [NUM_VCS-1:0] m_tlast;
  wire [NUM_VCS-1:0] m_tuser;
  wire [NUM_PHY*64-1:0] phy_tx_data;
  wire [NUM_PHY*2-1:0] phy_tx_hdr;
  wire sb_clk;
  wire sb_data;
  wire apb_pready;
  wire [31:0] apb_prdata;
  wire apb_pslverr;
  wire axi_awvalid;
  wire [3:0] axi_awid;
  wire [47:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire [3:0] axi_awcache;
  wire [2:0] axi_awprot;
  wire axi_wvalid;
  wire [127:0] axi_wdata;
  wire [15:0] axi_wstrb;
  wire axi_wlast;
  wire axi_bready;
  wire irq_err;
  wire irq_link;
  wire irq_dbg;

  gys_c2c_netlist u_dut (
      .i_clk_core     (clk_core),
      .i_clk_lane     (clk_lane),
      .i_clk_apb      (clk_apb),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid({NUM_VCS{1'b0}}),
      .o_s_axis_tready(s_tready),
      .i_s_axis_tdata ({(NUM_VCS * ROW_W) {1'b0}}),
      .i_s_axis_tkeep ({(NUM_VCS * ROW_W / 8) {1'b0}}),
      .i_s_axis_tlast ({NUM_VCS{1'b0}}),
      .i_s_axis_tuser ({NUM_VCS{1'b0}}),
      .o_m_axis_tvalid(m_tvalid),
      .i_m_axis_tready({NUM_VCS{1'b1}}),
      .o_m_axis_tdata (m_tdata),
      .o_m_axis_tkeep (m_tkeep),
      .o_m_axis_tlast (m_tlast),
      .o_m_axis_tuser (m_tuser),
      .o_phy_tx_data  (phy_tx_data),
      .o_phy_tx_hdr   (phy_tx_hdr),
      .i_phy_tx_ready ({NUM_PHY{1'b1}}),
      .i_phy_rx_clk   ({NUM_PHY{clk_lane}}),
      .i_phy_rx_valid ({NUM_PHY{1'b0}}),
      .i_phy_rx_data  ({(NUM_PHY * 64) {1'b0}}),
      .i_phy_rx_hdr   ({(NUM_PHY * 2) {1'b0}}),
      .i_phy_sig_det  ({NUM_PHY{1'b0}}),
      .o_sb_clk       (sb_clk),
      .o_sb_data      (sb_data),
      .i_sb_clk       (1'b0),
      .i_sb_data      (1'b0),
      .i_apb_psel     (1'b0),
      .i_apb_penable  (1'b0),
      .i_apb_pwrite   (1'b0),
      .i_apb_paddr    (16'h0),
      .i_apb_pwdata   (32'h0),
      .i_apb_pstrb    (4'h0),
      .i_apb_pprot    (3'h0),
      .o_apb_pready   (apb_pready),
      .o_apb_prdata   (apb_prdata),
      .o_apb_pslverr  (apb_pslverr),
      .o_axi_awvalid  (axi_awvalid),
      .i_axi_awready  (1'b1),
      .o_axi_awid     (axi_awid),
      .o_axi_awaddr   (axi_awaddr),
      .o_axi_awlen    (axi_awlen),
      .o_axi_awsize   (axi_awsize),
      .o_axi_awburst  (axi_awburst),
      .o_axi_awcache  (axi_awcache),
      .o_axi_awprot   (axi_awprot),
      .o_axi_wvalid   (axi_wvalid),
      .i_axi_wready   (1'b1),
      .o_axi_wdata    (axi_wdata),
      .o_axi_wstrb    (axi_wstrb),
      .o_axi_wlast    (axi_wlast),
      .i_axi_bvalid   (1'b0),
      .o_axi_bready   (axi_bready),
      .i_axi_bid      (4'h0),
      .i_axi_bresp    (2'h0),
      .o_irq_err      (irq_err),
      .o_irq_link     (irq_link),
      .o_irq_dbg      (irq_dbg)
  );

  // ---------------------------------------------------------------------------------------
  // Known checks: per group, the cycle of its domain (from the release of i_rst_n) after which
  // it stayed known; -1 while it is unknown at the latest sample.
  // ---------------------------------------------------------------------------------------
  reg released = 1'b0;
  integer cyc[3];  // cycles of each domain since the release of i_rst_n
  integer known_from[NUM_GROUPS];
  integer g;

  initial begin
    for (g = 0; g < 3; g = g + 1) cyc[g] = 0;
    for (g = 0; g < NUM_GROUPS; g = g + 1) known_from[g] = -1;
  end

  task automatic sample (input integer grp, input integer dom, input bit known);
    if (!known) begin
      known_from[grp] = -1;
    end else if (known_from[grp] < 0) begin
      known_from[grp] = cyc[dom];
    end
  endtask

  always @(posedge clk_core) begin
    if (released) begin
      cyc[D_CORE] = cyc[D_CORE] + 1;
      sample (G_S_TREADY, D_CORE, !$isunknown(s_tready));
      sample (G_M_TVALID, D_CORE, !$isunknown(m_tvalid));
      sample (G_AXI_VALID, D_CORE, !$isunknown({axi_awvalid, axi_wvalid}));
      sample (G_AXI_BREADY, D_CORE, !$isunknown(axi_bready));
      sample (G_IRQ, D_CORE, !$isunknown({irq_err, irq_link, irq_dbg}));
      sample (G_SB, D_CORE, !$isunknown({sb_clk, sb_data}));
    end
  end

  always @(posedge clk_lane) begin
    if (released) begin
      cyc[D_LANE] = cyc[D_LANE] + 1;
      sample (G_PHY_HDR, D_LANE, !$isunknown(phy_tx_hdr));
      sample (G_PHY_DATA, D_LANE, !$isunknown(phy_tx_data));
    end
  end

  always @(posedge clk_apb) begin
    if (released) begin
      cyc[D_APB] = cyc[D_APB] + 1;
      sample (G_PREADY, D_APB, !$isunknown(apb_pready));
      sample (G_PSLVERR, D_APB, !$isunknown(apb_pslverr));
    end
  end

  function automatic string group_name(input integer grp);
    case (grp)
      G_S_TREADY: group_name = "s_axis_tready";
      G_M_TVALID: group_name = "m_axis_tvalid";
      G_AXI_VALID: group_name = "axi_awvalid_wvalid";
      G_AXI_BREADY: group_name = "axi_bready";
      G_IRQ: group_name = "irq";
      G_SB: group_name = "sb_clk_data";
      G_PHY_HDR: group_name = "phy_tx_hdr";
      G_PHY_DATA: group_name = "phy_tx_data";
      G_PREADY: group_name = "apb_pready";
      default: group_name = "apb_pslverr";
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sequence and verdict
  // ---------------------------------------------------------------------------------------
  integer bad;
  integer limit;

  initial begin
    bad = 0;
    repeat (RST_APB_CYCLES) @(posedge clk_apb);
    @(negedge clk_apb);
    rst_n = 1'b1;
    released = 1'b1;
    repeat (RUN_CORE_CYCLES) @(posedge clk_core);
    limit = RST_SYNC_STAGES + KNOWN_LIMIT;
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      $display("MEASURED gl_reset %s %0d", group_name(g), known_from[g]);
      if ((known_from[g] < 0) || (known_from[g] > limit)) begin
        $display("ERROR: %s not known from %0d cycles after the reset release (%0d)", group_name(g
                 ), limit, known_from[g]);
        bad = bad + 1;
      end
    end
    if (bad == 0) begin
      $display("TEST PASSED gl_reset CONFIG=1");
    end else begin
      $display("TEST FAILED gl_reset CONFIG=1: %0d groups", bad);
    end
    $finish;
  end

endmodule
