// gys_train_fec: FEC negotiation of gys_train: this end's offer, the far end's offer, the mode.
//
// Function: latches the FEC request (FEC_CTRL.REQ) in every cycle of the link reset as this
//           end's offer, sent in every TS (TS1F/TS2F). The mode is decided at each receive-map
//           latch (TS2 numbering consistent) until the lanes have been up since the link reset:
//           FEC on when this end offers it and every lane of the map had the far end's offer in
//           its last good TS (a TS2), so it is set before this end's first data block and first
//           received row. It then holds through retrains until the link reset clears it. At a
//           latch after that (a retrain), a far-end offer on the map that differs from the one
//           the mode was decided with asks for a link reset (o_fec_reset): the far end passed a
//           link reset with a new offer, and both ends must decide again with the same offers.
//           The far end's offer on the map is published at each lanes up (zero until the first).
// Latency:  outputs are registers: the offer one cycle after a link reset cycle, the mode and
//           o_fec_reset one cycle after the receive-map latch, the far end's offer one cycle
//           after lanes up.
// Handshakes: none; i_rx_latch is a single-cycle strobe, the other inputs are levels;
//           o_fec_reset is a single-cycle pulse.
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
    output logic               o_fec_offer,      // this end's offer, to gys_mlane's TS
    output logic               o_fec_mode,       // FEC mode of the link
    output logic               o_fec_far_offer,  // the far end's offer on the lanes in use
    // Link reset request to the state machine: the far end's offer changed in a retrain
    output logic               o_fec_reset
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
  logic far_dec_r;  // far end's offer at the latch that decided the mode
  logic far_dec_nxt;
  logic fec_rst_r;
  logic fec_rst_nxt;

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

  // The far end's offer changes only at its link reset, which this end sees as a retrain (and
  // the link layer's far-reset indication, which leaves this unit alone). A latch after the
  // first lanes up with another far-end offer than the deciding one therefore means the far
  // end decides with a new offer while this end holds the old mode: this end takes a link
  // reset too, and its next training decides again. The request is registered (one cycle
  // after the latch, in S_TS2_DONE): the lanes are then still in TS2, so neither end has sent
  // or taken a data block in the attempt, and the far end, still in its first training after
  // its link reset, decides again at its next latch as well.
  always_comb begin : c_fec_rst
    far_dec_nxt = far_dec_r;
    fec_rst_nxt = 1'b0;
    if (i_link_reset) begin
      far_dec_nxt = 1'b0;
    end else if (i_rx_latch && !up_seen_r) begin
      far_dec_nxt = far_all;
    end else if (i_rx_latch) begin
      fec_rst_nxt = (far_all != far_dec_r);
    end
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
      far_dec_r <= 1'b0;
      fec_rst_r <= 1'b0;
    end else begin
      offer_r   <= offer_nxt;
      up_seen_r <= up_seen_nxt;
      mode_r    <= mode_nxt;
      far_lat_r <= far_lat_nxt;
      far_r     <= far_nxt;
      far_dec_r <= far_dec_nxt;
      fec_rst_r <= fec_rst_nxt;
    end
  end

  assign o_fec_offer     = offer_r;
  assign o_fec_mode      = mode_r;
  assign o_fec_far_offer = far_r;
  assign o_fec_reset     = fec_rst_r;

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

  // A link reset request follows a latch after the first lanes up whose far-end offer differs
  // from the deciding one, and only such a latch; the mode is then one the far end did not
  // decide with, and the request reaches the state machine before any data mode.
  a_reset_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fec_reset == $past(
      i_rx_latch && up_seen_r && !i_link_reset && (far_all != far_dec_r)
  ))
  else $error("gys_train_fec: link reset request without a changed far-end offer");

  a_reset_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fec_reset |-> !i_lanes_up && !$past(
      o_fec_reset
  ))
  else $error("gys_train_fec: link reset request with the lanes up or longer than a cycle");

  // The deciding far-end offer is the one the mode was taken with.
  a_dec_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r |-> far_dec_r)
  else $error("gys_train_fec: FEC mode without the far end's deciding offer");

  // A latched receive map holds at least one lane, so the far end's offer is defined.
  a_latch_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_latch |-> (i_rxm_used != '0))
  else $error("gys_train_fec: receive map latched without a lane");
`endif

endmodule
