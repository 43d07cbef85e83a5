// c2c_end_gl_probes: the probes of c2c_end (dv/top/c2c) when u_dut is the TESTCHIP netlist
// (make gl, GYS_GL defined). Included inside c2c_end.
//
// The netlist is flat; each flop is named after the register it holds (hierarchical instance
// path, register, bit), or after the unit's output port when the register drives one
// directly. Each GYS_GL_FLOP line below names one probed register: the vector declared here,
// its names in the RTL (register|output port) and its width. dv/gl/gl_probes reads these
// lines and writes c2c_end_gl_flops.svh, one assignment per bit from the flop's output in the
// netlist (it fails when a bit has no flop). The probes are then formed from the vectors as
// the RTL forms them. Probes that only the lane-repair and race tests read (widths,
// lane failures, training state, SKIP deletions) are tied off: those tests do not run at gate
// level.
//
// GYS_GL_FLOP gl_lanes_up u_phy.u_train.u_fsm.lanes_up_r|u_phy.u_train.u_fsm.o_lanes_up 1
// GYS_GL_FLOP gl_rcvd_seen1 u_link.u_replay.rcvd_seen1_r 1
// GYS_GL_FLOP gl_sent_seen1 u_link.u_replay.sent_seen1_r 1
// GYS_GL_FLOP gl_credit_avail u_fabric.u_credit.u_tx.avail_r|u_fabric.u_credit.u_tx.o_avail 22
// GYS_GL_FLOP gl_grant u_fabric.u_credit.u_rx.g_r|u_fabric.u_credit.u_rx.o_grant_cum 22
// GYS_GL_FLOP gl_evt_replay u_link.u_replay.evt_replay_r|u_link.u_replay.o_evt_replay 1
// GYS_GL_FLOP gl_evt_rflit u_link.u_replay.evt_replay_flit_r|u_link.u_replay.o_evt_replay_flit 1
// GYS_GL_FLOP gl_evt_timer u_link.u_replay.evt_timer_r|u_link.u_replay.o_evt_timer_expiry 1
// GYS_GL_FLOP gl_evt_nack_sent u_link.u_replay.evt_nack_sent_r|u_link.u_replay.o_evt_nack_sent 1
// GYS_GL_FLOP gl_evt_nack_rcvd u_link.u_replay.evt_nack_rcvd_r|u_link.u_replay.o_evt_nack_rcvd 1
// GYS_GL_FLOP gl_evt_tx_data u_link.u_replay.evt_tx_data_r|u_link.u_replay.o_evt_tx_data 1
// GYS_GL_FLOP gl_replay_active u_link.u_replay.replay_active_r 1
// GYS_GL_FLOP gl_ack_seq u_link.u_replay.ack_r 10
// GYS_GL_FLOP gl_next_seq u_link.u_replay.sent_r 10
// GYS_GL_FLOP gl_evt_crc_err u_link.u_rx_check.evt_crc_err_r|u_link.u_rx_check.o_evt_crc_err 1
// GYS_GL_FLOP gl_evt_dup u_link.u_rx_check.evt_dup_r|u_link.u_rx_check.o_evt_dup 1
// GYS_GL_FLOP gl_evt_retrain u_phy.u_train.u_fsm.evt_retrain_r|u_phy.u_train.u_fsm.o_evt_retrain 1

localparam int unsigned GL_VCS = 2;  // CFG_TESTCHIP, the netlist's configuration
localparam int unsigned GL_CREDIT_W = gys_pkg::CREDIT_W;

logic [0:0] gl_lanes_up;
logic [0:0] gl_rcvd_seen1;
logic [0:0] gl_sent_seen1;
logic [GL_VCS*GL_CREDIT_W-1:0] gl_credit_avail;  // flat, as the netlist numbers the bits
logic [GL_VCS*GL_CREDIT_W-1:0] gl_grant;  // flat, as the netlist numbers the bits
logic [0:0] gl_evt_replay;
logic [0:0] gl_evt_rflit;
logic [0:0] gl_evt_timer;
logic [0:0] gl_evt_nack_sent;
logic [0:0] gl_evt_nack_rcvd;
logic [0:0] gl_evt_tx_data;
logic [0:0] gl_replay_active;
logic [gys_pkg::SEQ_W-1:0] gl_ack_seq;
logic [gys_pkg::SEQ_W-1:0] gl_next_seq;
logic [0:0] gl_evt_crc_err;
logic [0:0] gl_evt_dup;
logic [0:0] gl_evt_retrain;

`include "c2c_end_gl_flops.svh"

assign probe.lanes_up = gl_lanes_up[0];
assign probe.init_done = gl_rcvd_seen1[0] && gl_sent_seen1[0];
assign probe.retrain = 1'b0;
assign probe.evt_replay = gl_evt_replay[0];
assign probe.evt_replay_flit = gl_evt_rflit[0];
assign probe.evt_timer = gl_evt_timer[0];
assign probe.evt_nack_sent = gl_evt_nack_sent[0];
assign probe.evt_crc_err = gl_evt_crc_err[0];
assign probe.evt_dup = gl_evt_dup[0];
assign probe.evt_retrain = gl_evt_retrain[0];
assign probe.evt_nack_rcvd = gl_evt_nack_rcvd[0];
assign probe.evt_tx_data = gl_evt_tx_data[0];
assign probe.replay_active = gl_replay_active[0];
assign probe.ack_seq = gl_ack_seq;
assign probe.next_seq = gl_next_seq;
for (genvar v = 0; v < MAX_VCS; v++) begin : g_gl_probe
  if (v < GL_VCS) begin : g_on
    // The sender's available credit, gys_credit_tx's register of (R - C) mod 2048.
    assign probe.credit_avail[v] = gl_credit_avail[v*GL_CREDIT_W+:GL_CREDIT_W];
    assign probe.grant_cum[v] = gl_grant[v*GL_CREDIT_W+:GL_CREDIT_W];
  end else begin : g_off
    assign probe.credit_avail[v] = '0;
    assign probe.grant_cum[v] = '0;
  end
end
assign probe.tx_width = '0;
assign probe.rx_width = '0;
assign probe.lane_failed = '0;
assign probe.lane_fail_reason = '0;
assign probe.train_state = '0;
assign probe.skip_del = '0;
