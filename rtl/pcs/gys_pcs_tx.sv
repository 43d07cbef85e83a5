// gys_pcs_tx: transmit side of one lane: scrambler, PRBS generator, polarity.
//
// Function: scrambles the 64 payload bits of each block with x^58+x^39+1 (state: the last 58
//           scrambled bits; the sync header is sent as it is). In PRBS_7 or PRBS_31 mode the
//           whole 66-bit word is replaced by the PRBS stream in sending order (header bit 0,
//           header bit 1, payload bits 0..63); each cycle with i_prbs_err_inject inverts payload
//           bit 0 of the word sent, without touching the generator. i_tx_invert inverts all
//           66 bits. The generator restarts from all ones whenever PRBS is off. Bit-flip
//           injection: a pulse on i_inj_bit_flip arms a one-shot with i_inj_bit_idx (0..65 in
//           sending order); the next word sent has that bit inverted after the scrambler and
//           polarity (an index above 65 flips nothing) and o_evt_inj_bit_flip pulses with it.
//           A pulse while armed merges with the armed injection (its index is ignored).
//           The word goes to the loopback register o_lb_* always, and to the PHY register
//           o_phy_tx_* unless i_mute (near-end loopback) holds that register at all zeros.
// Latency:  1 lane cycle, block in to the o_lb and o_phy_tx registers; a flip is in the word
//           sent two cycles after its pulse, with the event; i_mute acts on the next word.
// Handshakes: none; one block per lane cycle.
module gys_pcs_tx (
    // Clock and reset, lane clock
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Lane controls
    input  logic                       i_tx_invert,
    input  gys_pkg::prbs_mode_e        i_prbs_mode,
    input  logic                       i_prbs_err_inject,
    input  logic                       i_mute,
    // Error injection
    input  logic                       i_inj_bit_flip,
    input  logic                [ 6:0] i_inj_bit_idx,
    output logic                       o_evt_inj_bit_flip,
    // Block from gys_mlane, before scrambling
    input  logic                [63:0] i_blk_data,
    input  gys_pkg::sync_hdr_t         i_blk_hdr,
    // Loopback word (the word sent, also while muted)
    output logic                [63:0] o_lb_data,
    output gys_pkg::sync_hdr_t         o_lb_hdr,
    // PHY transmit word
    output logic                [63:0] o_phy_tx_data,
    output gys_pkg::sync_hdr_t         o_phy_tx_hdr
);

  localparam int unsigned BLK_W = 64;
  localparam int unsigned HDR_W = 2;
  localparam int unsigned WORD_W = BLK_W + HDR_W;
  localparam int unsigned SCR_ST_W = 58;
  localparam int unsigned SCR_TAP = 39;
  localparam int unsigned PRBS_ST_W = 31;
  localparam int unsigned ERR_BIT = HDR_W;  // payload bit 0 in sending order
  localparam logic [SCR_ST_W-1:0] SCR_SEED = '1;
  localparam logic [PRBS_ST_W-1:0] PRBS_SEED = '1;
  // Muted PHY word: header 00 at every bit offset, so no far-end block lock position ever
  // sees a valid header and the far end loses lock.
  localparam logic [WORD_W-1:0] MUTE_WORD = '0;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic [ SCR_ST_W-1:0] scr_state_r;
  logic [ SCR_ST_W-1:0] scr_state_nxt;
  logic [    BLK_W-1:0] scr_data;
  logic [PRBS_ST_W-1:0] prbs_state_r;
  logic [PRBS_ST_W-1:0] prbs_state_nxt;
  logic [PRBS_ST_W-1:0] prbs_step_state;
  logic [   WORD_W-1:0] prbs_word;
  logic [   WORD_W-1:0] tx_word_r;
  logic [   WORD_W-1:0] tx_word_nxt;
  logic [   WORD_W-1:0] phy_word_r;
  logic [   WORD_W-1:0] phy_word_nxt;
  logic                 prbs_on;
  logic                 inj_armed_r;
  logic [          6:0] inj_idx_r;
  logic [   WORD_W-1:0] inj_mask;
  logic                 inj_evt_r;

  assign prbs_on = (i_prbs_mode != gys_pkg::PRBS_OFF);

  // ---------------------------------------------------------------------------------------
  // Scrambler: serial s = d ^ s[-39] ^ s[-58] unrolled over 64 bits. ext holds the previous 58
  // scrambled bits (oldest first) followed by this block's; bit i needs bit i-39 of this
  // block, so the XOR chain is at most two deep.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_scramble
    logic [SCR_ST_W+BLK_W-1:0] ext;
    ext = '0;
    ext[SCR_ST_W-1:0] = scr_state_r;
    for (int unsigned i = 0; i < BLK_W; i++) begin
      ext[SCR_ST_W+i] = i_blk_data[i] ^ ext[SCR_ST_W+i-SCR_TAP] ^ ext[i];
    end
    scr_data      = ext[SCR_ST_W+:BLK_W];
    scr_state_nxt = ext[BLK_W+:SCR_ST_W];
  end

  // ---------------------------------------------------------------------------------------
  // PRBS generator
  // ---------------------------------------------------------------------------------------
  gys_pcs_prbs_step u_prbs_step (
      .i_mode (i_prbs_mode),
      .i_state(prbs_state_r),
      .o_word (prbs_word),
      .o_state(prbs_step_state)
  );

  always_comb begin : c_prbs_state
    prbs_state_nxt = prbs_on ? prbs_step_state : PRBS_SEED;
  end

  // ---------------------------------------------------------------------------------------
  // Word select and polarity. Sending order: bit 0 and 1 the header, bits 2..65 the payload.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_word
    if (prbs_on) begin
      tx_word_nxt = prbs_word;
      tx_word_nxt[ERR_BIT] = prbs_word[ERR_BIT] ^ i_prbs_err_inject;
    end else begin
      tx_word_nxt = {scr_data, i_blk_hdr};
    end
    tx_word_nxt = tx_word_nxt ^ {WORD_W{i_tx_invert}} ^ inj_mask;
  end

  // The mute select is a lane-clock register, so the PHY word switches between the stream
  // and the mute word at a word boundary; the loopback register keeps the stream.
  always_comb begin : c_phy_word
    phy_word_nxt = i_mute ? MUTE_WORD : tx_word_nxt;
  end

  // ---------------------------------------------------------------------------------------
  // Bit-flip injection: armed by the pulse, done by the next word
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_inj_mask
    for (int unsigned b = 0; b < WORD_W; b++) begin
      inj_mask[b] = inj_armed_r && (inj_idx_r == 7'(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_armed_r <= 1'b0;
      inj_evt_r   <= 1'b0;
    end else begin
      inj_armed_r <= i_inj_bit_flip && !inj_armed_r;
      inj_evt_r   <= inj_armed_r;
    end
  end

  // Datapath: the index of the pulse that arms the one-shot.
  always_ff @(posedge i_clk) begin
    if (i_inj_bit_flip && !inj_armed_r) begin
      inj_idx_r <= i_inj_bit_idx;
    end
  end

  assign o_evt_inj_bit_flip = inj_evt_r;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scr_state_r  <= SCR_SEED;
      prbs_state_r <= PRBS_SEED;
    end else begin
      scr_state_r  <= scr_state_nxt;
      prbs_state_r <= prbs_state_nxt;
    end
  end

  // Datapath: one word every lane cycle.
  always_ff @(posedge i_clk) begin
    tx_word_r  <= tx_word_nxt;
    phy_word_r <= phy_word_nxt;
  end

  assign o_lb_hdr      = gys_pkg::sync_hdr_t'(tx_word_r[HDR_W-1:0]);
  assign o_lb_data     = tx_word_r[WORD_W-1:HDR_W];
  assign o_phy_tx_hdr  = gys_pkg::sync_hdr_t'(phy_word_r[HDR_W-1:0]);
  assign o_phy_tx_data = phy_word_r[WORD_W-1:HDR_W];

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prbs_mode inside {gys_pkg::PRBS_OFF, gys_pkg::PRBS_7, gys_pkg::PRBS_31})
  else $error("gys_pcs_tx: illegal PRBS mode");

  // The one-shot acts on the word after its pulse and gives one event.
  a_inj_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inj_armed_r |=> !inj_armed_r && inj_evt_r)
  else $error("gys_pcs_tx: bit-flip injection not done at the next word");

  // A muted lane sends the mute word only; an unmuted one sends the loopback word.
  a_mute_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phy_word_r == ($past(
      i_mute
  ) ? MUTE_WORD : tx_word_r))
  else $error("gys_pcs_tx: PHY word neither the mute word nor the word sent");

  a_prbs_state_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prbs_state_r != '0)
  else $error("gys_pcs_tx: PRBS generator stuck at zero");

`endif

endmodule
