// gys_sb_pkg: packet format, framing constants and CRC-16 step of the sideband (gys_sb).
//
// Function: the 64-bit packet (sent most significant bit first): [63:60] type, [59:57]
//           sequence number, [56:54] acknowledge (next sequence number expected), [53:16]
//           payload, [15:0] CRC-16-CCITT (polynomial 0x1021, preset 0xFFFF, no final XOR,
//           over bits [63:16] most significant first). Types with type[3:2] != 0 are
//           sequenced (acknowledged and resent); ACK, SYNC and SYNC_ACK are not. Payload
//           field positions of every type; the frame flag 0x7E; the CRC step function.
// Latency:  none (types, constants and functions only).
// Handshakes: none.
package gys_sb_pkg;

  localparam int unsigned PKT_W = 64;
  localparam int unsigned CRC_W = 16;
  localparam int unsigned BODY_W = PKT_W - CRC_W;  // fields covered by the CRC
  localparam int unsigned TYPE_W = 4;
  localparam int unsigned SEQ_W = 3;  // sequence numbers modulo 8
  localparam int unsigned PAY_W = 38;
  localparam int unsigned WIN = 4;  // packets outstanding at most (half the sequence space)
  localparam int unsigned WIN_W = $clog2(WIN + 1);
  localparam int unsigned TAG_W = 4;  // remote-access tag
  localparam int unsigned LANE_W = 4;
  localparam int unsigned STUFF_RUN = 5;  // a 0 is inserted after five 1s inside a packet
  localparam logic [7:0] FLAG = 8'h7E;  // frame start; idle is a steady 1
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_PRESET = 16'hFFFF;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [PAY_W-1:0] pay_t;
  typedef logic [TAG_W-1:0] tag_t;

  typedef enum logic [TYPE_W-1:0] {
    T_ACK        = 4'd0,   // acknowledge only
    T_SYNC       = 4'd1,   // restart the receiver's sequence; payload [0] R: restart yours too
    T_SYNC_ACK   = 4'd2,   // answer to SYNC
    T_RSVD3      = 4'd3,   // reserved, not sequenced, ignored
    T_KEEPALIVE  = 4'd4,   // empty, sent when idle so that a dead far end is found
    T_PARAM0     = 4'd5,   // lanes, width, identity, ready, request
    T_PARAM1     = 4'd6,   // AM and SKIP intervals: completes a parameter set
    T_REPAIR     = 4'd7,   // [3:0] far end's transmit physical lane that failed here
    T_REPAIR_ACK = 4'd8,   // [3:0] lane of the repair request delivered
    T_EVENT      = 4'd9,   // [31:0] irq_vec_t: raw interrupt causes of the sender
    T_RD_REQ     = 4'd10,  // [3:0] tag, [16:4] word address
    T_WR_REQ     = 4'd11,  // [3:0] tag, [16:4] word address, [20:17] byte enables
    T_WR_DATA    = 4'd12,  // [3:0] tag, [35:4] write data (follows its WR_REQ)
    T_RD_RSP     = 4'd13,  // [3:0] tag, [4] err, [36:5] read data
    T_WR_ACK     = 4'd14,  // [3:0] tag, [4] err
    T_RSVD15     = 4'd15   // reserved, sequenced, ignored
  } ptype_e;

  typedef struct packed {
    ptype_e ptype;
    pay_t   pay;
  } msg_t;

  // Payload field positions
  localparam int unsigned P_TAG = 0;  // [3:0]
  localparam int unsigned P_ADDR = 4;  // [16:4] word address (byte address bits 14:2)
  localparam int unsigned P_ADDR_W = 13;
  localparam int unsigned P_STRB = 17;  // [20:17]
  localparam int unsigned P_WDATA = 4;  // [35:4]
  localparam int unsigned P_ERR = 4;
  localparam int unsigned P_RDATA = 5;  // [36:5]
  localparam int unsigned P_SYNC_R = 0;
  localparam int unsigned P_LANE = 0;  // [3:0]
  localparam int unsigned P_LSG = 4;  // REPAIR: [11:4] the sender's lane-state generation
  localparam int unsigned P_PARAM_REQ = 21;  // PARAM0 [21]: please send yours

  // Sideband events (core clock, single-cycle pulses), given to evt_core at the top level.
  typedef struct packed {
    logic tx_pkt;     // packet sent (first sending or resend)
    logic rx_pkt;     // CRC-good packet received
    logic crc_err;    // frame dropped: bad CRC, aborted or cut short
    logic retry;      // sequenced packet resent
    logic timeout;    // retransmit timer expired
    logic down;       // retry limit reached
    logic dup;        // duplicate packet discarded
    logic rmt_req;    // far-end register access served here
    logic inj_crc;    // injected CRC error applied
    logic repair_tx;  // repair request sent
    logic repair_rx;  // repair request received
  } sb_evt_t;

  function automatic logic is_seq(ptype_e t);
    return t >= T_KEEPALIVE;
  endfunction

  // One CRC step: the register after shifting in bit d, most significant bit first.
  function automatic logic [CRC_W-1:0] crc_step(logic [CRC_W-1:0] c, logic d);
    logic fb;
    fb = c[CRC_W-1] ^ d;
    return {c[CRC_W-2:0], 1'b0} ^ (fb ? CRC_POLY : '0);
  endfunction

endpackage
