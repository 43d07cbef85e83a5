// tb_rx_path: testbench of the core receive path, gys_rx_buf and gys_credit wired as the top
// level wires them (o_rcvd_slots and o_freed_slots of the buffer to i_rcvd_slots and
// i_freed_slots of the credit unit). The classes act as the lane-to-core FIFO feeding slot
// entries, as the far end whose sending the grants bound, as the arbiter consuming credit on
// the sender side, as the framer answering the credit-flit request, and as the fabric taking
// the egress streams. The block reset and the link reset go to both units, as at the top
// level. CONFIG selects the parameter set of gys_cfg_pkg (0 SOCKET,
// 1 TESTCHIP). Prints TEST PASSED when the selected test (+test=NAME) has passed; the tests named
// ct_* run the buffer in cut-through (rx_test_ct), the others in store-and-forward.
module tb_rx_path #(
    parameter int unsigned CONFIG = 0
);
  localparam int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[CONFIG];
  localparam int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[CONFIG];
  localparam int unsigned RXBUF_BYTES = gys_cfg_pkg::RXBUF_BYTES_TAB[CONFIG];
  localparam int unsigned ROW_W = 64 * NUM_LANES;
  localparam int unsigned SPR = ROW_W / gys_pkg::SLOT_W;
  localparam int unsigned CNT_W = gys_pkg::RX_CNT_W;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned HALF_PERIOD = 5;

  rx_path_if vif ();
  gys_pkg::credit_t [NUM_VCS-1:0] sent_cum;
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_sc
    assign sent_cum[v] = vif.credit_sent_cum[v];
  end

  // Unit-sized views of the bundle
  gys_pkg::slot_tag_t [SPR-1:0] slot_tag;
  logic [SPR-1:0][gys_pkg::SLOT_W-1:0] slot_data;
  logic [NUM_VCS-1:0] m_tvalid;
  logic [NUM_VCS-1:0][ROW_W-1:0] m_tdata;
  logic [NUM_VCS-1:0][ROW_W/8-1:0] m_tkeep;
  logic [NUM_VCS-1:0] m_tlast;
  logic [NUM_VCS-1:0] m_tuser;
  logic [NUM_VCS-1:0][CNT_W-1:0] rcvd_slots;
  logic [NUM_VCS-1:0][CNT_W-1:0] freed_slots;
  logic [NUM_VCS-1:0] evt_msg_out;
  logic [NUM_VCS-1:0] evt_overrun;
  logic [NUM_VCS-1:0] evt_len_err;
  logic [NUM_VCS-1:0] evt_abort;
  gys_pkg::credit_t [NUM_VCS-1:0] fe_credit;
  logic [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0] consume_slots;
  gys_pkg::credit_t [NUM_VCS-1:0] avail;
  gys_pkg::credit_t [NUM_VCS-1:0] grant_cum;
  logic [NUM_VCS-1:0][10:0] held_slots;

  for (genvar p = 0; p < SPR; p++) begin : g_pos
    assign slot_tag[p]  = vif.slot_tag[p];
    assign slot_data[p] = vif.slot_data[p];
  end

  for (genvar v = 0; v < NV; v++) begin : g_vc
    if (v < NUM_VCS) begin : g_used
      assign vif.m_tvalid[v] = m_tvalid[v];
      assign vif.m_tdata[v] = gys_pkg::MAX_ROW_W'(m_tdata[v]);
      assign vif.m_tkeep[v] = (gys_pkg::MAX_ROW_W / 8)'(m_tkeep[v]);
      assign vif.m_tlast[v] = m_tlast[v];
      assign vif.m_tuser[v] = m_tuser[v];
      assign vif.rcvd_slots[v] = vif.CW'(rcvd_slots[v]);
      assign vif.freed_slots[v] = vif.CW'(freed_slots[v]);
      assign vif.evt_msg_out[v] = evt_msg_out[v];
      assign vif.evt_overrun[v] = evt_overrun[v];
      assign vif.evt_len_err[v] = evt_len_err[v];
      assign vif.evt_abort[v] = evt_abort[v];
      assign fe_credit[v] = vif.fe_credit[v];
      assign consume_slots[v] = vif.consume_slots[v];
      assign vif.avail[v] = avail[v];
      assign vif.grant_cum[v] = grant_cum[v];
      assign vif.held_slots[v] = held_slots[v];
    end else begin : g_unused
      assign vif.m_tvalid[v] = 1'b0;
      assign vif.m_tdata[v] = '0;
      assign vif.m_tkeep[v] = '0;
      assign vif.m_tlast[v] = 1'b0;
      assign vif.m_tuser[v] = 1'b0;
      assign vif.rcvd_slots[v] = '0;
      assign vif.freed_slots[v] = '0;
      assign vif.evt_msg_out[v] = 1'b0;
      assign vif.evt_overrun[v] = 1'b0;
      assign vif.evt_len_err[v] = 1'b0;
      assign vif.evt_abort[v] = 1'b0;
      assign vif.avail[v] = '0;
      assign vif.grant_cum[v] = '0;
      assign vif.held_slots[v] = '0;
    end
  end

  initial vif.clk = 1'b0;
  always #(HALF_PERIOD) vif.clk = ~vif.clk;

  gys_rx_buf #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_rx_buf (
      .i_clk        (vif.clk),
      .i_rst_n      (vif.rst_n),
      .i_link_rst_n (vif.link_rst_n),
      .i_grant_cum  (grant_cum),
      .i_slot_valid (vif.slot_valid),
      .o_slot_ready (vif.slot_ready),
      .i_slot_tag   (slot_tag),
      .i_slot_data  (slot_data),
      .i_slot_ctl   (vif.slot_ctl),
      .i_cut_thru   (vif.cut_thru),
      .o_m_tvalid   (m_tvalid),
      .i_m_tready   (vif.m_tready[NUM_VCS-1:0]),
      .o_m_tdata    (m_tdata),
      .o_m_tkeep    (m_tkeep),
      .o_m_tlast    (m_tlast),
      .o_m_tuser    (m_tuser),
      .o_rcvd_slots (rcvd_slots),
      .o_freed_slots(freed_slots),
      .o_evt_msg_out(evt_msg_out),
      .o_evt_overrun(evt_overrun),
      .o_evt_len_err(evt_len_err),
      .o_evt_abort  (evt_abort)
  );

  gys_credit #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_credit (
      .i_clk                (vif.clk),
      .i_rst_n              (vif.rst_n),
      .i_link_rst_n         (vif.link_rst_n),
      .i_cfg                (vif.credit_cfg),
      .i_fe_credit_valid    (vif.fe_credit_valid),
      .i_fe_credit          (fe_credit),
      .i_consume            (vif.consume[NUM_VCS-1:0]),
      .i_consume_slots      (consume_slots),
      .o_avail              (avail),
      .i_rcvd_slots         (rcvd_slots),
      .i_freed_slots        (freed_slots),
      .o_grant_cum          (grant_cum),
      .o_credit_flit_req    (vif.credit_flit_req),
      .i_credit_flit_sent   (vif.credit_flit_sent),
      .i_credit_sent_cum    (sent_cum),
      .o_held_slots         (held_slots),
      .o_evt_credit_flit_req(vif.evt_credit_flit_req)
  );

  initial begin
    rx_env env;
    rx_test test;
    rx_test_reset_entry test_re;
    rx_test_ct test_ct;
    string name;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    env = new(vif, CONFIG);
    if (!$value$plusargs("test=%s", name)) name = "";
    if (name == "reset_entry") begin
      test_re = new(env);
      test = test_re;
    end else if (name.len() > 3 && name.substr(0, 2) == "ct_") begin
      test_ct = new(env);
      test = test_ct;
    end else begin
      test = new(env);
    end
    test.run();
    if (!env.failed) $display("TEST PASSED");
    $finish;
  end
endmodule
