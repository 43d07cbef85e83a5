// regs_if: every port of gys_regs at the largest configuration (MAX_VCS VCs, MAX_PHY lanes),
// with the three clocks and the resets the bench drives. tb_regs connects the configuration's
// slices.
interface regs_if;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned NP = gys_reg_pkg::MAX_PHY;

  logic clk_apb;
  logic clk_core;
  logic clk_lane;
  logic rst_apb_n;
  logic rst_core_n;
  logic rst_lane_n;
  logic link_rst_core_n;
  logic link_rst_lane_n;
  // APB4
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  // Register bus targets
  logic dbg_req_valid;
  gys_reg_pkg::reg_req_t dbg_req;
  logic dbg_rsp_valid;
  gys_reg_pkg::reg_rsp_t dbg_rsp;
  logic sb_req_valid;
  gys_reg_pkg::reg_req_t sb_req;
  logic sb_rsp_valid;
  gys_reg_pkg::reg_rsp_t sb_rsp;
  logic win_req_valid;
  gys_reg_pkg::reg_req_t win_req;
  logic win_rsp_valid;
  gys_reg_pkg::reg_rsp_t win_rsp;
  // Remote port
  logic rmt_req_valid;
  logic rmt_req_ready;
  gys_reg_pkg::reg_req_t rmt_req;
  logic rmt_rsp_valid;
  gys_reg_pkg::reg_rsp_t rmt_rsp;
  // Tuning values
  gys_pkg::qos_cfg_t qos_cfg;
  gys_pkg::pack_cfg_t pack_cfg;
  gys_pkg::credit_cfg_t credit_cfg;
  logic ts_wrap;
  gys_pkg::replay_cfg_t replay_cfg;
  gys_pkg::lane_cfg_t lane_cfg;
  // Receive mode: lane domain, core domain
  gys_pkg::rx_mode_e rx_mode;
  logic cut_thru;
  // Status
  gys_reg_pkg::lane_status_t lane_status;
  gys_reg_pkg::core_status_t core_status;
  logic [NV-1:0] frame_err_clr;
  // Controls
  logic sw_retrain;
  logic clear_failed;
  logic [NP-1:0] force_fail;
  logic link_disable;
  // Events and causes
  gys_evt_pkg::evt_lane_t evt_lane;
  gys_evt_pkg::evt_core_t evt_core;
  gys_reg_pkg::dbg_irq_t dbg_irq;
  gys_reg_pkg::sb_irq_t sb_irq;
  // Injection hooks
  logic inj_flit_crc;
  logic inj_seq;
  logic inj_ack_drop;
  logic inj_nack_drop;
  logic [NP-1:0] inj_bit_flip;
  logic [6:0] inj_bit;
  logic [NP-1:0] inj_prbs_err;
  logic inj_fec;
  logic [2:0] inj_fec_lane;
  logic [7:0] inj_fec_pos;
  logic [4:0] inj_fec_count;
  logic [7:0] inj_fec_val;
  logic [NV-1:0] inj_poison;
  logic inj_sb_crc;
  // Interrupts
  logic irq_err;
  logic irq_link;
  logic irq_dbg;
  gys_reg_pkg::irq_vec_t irq_raw;
  // Bench targets: controls and what they saw
  logic win_hold;  // the window target keeps its answer until cleared
  int unsigned dbg_reqs;
  int unsigned sb_reqs;
  int unsigned win_reqs;
  gys_reg_pkg::reg_req_t dbg_last;
  gys_reg_pkg::reg_req_t sb_last;
  gys_reg_pkg::reg_req_t win_last;
endinterface
