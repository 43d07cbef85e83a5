// gys_sb_phy_rx: sideband receiver: oversampled forwarded clock, deframing, CRC-16 check.
//
// Function:   i_sb_clk and i_sb_data are asynchronous: both pass one gys_sync (the same two
//             stages), and a rising edge of the synchronized clock samples the synchronized
//             data. The transmitter changes data half a sideband period (at least 4 of its core
//             cycles) before that edge, so the data bit is stable in both synchronizers around
//             the sampled edge whatever the phase and frequency of the two core clocks, as
//             long as the forwarded half period covers at least 3 core cycles of this end.
//             The last eight bits equal to the flag 0x7E start a frame at any time. In a frame
//             a 0 after five 1s is dropped (stuffing); a sixth 1 aborts the frame. After 64 kept
//             bits the bit-serial CRC over all of them (body and CRC) must be zero: o_pkt_valid
//             with the 48 body bits, otherwise o_frame_err. An abort is an error as well.
// Latency:    o_pkt_valid 3 core cycles after the rising edge of the packet's last bit.
// Handshakes: o_pkt_valid and o_frame_err are single-cycle strobes, no back-pressure.
module gys_sb_phy_rx (
    // Clock and reset (core)
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Control
    input  logic                          i_enable,
    // Sideband pins (asynchronous)
    input  logic                          i_sb_clk,
    input  logic                          i_sb_data,
    // Received packets
    output logic                          o_pkt_valid,
    output logic [gys_sb_pkg::BODY_W-1:0] o_pkt_body,
    output logic                          o_frame_err
);
  import gys_sb_pkg::*;

  localparam int unsigned CNT_W = 6;  // bits kept in the frame, 0..63
  localparam logic [CNT_W-1:0] CNT_LAST = CNT_W'(PKT_W - 1);
  localparam logic [2:0] RUN_MAX = 3'(STUFF_RUN);

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic [      1:0] pins_s;  // {clock, data} synchronized
  logic             clk_d_r;
  logic             bit_v;  // a rising edge of the forwarded clock: pins_s[0] is a bit
  logic             b;
  logic [      7:0] sh8_r;
  logic [      7:0] sh8_nxt;
  logic             in_frame_r;
  logic             in_frame_nxt;
  logic [      2:0] ones_r;
  logic [      2:0] ones_nxt;
  logic [CNT_W-1:0] cnt_r;
  logic [CNT_W-1:0] cnt_nxt;
  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] crc_nxt;
  logic [PKT_W-1:0] pkt_r;
  logic [PKT_W-1:0] pkt_nxt;
  logic             keep;  // a packet bit kept this cycle
  logic             good_nxt;
  logic             err_nxt;
  logic             good_r;
  logic             err_r;

  // ---------------------------------------------------------------------------------------
  // Synchronizers and edge detection
  // ---------------------------------------------------------------------------------------
  gys_sync #(
      .WIDTH    (2),
      .STAGES   (2),
      .RESET_VAL(2'b01)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({i_sb_clk, i_sb_data}),
      .o_q    (pins_s)
  );

  assign bit_v = i_enable && pins_s[1] && !clk_d_r;
  assign b = pins_s[0];

  // ---------------------------------------------------------------------------------------
  // Deframer
  // ---------------------------------------------------------------------------------------
  assign sh8_nxt = bit_v ? {sh8_r[6:0], b} : sh8_r;

  always_comb begin : c_frame
    in_frame_nxt = in_frame_r;
    ones_nxt = ones_r;
    cnt_nxt = cnt_r;
    crc_nxt = crc_r;
    keep = 1'b0;
    good_nxt = 1'b0;
    err_nxt = 1'b0;
    if (bit_v) begin
      if (sh8_nxt == FLAG) begin
        // A flag cannot occur inside a frame (a sixth 1 aborts first): always a frame start.
        in_frame_nxt = 1'b1;
        ones_nxt = '0;
        cnt_nxt = '0;
        crc_nxt = CRC_PRESET;
      end else if (in_frame_r) begin
        if (ones_r == RUN_MAX) begin
          ones_nxt = '0;
          if (b) begin
            in_frame_nxt = 1'b0;
            err_nxt = 1'b1;
          end
        end else begin
          keep = 1'b1;
          ones_nxt = b ? ones_r + 3'd1 : 3'd0;
          crc_nxt = crc_step(crc_r, b);
          cnt_nxt = cnt_r + CNT_W'(1);
          if (cnt_r == CNT_LAST) begin
            in_frame_nxt = 1'b0;
            good_nxt = (crc_nxt == '0);
            err_nxt = (crc_nxt != '0);
          end
        end
      end
    end
    if (!i_enable) begin
      in_frame_nxt = 1'b0;
    end
  end

  assign pkt_nxt = {pkt_r[PKT_W-2:0], b};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clk_d_r    <= 1'b0;
      sh8_r      <= '1;
      in_frame_r <= 1'b0;
      ones_r     <= '0;
      cnt_r      <= '0;
      crc_r      <= CRC_PRESET;
      good_r     <= 1'b0;
      err_r      <= 1'b0;
    end else begin
      clk_d_r    <= pins_s[1];
      sh8_r      <= sh8_nxt;
      in_frame_r <= in_frame_nxt;
      ones_r     <= ones_nxt;
      cnt_r      <= cnt_nxt;
      crc_r      <= crc_nxt;
      good_r     <= good_nxt;
      err_r      <= err_nxt;
    end
  end

  // Datapath: the packet shift register, enabled by a kept bit, not reset.
  always_ff @(posedge i_clk) begin
    if (keep) begin
      pkt_r <= pkt_nxt;
    end
  end

  assign o_pkt_valid = good_r;
  assign o_pkt_body  = pkt_r[PKT_W-1:CRC_W];
  assign o_frame_err = err_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pkt_valid && o_frame_err))
  else $error("gys_sb_phy_rx: packet both good and in error");

  a_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ones_r <= RUN_MAX)
  else $error("gys_sb_phy_rx: run counter beyond the stuffing limit");
`endif

endmodule
