// sb_end_if: the signals of one gys_sb under test, apart from its sideband pins.
//
// Function: register-bus target, remote master, parameters, repair, events and injection of
//           one end, driven and sampled by the bench classes at the rising edge of clk.
// Latency:  none.
// Handshakes: as gys_sb's ports.
interface sb_end_if (
    input logic clk
);
  logic                         rst_n;
  logic                         req_valid;
  gys_reg_pkg::reg_req_t        req;
  logic                         rsp_valid;
  gys_reg_pkg::reg_rsp_t        rsp;
  logic                         win_valid;
  gys_reg_pkg::reg_req_t        win_req;
  logic                         win_rsp_valid;
  gys_reg_pkg::reg_rsp_t        win_rsp;
  logic                         rmt_req_valid;
  logic                         rmt_req_ready;
  gys_reg_pkg::reg_req_t        rmt_req;
  logic                         rmt_rsp_valid;
  gys_reg_pkg::reg_rsp_t        rmt_rsp;
  gys_reg_pkg::sb_param_t       local_param;
  gys_reg_pkg::sb_param_t       far_param;
  logic                         far_param_valid;
  logic                         fail_valid;
  logic                   [3:0] fail_lane;
  gys_pkg::lsg_t                fail_lsg;
  logic                         far_fail_valid;
  logic                   [3:0] far_fail_lane;
  gys_pkg::lsg_t                far_fail_lsg;
  gys_reg_pkg::irq_vec_t        irq_raw;
  gys_reg_pkg::irq_vec_t        far_irq_raw;
  logic                         inj_crc;
  gys_reg_pkg::sb_irq_t         irq;
  gys_sb_pkg::sb_evt_t          evt;
endinterface

// sb_wire_if: one direction of the sideband: the sender's pins and the receiver's pins, joined
// by the channel model.
interface sb_wire_if;
  logic tx_clk;
  logic tx_data;
  logic rx_clk;
  logic rx_data;
endinterface
