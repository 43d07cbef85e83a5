// tx_path_if: signal bundle between the transmit-path testbench classes and the two units
// under test (gys_tx_qos feeding gys_flit_pack). Sized for the largest configuration; the top
// connects the low NUM_VCS channels and the low ROW_W bits. Inputs change 1 time unit after a
// rising edge; the classes sample 2 time units before the next rising edge.
interface tx_path_if;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned RW = gys_pkg::MAX_ROW_W;
  localparam int unsigned MSG_W = gys_pkg::MSG_MAX_SLOTS * gys_pkg::SLOT_W;

  // Clock and the two resets: block reset (gys_tx_qos) and link reset (gys_flit_pack)
  logic clk;
  logic rst_n;
  logic link_rst_n;
  // Fabric ingress per VC
  logic [NV-1:0] s_tvalid;
  logic [NV-1:0] s_tready;
  logic [NV-1:0][RW-1:0] s_tdata;
  logic [NV-1:0][RW/8-1:0] s_tkeep;
  logic [NV-1:0] s_tlast;
  logic [NV-1:0] s_tuser;
  // Tuning values
  gys_pkg::qos_cfg_t qos_cfg;
  gys_pkg::pack_cfg_t pack_cfg;
  logic fec_mode;  // gys_flit_pack i_fec_mode, changed only in a link reset
  // Credit
  gys_pkg::credit_t [NV-1:0] credit_avail;
  logic [NV-1:0] credit_consume;
  logic [NV-1:0][gys_pkg::MSG_SLOTS_W-1:0] credit_consume_slots;
  // Message ports between the two units
  logic [1:0] msg_valid;
  logic msg_ready;
  gys_pkg::vc_t [1:0] msg_vc;
  logic [1:0][gys_pkg::MSG_SLOTS_W-1:0] msg_slots;
  logic [1:0] msg_poison;
  logic [1:0][MSG_W-1:0] msg_data;
  // Status and events of gys_tx_qos
  logic [NV-1:0] frame_err_clr;
  logic [NV-1:0] frame_err_sticky;
  logic [NV-1:0] evt_msg;
  logic [NV-1:0][gys_pkg::MSG_SLOTS_W-1:0] evt_msg_slots;
  logic [NV-1:0] evt_credit_stall;
  logic [NV-1:0] evt_token_empty;
  logic [NV-1:0] evt_frame_err;
  // Poison injection requests and done events of gys_tx_qos
  logic [NV-1:0] inj_poison;
  logic [NV-1:0] evt_inj_poison;
  // Flit-body rows and events of gys_flit_pack
  logic row_valid;
  logic row_ready;
  logic [RW-1:0] row_data;
  logic row_last;
  logic evt_flit;
  logic evt_flit_timeout;
endinterface
