// tb_tx_path: testbench of the core transmit path, gys_tx_qos feeding gys_flit_pack as at the top
// level (o_msg_* to i_msg_*). The stimulus, the credit model (sender side of gys_credit), the
// reference models and the checks are classes run by tx_env; tx_test holds the sequences.
// CONFIG selects the parameter set of gys_cfg_pkg (0 SOCKET, 1 TESTCHIP). The block reset goes
// to gys_tx_qos, the link reset to gys_flit_pack and to gys_tx_qos' credit flags, as at the top
// level. +test=rst_tvalid runs the reset-entry check of one VC slave alone (below). Prints
// TEST PASSED
// when every test of the seed has passed; any failed check prints TEST FAILED
// with its reason and ends the run (tx_log).
module tb_tx_path #(
    parameter int unsigned CONFIG = 0
);
  localparam int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[CONFIG];
  localparam int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[CONFIG];
  localparam int unsigned ROW_W = 64 * NUM_LANES;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned MSG_W = gys_pkg::MSG_MAX_SLOTS * gys_pkg::SLOT_W;
  localparam int unsigned HALF_PERIOD = 5;

  tx_path_if vif ();

  // Unit-sized views of the bundle
  logic [NUM_VCS-1:0][ROW_W-1:0] s_tdata;
  logic [NUM_VCS-1:0][ROW_W/8-1:0] s_tkeep;
  logic [NUM_VCS-1:0] s_tready;
  logic [NUM_VCS-1:0] frame_err_sticky;
  logic [NUM_VCS-1:0] evt_msg;
  logic [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0] evt_msg_slots;
  logic [NUM_VCS-1:0] evt_credit_stall;
  logic [NUM_VCS-1:0] evt_token_empty;
  logic [NUM_VCS-1:0] evt_frame_err;
  logic [NUM_VCS-1:0] evt_inj_poison;
  logic [NUM_VCS-1:0] credit_consume;
  logic [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0] credit_consume_slots;
  gys_pkg::credit_t [NUM_VCS-1:0] credit_avail;
  logic [ROW_W-1:0] row_data;

  for (genvar v = 0; v < NV; v++) begin : g_vc
    if (v < NUM_VCS) begin : g_used
      assign s_tdata[v] = vif.s_tdata[v][ROW_W-1:0];
      assign s_tkeep[v] = vif.s_tkeep[v][ROW_W/8-1:0];
      assign credit_avail[v] = vif.credit_avail[v];
      assign vif.s_tready[v] = s_tready[v];
      assign vif.frame_err_sticky[v] = frame_err_sticky[v];
      assign vif.evt_msg[v] = evt_msg[v];
      assign vif.evt_msg_slots[v] = evt_msg_slots[v];
      assign vif.evt_credit_stall[v] = evt_credit_stall[v];
      assign vif.evt_token_empty[v] = evt_token_empty[v];
      assign vif.evt_frame_err[v] = evt_frame_err[v];
      assign vif.evt_inj_poison[v] = evt_inj_poison[v];
      assign vif.credit_consume[v] = credit_consume[v];
      assign vif.credit_consume_slots[v] = credit_consume_slots[v];
    end else begin : g_unused
      assign vif.s_tready[v] = 1'b0;
      assign vif.frame_err_sticky[v] = 1'b0;
      assign vif.evt_msg[v] = 1'b0;
      assign vif.evt_msg_slots[v] = '0;
      assign vif.evt_credit_stall[v] = 1'b0;
      assign vif.evt_token_empty[v] = 1'b0;
      assign vif.evt_frame_err[v] = 1'b0;
      assign vif.evt_inj_poison[v] = 1'b0;
      assign vif.credit_consume[v] = 1'b0;
      assign vif.credit_consume_slots[v] = '0;
    end
  end
  assign vif.row_data = gys_pkg::MAX_ROW_W'(row_data);

  initial vif.clk = 1'b0;
  always #(HALF_PERIOD) vif.clk = ~vif.clk;

  gys_tx_qos #(
      .NUM_VCS(NUM_VCS),
      .ROW_W  (ROW_W)
  ) u_qos (
      .i_clk                 (vif.clk),
      .i_rst_n               (vif.rst_n),
      .i_link_rst_n          (vif.link_rst_n),
      .i_s_tvalid            (vif.s_tvalid[NUM_VCS-1:0]),
      .o_s_tready            (s_tready),
      .i_s_tdata             (s_tdata),
      .i_s_tkeep             (s_tkeep),
      .i_s_tlast             (vif.s_tlast[NUM_VCS-1:0]),
      .i_s_tuser             (vif.s_tuser[NUM_VCS-1:0]),
      .i_cfg                 (vif.qos_cfg),
      .i_credit_avail        (credit_avail),
      .o_credit_consume      (credit_consume),
      .o_credit_consume_slots(credit_consume_slots),
      .o_msg_valid           (vif.msg_valid),
      .i_msg_ready           (vif.msg_ready),
      .o_msg_vc              (vif.msg_vc),
      .o_msg_slots           (vif.msg_slots),
      .o_msg_poison          (vif.msg_poison),
      .o_msg_data            (vif.msg_data),
      .i_inj_poison          (vif.inj_poison[NUM_VCS-1:0]),
      .o_evt_inj_poison      (evt_inj_poison),
      .i_frame_err_clr       (vif.frame_err_clr[NUM_VCS-1:0]),
      .o_frame_err_sticky    (frame_err_sticky),
      .o_evt_msg             (evt_msg),
      .o_evt_msg_slots       (evt_msg_slots),
      .o_evt_credit_stall    (evt_credit_stall),
      .o_evt_token_empty     (evt_token_empty),
      .o_evt_frame_err       (evt_frame_err)
  );

  gys_flit_pack #(
      .ROW_W  (ROW_W),
      .NUM_VCS(NUM_VCS)
  ) u_pack (
      .i_clk             (vif.clk),
      .i_rst_n           (vif.link_rst_n),
      .i_cfg             (vif.pack_cfg),
      .i_fec_mode        (vif.fec_mode),
      .i_msg_valid       (vif.msg_valid),
      .o_msg_ready       (vif.msg_ready),
      .i_msg_vc          (vif.msg_vc),
      .i_msg_slots       (vif.msg_slots),
      .i_msg_poison      (vif.msg_poison),
      .i_msg_data        (vif.msg_data),
      .o_row_valid       (vif.row_valid),
      .i_row_ready       (vif.row_ready),
      .o_row_data        (row_data),
      .o_row_last        (vif.row_last),
      .o_evt_flit        (vif.evt_flit),
      .o_evt_flit_timeout(vif.evt_flit_timeout)
  );

  // ---------------------------------------------------------------------------------------
  // Reset entry at the pins (+test=rst_tvalid): one VC slave as at the top level, its reset
  // the block reset input through gys_rst_sync, with the pin check gys_c2c_port_chk on the
  // unsynchronized input. AXI4-Stream lets the source drop TVALID in the cycle the reset
  // asserts, also with a beat waiting (TREADY low): no assertion may fire.
  // ---------------------------------------------------------------------------------------
  logic               rr_rst_n;  // block reset input, unsynchronized
  logic               rr_rst_sync_n;
  logic               rr_tvalid;
  logic               rr_tready;
  logic [  ROW_W-1:0] rr_tdata;
  logic [ROW_W/8-1:0] rr_tkeep;
  logic               rr_q_valid;
  logic               unused_rr;

  gys_rst_sync u_rr_rst_sync (
      .i_clk  (vif.clk),
      .i_rst_n(rr_rst_n),
      .o_rst_n(rr_rst_sync_n)
  );

  gys_tx_qos_ingress #(
      .ROW_W (ROW_W),
      .QDEPTH(1)
  ) u_rr_ingress (
      .i_clk             (vif.clk),
      .i_rst_n           (rr_rst_sync_n),
      .i_s_tvalid        (rr_tvalid),
      .o_s_tready        (rr_tready),
      .i_s_tdata         (rr_tdata),
      .i_s_tkeep         (rr_tkeep),
      .i_s_tlast         (1'b1),
      .i_s_tuser         (1'b0),
      .o_q_valid         (rr_q_valid),
      .i_q_ready         (1'b0),
      .i_q_commit        (1'b0),
      .i_q_rewind        (1'b0),
      .o_q_data          (),
      .o_q_slots         (),
      .o_q_poison        (),
      .o_push            (),
      .o_push_slots      (),
      .i_inj_poison      (1'b0),
      .o_evt_inj_poison  (),
      .i_frame_err_clr   (1'b0),
      .o_frame_err_sticky(),
      .o_evt_frame_err   ()
  );

  gys_c2c_port_chk #(
      .DATA_W(ROW_W)
  ) u_rr_chk (
      .i_clk      (vif.clk),
      .i_rst_n    (rr_rst_n),
      .i_rst_dom_n(rr_rst_sync_n),
      .i_tvalid   (rr_tvalid),
      .i_tready   (rr_tready),
      .i_tdata    (rr_tdata),
      .i_tkeep    (rr_tkeep),
      .i_tlast    (1'b1),
      .i_tuser    (1'b0)
  );

  assign unused_rr = rr_q_valid;

  initial begin
    rr_rst_n  = 1'b0;
    rr_tvalid = 1'b0;
    rr_tdata  = '0;
    rr_tkeep  = '1;
  end

  task automatic rst_tvalid_test();
    int unsigned waited;
    repeat (4) @(negedge vif.clk);
    rr_rst_n = 1'b1;
    repeat (6) @(negedge vif.clk);
    if (rr_tready !== 1'b1)
      tx_log::fail("rst_tvalid: TREADY low after the reset with an empty queue");
    // One whole beat is one message: the first fills the queue of one, the second waits.
    rr_tvalid = 1'b1;
    rr_tdata  = ROW_W'(64'h0123_4567_89AB_CDEF);
    @(negedge vif.clk);
    rr_tdata = ROW_W'(64'hFEDC_BA98_7654_3210);
    waited   = 0;
    repeat (5) begin
      @(negedge vif.clk);
      if (rr_tready === 1'b0) waited++;
    end
    if (waited != 5) tx_log::fail("rst_tvalid: the second beat was not kept waiting");
    // Reset input and TVALID fall together, between two clock edges (one cycle).
    rr_rst_n  = 1'b0;
    rr_tvalid = 1'b0;
    repeat (8) @(negedge vif.clk);
    if (rr_rst_sync_n !== 1'b0) tx_log::fail("rst_tvalid: the synchronized reset did not follow");
    rr_rst_n = 1'b1;
    repeat (6) @(negedge vif.clk);
    if (rr_tready !== 1'b1) tx_log::fail("rst_tvalid: TREADY low after the second reset");
    $display("INFO rst_tvalid: TVALID dropped with the reset input while a beat waited");
  endtask

  initial begin
    tx_env env;
    tx_test test;
    int unsigned seed;
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("test=%s", name) && (name == "rst_tvalid")) begin
      rst_tvalid_test();
      $display("TEST PASSED");
      $finish;
    end
    env  = new(vif, CONFIG);
    test = new(env);
    test.run();
    $display("TEST PASSED");
    $finish;
  end
endmodule
