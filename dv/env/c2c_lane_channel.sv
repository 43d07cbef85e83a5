// c2c_lane_channel: lane model for one direction, between one gys_c2c's PHY transmit ports and
// the other's PHY receive ports. Per physical lane: a bit delay (skew) of the 66-bit stream, the
// receive clock recovered from the far end's transmit lane clock (so the receiving end sees
// the far end's ppm offset against its own lane clock), pair inversion, random and one-shot bit
// errors, and lane death (garbage, no signal detect). Words are sent header bit 0 first.
// Block-aware faults: each lane's stream is descrambled as it enters (the far end's transmit
// words are block-aligned), so the model can corrupt every AM of a lane, the data flit of a
// given SEQ (its original and its replays) or a NACK flit, and it marks the AM and SKIP blocks
// as they leave, to count SKIP blocks that leave in the block time of another lane's AM.
// A corruption flips scrambled payload bit 0 or 5 of the block: the descrambler's copies
// (39 and 58 bits later) stay inside the same block, so exactly that block is hit.
// Each flit header seen on logical lane 0 also feeds the link-layer view of c2c_lane_if
// (flit kinds, new and resent SEQs, the receiver of the protocol page); every fault the view
// cannot place in a flit is counted there.
`timescale 1ps / 1fs
module c2c_lane_channel #(
    parameter int unsigned NUM_PHY = 9,
    parameter int unsigned MAX_SKEW_WORDS = 100,
    parameter real TX_HALF_PERIOD_PS = 1280.0
) (
    // Far end's transmit side
    input  logic                           i_tx_clk,
    input  logic       [NUM_PHY-1:0][63:0] i_tx_data,
    input  logic       [NUM_PHY-1:0][ 1:0] i_tx_hdr,
    // Controls
           c2c_lane_if                     ctl,
    // This end's receive side
    output logic       [NUM_PHY-1:0]       o_rx_clk,
    output logic       [NUM_PHY-1:0]       o_rx_valid,
    output logic       [NUM_PHY-1:0][63:0] o_rx_data,
    output logic       [NUM_PHY-1:0][ 1:0] o_rx_hdr,
    output logic       [NUM_PHY-1:0]       o_sig_det
);
  localparam int unsigned WORD_W = 66;
  localparam int unsigned HIST_W = WORD_W * (MAX_SKEW_WORDS + 1);
  localparam int unsigned SCR_ST_W = 58;
  localparam int unsigned SCR_TAP = 39;
  localparam int unsigned CLS_DEPTH = 128;  // above MAX_SKEW_WORDS + 1
  localparam int unsigned FLIT_BLKS = 32;  // blocks of a flit over all logical lanes
  typedef enum logic [1:0] {
    CLS_OTHER = 2'd0,
    CLS_AM    = 2'd1,
    CLS_SKIP  = 2'd2
  } cls_e;

  logic [NUM_PHY-1:0] out_am;  // the block leaving in this block time is an AM
  logic [NUM_PHY-1:0] out_skip;  // ... a SKIP

  // SKIP blocks leaving together with another lane's AM, per lane (the AM lanes are the
  // lanes carrying logical lanes: only they send AMs), and the cycle of the last AM and SKIP
  // of each lane. Registered flags of every lane are compared here, one edge after the lanes
  // set them.
  always @(posedge i_tx_clk) begin
    ctl.cycle++;
    for (int p = 0; p < int'(NUM_PHY); p++) begin
      logic [NUM_PHY-1:0] others;
      others = out_am;
      others[p] = 1'b0;
      if (out_am[p]) ctl.last_am[p] = ctl.cycle;
      if (out_skip[p]) begin
        ctl.last_skip[p] = ctl.cycle;
        if (others != '0) begin
          ctl.skip_at_am[p]++;
          ctl.last_skip_at_am[p] = ctl.cycle;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PHY; p++) begin : g_lane
    logic [HIST_W-1:0] hist;
    logic [WORD_W-1:0] word;
    logic rx_clk;
    logic [SCR_ST_W-1:0] dsc_st;  // last scrambled payload bits entering, for the descrambler
    cls_e cls_buf[CLS_DEPTH];  // class of each block entering, by entry count
    int unsigned cls_wr;
    // Flit grid of the lane, from its last AM: logical lane, width code, block time.
    logic grid_ok;
    logic [gys_pkg::LANE_ID_W-1:0] grid_lane;
    logic [1:0] grid_width;
    int unsigned grid_bt;
    logic am_o;
    logic skip_o;

    assign out_am[p]   = am_o;
    assign out_skip[p] = skip_o;

    initial begin
      am_o = 1'b0;
      skip_o = 1'b0;
      hist = '0;
      rx_clk = 1'b0;
      dsc_st = '0;
      cls_wr = 0;
      grid_ok = 1'b0;
      grid_lane = '0;
      grid_width = '0;
      grid_bt = 0;
      foreach (cls_buf[i]) cls_buf[i] = CLS_OTHER;
    end

    // Recovered clock: the transmit clock, half a period and a lane-dependent phase later, so
    // the receiver samples each word in the middle of its bit time.
    always @(i_tx_clk) begin
      rx_clk <= #(TX_HALF_PERIOD_PS + 13.0 * p) i_tx_clk;
    end
    assign o_rx_clk[p] = rx_clk;

    always @(posedge i_tx_clk) begin
      logic [WORD_W-1:0] w;
      int unsigned k;
      int unsigned nflip;
      logic [WORD_W-1:0] raw;
      logic [SCR_ST_W+63:0] ext;
      logic [63:0] d;
      cls_e cls;
      bit hit;
      raw = {i_tx_data[p], i_tx_hdr[p]};
      // Descramble the entering block (x^58+x^39+1, self-synchronizing).
      ext = {raw[WORD_W-1:2], dsc_st};
      // d[i] = s[i] ^ s[i-39] ^ s[i-58], with ext[58 + i] = s[i]
      d = ext[SCR_ST_W+:64] ^ ext[SCR_ST_W-SCR_TAP+:64] ^ ext[0+:64];
      dsc_st = ext[64+:SCR_ST_W];
      cls = CLS_OTHER;
      if (raw[1:0] == gys_pkg::SH_CTRL) begin
        if ((d[7:0] == gys_pkg::BT_AM) && (d[63:32] == gys_pkg::AM_PATTERN)) begin
          cls = CLS_AM;
          grid_ok = 1'b1;
          grid_lane = d[11:8];
          grid_width = d[15:14];
          grid_bt = 0;
          // Logical lane 0 moves with a retrain: the last lane to name it carries it
          if (d[11:8] == '0) begin
            ctl.carries_lane0 = '0;
            ctl.carries_lane0[p] = 1'b1;
            ctl.data_mode = 1'b1;
          end
          if (ctl.am_corrupt[p]) begin
            raw[2] ^= 1'b1;
            ctl.am_corrupted[p]++;
            ctl.faults_untracked++;
          end
        end else if (d[7:0] == gys_pkg::BT_SKIP) begin
          cls = CLS_SKIP;
        end else begin
          grid_ok = 1'b0;
          // Training or lane idle on the lane of logical lane 0 after data mode: the
          // transmitter retrains or takes a link reset.
          if (ctl.data_mode && ctl.carries_lane0[p]) begin
            ctl.trainings_seen++;
            if (!ctl.link_active) ctl.trainings_idle++;
            ctl.after_training = 1'b1;
            ctl.data_mode = 1'b0;
          end
        end
      end else if ((raw[1:0] == gys_pkg::SH_DATA) && grid_ok) begin
        // Row block 0 of a flit (flit bits 0..63, the header) is logical lane 0's block in the
        // flit's first block time.
        if ((grid_lane == '0) && (grid_bt == 0)) begin
          ctl.flits_seen++;
          ctl.last_flit_type = (d[3:0] != gys_pkg::FTYPE_CTRL) ? int'(d[3:0]) : 16 + int'(d[7:4]);
          hit = 1'b0;
          if (d[3:0] != gys_pkg::FTYPE_CTRL) begin
            ctl.data_flits_seen++;
            if ((ctl.corrupt_seq_cnt != 0) && (int'(d[14:5]) == ctl.corrupt_seq)) begin
              raw[7] ^= 1'b1;
              ctl.corrupt_seq_cnt--;
              ctl.flits_corrupted++;
              hit = 1'b1;
            end
            ctl.data_flit(int'(d[14:5]), hit);
          end else begin
            if ((d[7:4] == gys_pkg::CK_NACK) && (ctl.corrupt_nack_cnt != 0)) begin
              raw[7] ^= 1'b1;
              ctl.corrupt_nack_cnt--;
              ctl.nacks_corrupted++;
              hit = 1'b1;
            end
            ctl.ctrl_flit(int'(d[7:4]), hit);
          end
        end
        grid_bt = (grid_bt + 1) % (FLIT_BLKS >> grid_width);
      end
      cls_buf[cls_wr%CLS_DEPTH] = cls;
      hist = {raw, hist[HIST_W-1:WORD_W]};
      k = ctl.skew_bits[p] + WORD_W * ctl.delay_words;
      if (k > WORD_W * MAX_SKEW_WORDS) k = WORD_W * MAX_SKEW_WORDS;
      // The block leaving now is the one entered ceil(k / 66) edges ago (its last bit is out).
      cls = cls_buf[(cls_wr+CLS_DEPTH-((k+WORD_W-1)/WORD_W))%CLS_DEPTH];
      cls_wr++;
      am_o   <= (cls == CLS_AM);
      skip_o <= (cls == CLS_SKIP);
      w = hist[HIST_W-WORD_W-k+:WORD_W];
      if (ctl.invert[p]) w = ~w;
      nflip = ctl.flip_req[p];
      ctl.flip_req[p] = 0;
      if ((ctl.ber_ppm[p] != 0) && ($urandom_range(999_999, 0) < ctl.ber_ppm[p] * WORD_W)) begin
        nflip++;
      end
      ctl.faults_untracked += nflip;
      for (int i = 0; i < int'(nflip); i++) begin
        w[$urandom_range(WORD_W-1, 0)] ^= 1'b1;
        ctl.bits_flipped[p]++;
      end
      // A payload bit among the first six of a data block (the header as the receiver reads it
      // after its polarity correction): the descrambler's copies of the error
      // (39 and 58 bits later) stay inside the same block, so exactly one flit is hit.
      if ((ctl.flip_data_req[p] != 0) && ((w[1:0] ^ {2{ctl.invert[p]}}) == gys_pkg::SH_DATA)) begin
        w[2+$urandom_range(5, 0)] ^= 1'b1;
        ctl.flip_data_req[p]--;
        ctl.bits_flipped[p]++;
        ctl.data_block_hits++;
      end
      if (ctl.dead[p]) begin
        w = {$urandom(), $urandom(), 2'($urandom())};
        ctl.faults_untracked++;
      end
      word <= w;
      o_sig_det[p] <= !ctl.dead[p];
      o_rx_valid[p] <= 1'b1;
    end
    assign o_rx_hdr[p]  = word[1:0];
    assign o_rx_data[p] = word[WORD_W-1:2];
  end

endmodule
