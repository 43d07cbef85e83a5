// rx_path_if: signal bundle between the receive-path testbench classes and the two units under
// test (gys_rx_buf feeding gys_credit). Sized for the largest configuration; the top connects
// the low NUM_VCS channels, the low SLOTS_PER_ROW slot positions and the low ROW_W bits.
// Inputs change 1 time unit after a rising edge; the classes sample 2 time units before the
// next rising edge, so a sampled valid/ready pair is the one the units take at that edge.
interface rx_path_if;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;
  localparam int unsigned RW = gys_pkg::MAX_ROW_W;
  localparam int unsigned SPRM = RW / gys_pkg::SLOT_W;
  localparam int unsigned CW = gys_pkg::RX_CNT_W;  // slot-count width to gys_credit

  // Clock, block reset and link reset
  logic clk;
  logic rst_n;
  logic link_rst_n;
  // Tuning values of gys_credit
  gys_pkg::credit_cfg_t credit_cfg;
  // Slot entries from the lane-to-core FIFO (driven by the far-end sender model)
  logic slot_valid;
  logic slot_ready;
  gys_pkg::slot_tag_t [SPRM-1:0] slot_tag;
  logic [SPRM-1:0][gys_pkg::SLOT_W-1:0] slot_data;
  // Fabric egress per VC
  logic [NV-1:0] m_tvalid;
  logic [NV-1:0] m_tready;
  logic [NV-1:0][RW-1:0] m_tdata;
  logic [NV-1:0][RW/8-1:0] m_tkeep;
  logic [NV-1:0] m_tlast;
  logic [NV-1:0] m_tuser;
  // Slot accounting between the two units (monitored)
  logic [NV-1:0][CW-1:0] rcvd_slots;
  logic [NV-1:0][CW-1:0] freed_slots;
  // Receive-buffer events
  logic [NV-1:0] evt_msg_out;
  logic [NV-1:0] evt_overrun;
  logic [NV-1:0] evt_len_err;
  // Sender side of gys_credit: far-end grants and consumption by the arbiter
  logic fe_credit_valid;
  gys_pkg::credit_t [NV-1:0] fe_credit;
  logic [NV-1:0] consume;
  logic [NV-1:0][gys_pkg::MSG_SLOTS_W-1:0] consume_slots;
  gys_pkg::credit_t [NV-1:0] avail;
  // Receiver side of gys_credit: grants and the credit-flit request
  gys_pkg::credit_t [NV-1:0] grant_cum;
  logic credit_flit_req;
  logic credit_flit_sent;
  gys_pkg::credit_t [NV-1:0] credit_sent_cum;  // counts the credit flit carried, with the pulse
  logic [NV-1:0][10:0] held_slots;
  logic evt_credit_flit_req;
endinterface
