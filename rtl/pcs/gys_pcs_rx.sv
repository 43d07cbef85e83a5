// gys_pcs_rx: receive front end of one lane, all in the receive clock.
//
// Function: selects the PHY words or the loopback words, gates them with the receive valid,
//           applies the receive polarity and registers them (stage 1); runs the PRBS checker on
//           these raw words; block lock selects the block from the 66-position barrel and the
//           descrambler (x^58+x^39+1, state: the last 58 received scrambled bits) gives the
//           block written into the elastic buffer with its SKIP flag (stage 2: barrel,
//           descrambler and buffer write in one cycle, about 30 gate levels).
// Latency:  1 receive cycle from the word at the input to the block at o_blk_* (combinational
//           from the word register); the buffer write takes the block in that cycle.
// Handshakes: i_phy_valid marks a word (ignored in loopback, where every cycle has one);
//           o_blk_valid marks a block, only while locked. Events are single-cycle pulses.
module gys_pcs_rx (
    // Clock and reset, receive clock
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Controls, synchronized into the receive clock
    input  logic                       i_loop,
    input  logic                       i_invert,
    input  logic                       i_sig_det,
    input  gys_pkg::prbs_mode_e        i_prbs_mode,
    // PHY receive word
    input  logic                       i_phy_valid,
    input  logic                [63:0] i_phy_data,
    input  logic                [ 1:0] i_phy_hdr,
    // Loopback word (transmit loopback register, same clock while looped)
    input  logic                [63:0] i_lb_data,
    input  logic                [ 1:0] i_lb_hdr,
    // Descrambled block to the elastic buffer
    output logic                       o_blk_valid,
    output logic                [63:0] o_blk_data,
    output gys_pkg::sync_hdr_t         o_blk_hdr,
    output logic                       o_blk_skip,
    // Status and events
    output logic                       o_locked,
    output logic                       o_prbs_locked,
    output logic                       o_evt_hdr_err,
    output logic                       o_evt_lock_gained,
    output logic                       o_evt_lock_lost,
    output logic                [ 6:0] o_prbs_err_cnt
);

  localparam int unsigned BLK_W = 64;
  localparam int unsigned HDR_W = 2;
  localparam int unsigned WORD_W = BLK_W + HDR_W;
  localparam int unsigned SCR_ST_W = 58;
  localparam int unsigned SCR_TAP = 39;
  localparam int unsigned BT_W = 8;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                in_valid_r;
  logic                in_valid_nxt;
  logic [  WORD_W-1:0] in_word_r;
  logic [  WORD_W-1:0] in_word_nxt;
  logic                lk_valid;
  logic                lk_load;
  logic [  WORD_W-1:0] lk_blk;
  logic                sig_det_eff;
  logic [SCR_ST_W-1:0] dsc_state_r;
  logic [SCR_ST_W-1:0] dsc_state_nxt;
  logic [   BLK_W-1:0] dsc_data;

  // ---------------------------------------------------------------------------------------
  // Stage 1: source select, valid gating, polarity. Sending order: header bits first.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_in
    if (i_loop) begin
      in_valid_nxt = 1'b1;
      in_word_nxt  = {i_lb_data, i_lb_hdr};
    end else begin
      in_valid_nxt = i_phy_valid;
      in_word_nxt  = {i_phy_data, i_phy_hdr};
    end
    in_word_nxt = in_word_nxt ^ {WORD_W{i_invert}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= in_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_nxt) begin
      in_word_r <= in_word_nxt;
    end
  end

  // The PHY signal detect does not apply to the loopback words.
  assign sig_det_eff = i_sig_det || i_loop;

  // ---------------------------------------------------------------------------------------
  // PRBS checker on the raw words
  // ---------------------------------------------------------------------------------------
  gys_pcs_prbs_chk u_prbs_chk (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_mode   (i_prbs_mode),
      .i_valid  (in_valid_r),
      .i_word   (in_word_r),
      .o_locked (o_prbs_locked),
      .o_err_cnt(o_prbs_err_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 2: block lock and barrel (combinational block out of the word register)
  // ---------------------------------------------------------------------------------------
  gys_pcs_blk_lock u_blk_lock (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sig_det        (sig_det_eff),
      .i_valid          (in_valid_r),
      .i_word           (in_word_r),
      .o_valid          (lk_valid),
      .o_blk            (lk_blk),
      .o_blk_load       (lk_load),
      .o_locked         (o_locked),
      .o_evt_hdr_err    (o_evt_hdr_err),
      .o_evt_lock_gained(o_evt_lock_gained),
      .o_evt_lock_lost  (o_evt_lock_lost)
  );

  // ---------------------------------------------------------------------------------------
  // Descrambler: d = s ^ s[-39] ^ s[-58] over the received scrambled bits, no feedback, so it
  // is one XOR level and resynchronizes within one block after any start.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_descramble
    logic [SCR_ST_W+BLK_W-1:0] ext;
    ext = {lk_blk[WORD_W-1:HDR_W], dsc_state_r};
    for (int unsigned i = 0; i < BLK_W; i++) begin
      dsc_data[i] = ext[SCR_ST_W+i] ^ ext[SCR_ST_W+i-SCR_TAP] ^ ext[i];
    end
    dsc_state_nxt = ext[BLK_W+:SCR_ST_W];
  end

  // Datapath: descrambler state, loaded with every block out of the barrel, also while
  // hunting, so the first block after lock is already descrambled right.
  always_ff @(posedge i_clk) begin
    if (lk_load) begin
      dsc_state_r <= dsc_state_nxt;
    end
  end

  assign o_blk_valid = lk_valid;
  assign o_blk_data  = dsc_data;
  assign o_blk_hdr   = gys_pkg::sync_hdr_t'(lk_blk[HDR_W-1:0]);
  assign o_blk_skip  = (o_blk_hdr == gys_pkg::SH_CTRL) && (dsc_data[BT_W-1:0] == gys_pkg::BT_SKIP);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Checks hold from any register state: the receive-domain reset comes from a synchronizer
  // that holds random values for its first cycles after power-up.
  a_blk_only_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_locked |-> !o_blk_valid)
  else $error("gys_pcs_rx: block passed while unlocked");

  a_loop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loop |=> in_valid_r)
  else $error("gys_pcs_rx: loopback word missing");
`endif

endmodule
