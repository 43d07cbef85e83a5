// gys_train_fec: FEC negotiation of gys_train: this end's offer, the far end's offer, the mode.
//
// Function: latches the FEC request (FEC_CTRL.REQ) in every cycle of the link reset as this
//           end's offer, sent in every TS (TS1F/TS2F). The mode of the link is decided when the
//           receive map is latched (the TS2 numbering is consistent), as long as the lanes have
//           not been up since the link reset: FEC on when this end offers it and every physical
//           lane of the receive map received the far end's offer in its last good TS (a TS2:
//           a lane of the map has 16 identical TS2 in a row). The mode is therefore known
//           before this end sends its first data block and before its deskew gives the first
//           row, so every flit of the link is sent and received in one mode at both ends. From
//           the first lanes up on it holds (a retrain keeps it); the link reset clears it. The
//           far end's offer on the lanes of the map is published at each lanes up (zero until
//           the first one).
// Latency:  outputs are registers: the offer one cycle after a link reset cycle, the mode one
//           cycle after the receive-map latch, the far end's offer one cycle after lanes up.
// Handshakes: none; i_rx_latch is a single-cycle strobe, the other inputs are levels.
module gys_train_fec #(
    parameter int unsigned NUM_LANES = 8
) (
    // Clock and reset, lane clock
    input  logic               i_clk,
    input  logic               i_rst_n,
    // From the link state machine: link reset (S_RESET), receive-map latch, lanes up
    input  logic               i_link_reset,
    input  logic               i_rx_latch,
    input  logic               i_lanes_up,
    // FEC request (link-reset field)
    input  logic               i_fec_req,
    // Receive map being latched (physical lanes), and the FEC offer of each lane's last good TS
    input  logic [NUM_LANES:0] i_rxm_used,
    input  logic [NUM_LANES:0] i_lane_fec,
    // Negotiation results
    output logic               o_fec_offer,     // this end's offer, to gys_mlane's TS
    output logic               o_fec_mode,      // FEC mode of the link
    output logic               o_fec_far_offer  // the far end's offer on the lanes in use
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES) && gys_cfg_pkg::is_pow2(
          NUM_LANES
      ))) begin : g_bad_param
    $error("gys_train_fec: NUM_LANES must be a power of two in 2..MAX_LANES");
  end

  // ---------------------------------------------------------------------------------------
  // The far end's offer on the lanes of the receive map: every one of them must carry it.
  // ---------------------------------------------------------------------------------------
  logic far_all;

  assign far_all = (i_rxm_used != '0) && ((i_rxm_used & ~i_lane_fec) == '0);

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  logic offer_r;
  logic offer_nxt;
  logic up_seen_r;  // the lanes have been up since the link reset: the mode holds
  logic up_seen_nxt;
  logic mode_r;
  logic mode_nxt;
  logic far_lat_r;  // far end's offer at the last receive-map latch
  logic far_lat_nxt;
  logic far_r;
  logic far_nxt;

  always_comb begin : c_offer
    offer_nxt = i_link_reset ? i_fec_req : offer_r;
  end

  // Until the first lanes up after a link reset every latch decides again: the link layer has
  // sent nothing yet, so an attempt that restarts after its latch may change the mode.
  always_comb begin : c_mode
    up_seen_nxt = up_seen_r;
    mode_nxt    = mode_r;
    if (i_link_reset) begin
      up_seen_nxt = 1'b0;
      mode_nxt    = 1'b0;
    end else begin
      if (i_lanes_up) begin
        up_seen_nxt = 1'b1;
      end
      if (i_rx_latch && !up_seen_r) begin
        mode_nxt = offer_r && far_all;
      end
    end
  end

  always_comb begin : c_far
    far_lat_nxt = i_rx_latch ? far_all : far_lat_r;
    far_nxt     = i_lanes_up ? far_lat_r : far_r;
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r   <= 1'b0;
      up_seen_r <= 1'b0;
      mode_r    <= 1'b0;
      far_lat_r <= 1'b0;
      far_r     <= 1'b0;
    end else begin
      offer_r   <= offer_nxt;
      up_seen_r <= up_seen_nxt;
      mode_r    <= mode_nxt;
      far_lat_r <= far_lat_nxt;
      far_r     <= far_nxt;
    end
  end

  assign o_fec_offer     = offer_r;
  assign o_fec_mode      = mode_r;
  assign o_fec_far_offer = far_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The offer changes only after a link reset cycle.
  a_offer_lr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      offer_r
  ) |-> $past(
      i_link_reset
  ))
  else $error("gys_train_fec: offer changed outside the link reset");

  // The mode needs this end's offer, and changes only at the link reset or at a receive-map
  // latch before the first lanes up.
  a_mode_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r |-> offer_r)
  else $error("gys_train_fec: FEC mode without this end's offer");

  a_mode_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      mode_r
  ) |-> $past(
      i_link_reset || (i_rx_latch && !up_seen_r)
  ))
  else $error("gys_train_fec: FEC mode changed outside the link reset and the first training");

  // The mode holds while the lanes are up.
  a_mode_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lanes_up && $past(
      i_lanes_up
  ) |-> $stable(
      mode_r
  ))
  else $error("gys_train_fec: FEC mode changed while the lanes are up");

  // The receive map is latched while the lanes are down.
  a_latch_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_latch |-> !i_lanes_up)
  else $error("gys_train_fec: receive map latched with the lanes up");

  // A latched receive map holds at least one lane, so the far end's offer is defined.
  a_latch_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_latch |-> (i_rxm_used != '0))
  else $error("gys_train_fec: receive map latched without a lane");
`endif

endmodule
