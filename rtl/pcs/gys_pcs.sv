// gys_pcs: physical coding sublayer of one physical lane.
//
// Function: transmit (lane clock): scrambler, PRBS replacement, polarity (gys_pcs_tx); in
//           near-end loopback the PHY transmit word is all zeros (the far end loses lock).
//           Receive (i_phy_rx_clk, or i_clk in near-end loopback): valid gating, polarity,
//           PRBS checker, block lock, descrambler (gys_pcs_rx), then the elastic buffer into
//           the lane clock with SKIP deletion and repetition (gys_pcs_eb). Receive events are
//           counted exactly into the lane clock (gys_pcs_evt_xing); lock states cross through
//           gys_sync; the PRBS wrong-bit count is kept in the receive clock and crosses as a
//           value (gys_bus_sync), its clear as a toggle (gys_sync). The receive clock comes from
//           gys_clk_mux; loopback changes and the block reset run the receive reset sequence.
// Latency:  transmit 1 lane cycle (i_tx_blk to o_phy_tx). Receive: 2 receive cycles to the
//           buffer write, then 3 to 4 lane cycles plus the buffer fill (see the unit page).
// Handshakes: one transmit block per lane cycle; i_phy_rx_valid marks a receive word;
//           o_rx_blk_valid marks a receive block. Events are single-cycle pulses, lane clock.
module gys_pcs (
    // Lane clock domain: clock and reset
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Lane controls (lane clock)
    input  logic                       i_tx_invert,
    input  logic                       i_rx_invert,
    input  gys_pkg::prbs_mode_e        i_prbs_mode,
    input  logic                       i_prbs_err_inject,
    input  logic                       i_loopback,
    // Error injection (lane clock): flip bit i_inj_bit_idx of the next word sent
    input  logic                       i_inj_bit_flip,
    input  logic                [ 6:0] i_inj_bit_idx,
    // Transmit blocks from gys_mlane (lane clock, before scrambling)
    input  logic                [63:0] i_tx_blk_data,
    input  gys_pkg::sync_hdr_t         i_tx_blk_hdr,
    // PHY transmit (lane clock)
    output logic                [63:0] o_phy_tx_data,
    output gys_pkg::sync_hdr_t         o_phy_tx_hdr,
    // PHY receive (recovered clock)
    input  logic                       i_phy_rx_clk,
    input  logic                       i_phy_rx_valid,
    input  logic                [63:0] i_phy_rx_data,
    input  logic                [ 1:0] i_phy_rx_hdr,
    input  logic                       i_phy_sig_det,
    // Receive blocks to gys_mlane (lane clock, descrambled)
    output logic                       o_rx_blk_valid,
    output logic                [63:0] o_rx_blk_data,
    output gys_pkg::sync_hdr_t         o_rx_blk_hdr,
    // Status and events (lane clock)
    output logic                       o_rx_locked,
    output logic                       o_prbs_locked,
    output logic                       o_evt_hdr_err,
    output logic                       o_evt_lock_gained,
    output logic                       o_evt_lock_lost,
    output logic                       o_evt_skip_ins,
    output logic                       o_evt_skip_del,
    output logic                       o_evt_eb_err,
    output logic                       o_evt_prbs_err,
    output logic                       o_evt_inj_bit_flip,
    // PRBS wrong-bit count and its clear (lane clock): i_prbs_cnt_clr is a single-cycle
    // pulse; o_prbs_cnt_busy is high from the next cycle until o_prbs_cnt is a count taken
    // after the clear reached the receive clock
    input  logic                       i_prbs_cnt_clr,
    output logic                       o_prbs_cnt_busy,
    output logic                [15:0] o_prbs_cnt
);

  localparam int unsigned BLK_W = 64;
  localparam int unsigned HDR_W = 2;
  localparam int unsigned WORD_W = BLK_W + HDR_W;
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned EB_DEPTH = 16;
  localparam int unsigned PRBS_CNT_W = 7;  // wrong bits per word, 0..66
  localparam int unsigned PRBS_PEND_W = 16;  // PRBS error bits waiting to cross
  localparam int unsigned PRBS_TOT_W = 16;  // PRBS wrong-bit count, saturating
  localparam int unsigned CTL_SYNC_W = 2 + $bits(gys_pkg::prbs_mode_e);  // select, invert, mode
  localparam int unsigned STATUS_SYNC_W = 2;  // PRBS lock, block lock
  // Receive reset sequence, lane cycles: the receive domain is held in reset for HOLD_CYC
  // before the switch and SWITCH_CYC after it. The lane side of the crossings (buffer read
  // side, event counters) is reset over the same interval: it enters reset first (the receive
  // reset takes STAGES receive cycles), so it never sees the write pointer jump back, and it
  // leaves reset first, while the receive side still holds its pointers at zero.
  localparam int unsigned HOLD_CYC = 16;
  localparam int unsigned SWITCH_CYC = 16;
  localparam int unsigned LB_CNT_W = 5;

  typedef enum logic [1:0] {
    LB_HOLD   = 2'd0,  // receive reset asserted, old clock selected
    LB_SWITCH = 2'd1,  // receive reset asserted, new select applied
    LB_RUN    = 2'd2   // receive reset released
  } lb_state_e;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((HOLD_CYC > 2 * SYNC_STAGES) && (HOLD_CYC < (1 << LB_CNT_W)) &&
        (SWITCH_CYC < (1 << LB_CNT_W)))) begin : g_bad_param
    $error("gys_pcs: receive reset sequence timers out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  lb_state_e                            lb_state_r;
  lb_state_e                            lb_state_nxt;
  logic                [  LB_CNT_W-1:0] lb_cnt_r;
  logic                [  LB_CNT_W-1:0] lb_cnt_nxt;
  logic                                 lb_sel_r;
  logic                                 lb_sel_nxt;
  logic                                 rx_req_n_r;  // receive reset request, low active
  logic                                 lane_side_rst_n;
  logic                                 rx_rst_req_n;

  logic                                 rx_clk;
  logic                                 rx_rst_n;
  logic                                 rx_loop;
  logic                                 rx_invert;
  gys_pkg::prbs_mode_e                  rx_prbs_mode;
  logic                [           1:0] rx_prbs_mode_raw;
  logic                                 rx_sig_det;

  logic                                 rx_blk_valid;
  logic                [     BLK_W-1:0] rx_blk_data;
  gys_pkg::sync_hdr_t                   rx_blk_hdr;
  logic                                 rx_blk_skip;
  logic                                 rx_locked;
  logic                                 rx_prbs_locked;
  logic                                 rx_evt_hdr_err;
  logic                                 rx_evt_lock_gained;
  logic                                 rx_evt_lock_lost;
  logic                [PRBS_CNT_W-1:0] rx_prbs_err_cnt;
  logic                                 rx_evt_skip_del;
  logic                                 rx_evt_ovf;

  logic                [    WORD_W-1:0] eb_rd_data;
  logic                                 eb_unf;
  logic                                 ovf_pulse;
  logic                                 eb_unf_r;

  logic                [     BLK_W-1:0] lb_data;
  gys_pkg::sync_hdr_t                   lb_hdr;

  // ---------------------------------------------------------------------------------------
  // Transmit. The PHY word is muted with the lane-clock loopback select, the same register
  // that drives the receive clock mux: it changes between LB_HOLD and LB_SWITCH, so the PHY
  // sends zeros from the word after the select is set to the word after it is cleared, while
  // the loopback register keeps the stream the receive side takes in loopback.
  // ---------------------------------------------------------------------------------------
  gys_pcs_tx u_tx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tx_invert       (i_tx_invert),
      .i_prbs_mode       (i_prbs_mode),
      .i_prbs_err_inject (i_prbs_err_inject),
      .i_mute            (lb_sel_r),
      .i_inj_bit_flip    (i_inj_bit_flip),
      .i_inj_bit_idx     (i_inj_bit_idx),
      .o_evt_inj_bit_flip(o_evt_inj_bit_flip),
      .i_blk_data        (i_tx_blk_data),
      .i_blk_hdr         (i_tx_blk_hdr),
      .o_lb_data         (lb_data),
      .o_lb_hdr          (lb_hdr),
      .o_phy_tx_data     (o_phy_tx_data),
      .o_phy_tx_hdr      (o_phy_tx_hdr)
  );

  // ---------------------------------------------------------------------------------------
  // Receive reset sequence and loopback clock switch (lane clock). The select changes only
  // while the receive domain is in reset and stays stable well beyond the mux switch time.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_lb
    lb_state_nxt = lb_state_r;
    lb_cnt_nxt   = lb_cnt_r;
    lb_sel_nxt   = lb_sel_r;
    unique case (lb_state_r)
      LB_HOLD: begin
        lb_cnt_nxt = lb_cnt_r + LB_CNT_W'(1);
        if (lb_cnt_r == LB_CNT_W'(HOLD_CYC - 1)) begin
          lb_state_nxt = LB_SWITCH;
          lb_cnt_nxt   = '0;
          lb_sel_nxt   = i_loopback;
        end
      end
      LB_SWITCH: begin
        lb_cnt_nxt = lb_cnt_r + LB_CNT_W'(1);
        if (lb_cnt_r == LB_CNT_W'(SWITCH_CYC - 1)) begin
          lb_state_nxt = LB_RUN;
          lb_cnt_nxt   = '0;
        end
      end
      LB_RUN: begin
        if (i_loopback != lb_sel_r) begin
          lb_state_nxt = LB_HOLD;
          lb_cnt_nxt   = '0;
        end
      end
      default: begin
        lb_state_nxt = LB_HOLD;
        lb_cnt_nxt   = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_state_r <= LB_HOLD;
      lb_cnt_r   <= '0;
      lb_sel_r   <= 1'b0;
      rx_req_n_r <= 1'b0;
    end else begin
      lb_state_r <= lb_state_nxt;
      lb_cnt_r   <= lb_cnt_nxt;
      lb_sel_r   <= lb_sel_nxt;
      rx_req_n_r <= (lb_state_nxt == LB_RUN);
    end
  end

  // The receive reset request and the lane-side reset of the crossings are the same level
  // (see the sequence timers above). Both AND inputs are lane-clock registers or the
  // synchronized lane reset and never move in opposite directions in one cycle, so the level
  // has no glitch; the AND with i_rst_n makes it known from the first cycle of the block reset.
  assign rx_rst_req_n    = i_rst_n && rx_req_n_r;
  assign lane_side_rst_n = rx_rst_req_n;

  gys_clk_mux u_rx_clk_mux (
      .i_clk0 (i_phy_rx_clk),
      .i_clk1 (i_clk),
      .i_rst_n(i_rst_n),
      .i_sel  (lb_sel_r),
      .o_clk  (rx_clk)
  );

  gys_rst_sync #(
      .STAGES(SYNC_STAGES)
  ) u_rx_rst_sync (
      .i_clk  (rx_clk),
      .i_rst_n(rx_rst_req_n),
      .o_rst_n(rx_rst_n)
  );

  // ---------------------------------------------------------------------------------------
  // Controls into the receive clock: quasi-static levels (they change while the receive
  // domain is in reset, or rarely under software control)
  // ---------------------------------------------------------------------------------------
  gys_sync #(
      .WIDTH    (CTL_SYNC_W),
      .STAGES   (SYNC_STAGES),
      .RESET_VAL('0)
  ) u_rx_ctl_sync (
      .i_clk  (rx_clk),
      .i_rst_n(rx_rst_n),
      .i_d    ({lb_sel_r, i_rx_invert, i_prbs_mode}),
      .o_q    ({rx_loop, rx_invert, rx_prbs_mode_raw})
  );

  assign rx_prbs_mode = gys_pkg::prbs_mode_e'(rx_prbs_mode_raw);

  gys_sync #(
      .WIDTH    (1),
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b0)
  ) u_sig_det_sync (
      .i_clk  (rx_clk),
      .i_rst_n(rx_rst_n),
      .i_d    (i_phy_sig_det),
      .o_q    (rx_sig_det)
  );

  // ---------------------------------------------------------------------------------------
  // Receive front end (receive clock)
  // ---------------------------------------------------------------------------------------
  gys_pcs_rx u_rx (
      .i_clk            (rx_clk),
      .i_rst_n          (rx_rst_n),
      .i_loop           (rx_loop),
      .i_invert         (rx_invert),
      .i_sig_det        (rx_sig_det),
      .i_prbs_mode      (rx_prbs_mode),
      .i_phy_valid      (i_phy_rx_valid),
      .i_phy_data       (i_phy_rx_data),
      .i_phy_hdr        (i_phy_rx_hdr),
      .i_lb_data        (lb_data),
      .i_lb_hdr         (lb_hdr),
      .o_blk_valid      (rx_blk_valid),
      .o_blk_data       (rx_blk_data),
      .o_blk_hdr        (rx_blk_hdr),
      .o_blk_skip       (rx_blk_skip),
      .o_locked         (rx_locked),
      .o_prbs_locked    (rx_prbs_locked),
      .o_evt_hdr_err    (rx_evt_hdr_err),
      .o_evt_lock_gained(rx_evt_lock_gained),
      .o_evt_lock_lost  (rx_evt_lock_lost),
      .o_prbs_err_cnt   (rx_prbs_err_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Elastic buffer
  // ---------------------------------------------------------------------------------------
  gys_pcs_eb #(
      .WIDTH (WORD_W),
      .DEPTH (EB_DEPTH),
      .STAGES(SYNC_STAGES)
  ) u_eb (
      .i_wr_clk     (rx_clk),
      .i_wr_rst_n   (rx_rst_n),
      .i_wr_valid   (rx_blk_valid),
      .i_wr_data    ({rx_blk_data, rx_blk_hdr}),
      .i_wr_skip    (rx_blk_skip),
      .o_wr_skip_del(rx_evt_skip_del),
      .o_wr_ovf     (rx_evt_ovf),
      .i_rd_clk     (i_clk),
      .i_rd_rst_n   (lane_side_rst_n),
      .i_rd_err_en  (o_rx_locked),
      .o_rd_valid   (o_rx_blk_valid),
      .o_rd_data    (eb_rd_data),
      .o_rd_skip_ins(o_evt_skip_ins),
      .o_rd_unf     (eb_unf)
  );

  assign o_rx_blk_data = eb_rd_data[WORD_W-1:HDR_W];
  assign o_rx_blk_hdr  = gys_pkg::sync_hdr_t'(eb_rd_data[HDR_W-1:0]);

  // ---------------------------------------------------------------------------------------
  // Status and events into the lane clock
  // ---------------------------------------------------------------------------------------
  gys_sync #(
      .WIDTH    (STATUS_SYNC_W),
      .STAGES   (SYNC_STAGES),
      .RESET_VAL('0)
  ) u_status_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({rx_prbs_locked, rx_locked}),
      .o_q    ({o_prbs_locked, o_rx_locked})
  );

  gys_pcs_evt_xing u_xing_hdr_err (
      .i_src_clk  (rx_clk),
      .i_src_rst_n(rx_rst_n),
      .i_src_add  (rx_evt_hdr_err),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(lane_side_rst_n),
      .i_dst_stall(1'b0),
      .o_dst_pulse(o_evt_hdr_err)
  );

  gys_pcs_evt_xing u_xing_lock_gained (
      .i_src_clk  (rx_clk),
      .i_src_rst_n(rx_rst_n),
      .i_src_add  (rx_evt_lock_gained),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(lane_side_rst_n),
      .i_dst_stall(1'b0),
      .o_dst_pulse(o_evt_lock_gained)
  );

  gys_pcs_evt_xing u_xing_lock_lost (
      .i_src_clk  (rx_clk),
      .i_src_rst_n(rx_rst_n),
      .i_src_add  (rx_evt_lock_lost),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(lane_side_rst_n),
      .i_dst_stall(1'b0),
      .o_dst_pulse(o_evt_lock_lost)
  );

  gys_pcs_evt_xing u_xing_skip_del (
      .i_src_clk  (rx_clk),
      .i_src_rst_n(rx_rst_n),
      .i_src_add  (rx_evt_skip_del),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(lane_side_rst_n),
      .i_dst_stall(1'b0),
      .o_dst_pulse(o_evt_skip_del)
  );

  // Overflow (receive clock) and underflow (lane clock) share o_evt_eb_err: the underflow is
  // delayed one cycle and the crossed overflow waits one cycle when an underflow takes the
  // output, so neither is lost.
  gys_pcs_evt_xing u_xing_ovf (
      .i_src_clk  (rx_clk),
      .i_src_rst_n(rx_rst_n),
      .i_src_add  (rx_evt_ovf),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(lane_side_rst_n),
      .i_dst_stall(eb_unf),
      .o_dst_pulse(ovf_pulse)
  );

  always_ff @(posedge i_clk) begin
    if (!lane_side_rst_n) begin
      eb_unf_r <= 1'b0;
    end else begin
      eb_unf_r <= eb_unf;
    end
  end

  assign o_evt_eb_err = ovf_pulse || eb_unf_r;

  gys_pcs_evt_xing #(
      .ADD_W (PRBS_CNT_W),
      .PEND_W(PRBS_PEND_W)
  ) u_xing_prbs_err (
      .i_src_clk  (rx_clk),
      .i_src_rst_n(rx_rst_n),
      .i_src_add  (rx_prbs_err_cnt),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(lane_side_rst_n),
      .i_dst_stall(1'b0),
      .o_dst_pulse(o_evt_prbs_err)
  );

  // ---------------------------------------------------------------------------------------
  // PRBS wrong-bit count. The event crossing above gives one pulse per lane cycle (the event
  // counters); a word may carry 66 wrong bits, so the count itself is kept in the receive clock
  // and crosses as a value, at most one round trip of u_prbs_snap old. Its clear crosses the
  // other way as a toggle and acts in the receive clock, so no wrong bit found before the clear
  // reached it is counted after it. The receive side's copy of the toggle crosses back with the
  // count: the lane side is busy until the count it shows carries the toggle of its last clear.
  // Both sides restart from zero with the receive reset sequence.
  // ---------------------------------------------------------------------------------------
  typedef logic [PRBS_TOT_W-1:0] prbs_tot_t;

  localparam prbs_tot_t PRBS_TOT_MAX = '1;

  logic      clr_pend_r;  // lane clock: a clear waits for the previous one
  logic      clr_pend_nxt;
  logic      clr_tog_r;  // lane clock: toggled at each clear handed over
  logic      clr_give;
  logic      rx_clr_tog;  // receive clock: the lane toggle, synchronized
  logic      rx_clr;  // receive clock: the clear strobe
  prbs_tot_t rx_tot_r;  // receive clock: wrong bits since the clear or reset
  prbs_tot_t rx_tot_nxt;
  logic      rx_tog_r;  // receive clock: the toggle of the last clear applied
  logic      snap_ready;
  logic      snap_valid;
  prbs_tot_t snap_tot;
  logic      snap_tog;
  logic      unused_snap;

  // A clear is handed over once the count shown carries the toggle of the previous one, so
  // the receive clock sees every change of the toggle (changes a full round trip apart).
  assign clr_give = clr_pend_r && (snap_tog == clr_tog_r);

  always_comb begin : c_clr_pend
    clr_pend_nxt = i_prbs_cnt_clr || (clr_pend_r && !clr_give);
  end

  always_ff @(posedge i_clk) begin
    if (!lane_side_rst_n) begin
      clr_pend_r <= 1'b0;
      clr_tog_r  <= 1'b0;
    end else begin
      clr_pend_r <= clr_pend_nxt;
      clr_tog_r  <= clr_tog_r ^ clr_give;
    end
  end

  // The toggle is a level held for a round trip, so a gys_sync carries it; the receive side
  // has no check that would need its first cycles after power-up to be known.
  gys_sync #(
      .WIDTH    (1),
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b0)
  ) u_prbs_clr_sync (
      .i_clk  (rx_clk),
      .i_rst_n(rx_rst_n),
      .i_d    (clr_tog_r),
      .o_q    (rx_clr_tog)
  );

  assign rx_clr = rx_clr_tog ^ rx_tog_r;

  // The word checked in the clear cycle counts after the clear.
  always_comb begin : c_rx_tot
    logic [PRBS_TOT_W:0] sum;
    sum = {1'b0, (rx_clr ? prbs_tot_t'(0) : rx_tot_r)} + (PRBS_TOT_W + 1)'(rx_prbs_err_cnt);
    rx_tot_nxt = (sum > (PRBS_TOT_W + 1)'(PRBS_TOT_MAX)) ? PRBS_TOT_MAX : sum[PRBS_TOT_W-1:0];
  end

  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      rx_tot_r <= '0;
      rx_tog_r <= 1'b0;
    end else begin
      rx_tot_r <= rx_tot_nxt;
      rx_tog_r <= rx_clr_tog;
    end
  end

  gys_bus_sync #(
      .WIDTH (PRBS_TOT_W + 1),
      .STAGES(SYNC_STAGES)
  ) u_prbs_snap (
      .i_src_clk  (rx_clk),
      .i_src_rst_n(rx_rst_n),
      .i_src_valid(1'b1),
      .o_src_ready(snap_ready),
      .i_src_data ({rx_tog_r, rx_tot_r}),
      .i_dst_clk  (i_clk),
      .i_dst_rst_n(lane_side_rst_n),
      .o_dst_valid(snap_valid),
      .o_dst_data ({snap_tog, snap_tot})
  );

  assign o_prbs_cnt      = snap_tot;
  assign o_prbs_cnt_busy = clr_pend_r || (snap_tog != clr_tog_r);
  assign unused_snap     = ^{snap_ready, snap_valid};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A clear is busy from the next cycle on (the register unit waits for it to fall).
  a_prbs_clr_busy :
  assert property (@(posedge i_clk) disable iff (!lane_side_rst_n)
      i_prbs_cnt_clr |=> o_prbs_cnt_busy)
  else $error("gys_pcs: PRBS count clear not busy");

  a_lb_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lb_state_r inside {LB_HOLD, LB_SWITCH, LB_RUN})
  else $error("gys_pcs: illegal receive reset state");

  // The clock select changes only while the receive domain is held in reset.
  a_sel_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lb_sel_nxt != lb_sel_r) |-> !rx_req_n_r)
  else $error("gys_pcs: receive clock switched out of reset");

  a_eb_err_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ovf_pulse && eb_unf_r))
  else $error("gys_pcs: overflow and underflow events merged");
`endif

endmodule
