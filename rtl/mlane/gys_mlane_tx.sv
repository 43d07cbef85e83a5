// gys_mlane_tx: transmit side of the lanes: block-time sequencer, striper, AM, SKIP, TS.
//
// Function: one block per physical lane per lane cycle. A sequencer decides one cycle ahead
//           what every lane sends in the next block time: a SKIP on all lanes (modes other
//           than off) every skip_interval blocks, and for the lanes in data mode an AM on
//           entering data mode and then at the first flit boundary after am_interval data
//           blocks (a SKIP due with an AM follows right after it), otherwise a data block.
//           Data block times stripe the rows from gys_replay over the W = 2^width logical
//           lanes: flit block j on logical lane j mod W, logical lane l on physical lane
//           i_tx_map[l]. At a flit boundary without a row offered the null idle flit is sent
//           (its line form in FEC mode, gys_fec_pkg). TS1/TS2 (TS1F/TS2F with i_fec_offer) and
//           LIDLE per physical lane; off: constant LIDLE, LTX_WAIT (failed, waiting for the
//           far end): constant wait LIDLE (lane-off code LOFF_WAIT). BIP-8 per logical lane.
// Latency:  1 lane cycle, row transfer to o_tx_blk registers (first block of the row).
// Handshakes: o_row_ready (a register, masked when no lane is in data mode) pulls one row in
//           each block time that starts a row (every 2^(log2 NUM_LANES - width) data block
//           times), once i_row_valid was seen at the flit boundary; a transfer is
//           i_row_valid && o_row_ready. A row missing inside a flit (the link layer drops the
//           flit in progress when its lanes go down) is sent as zeros: the far end's CRC
//           rejects the cut flit.
module gys_mlane_tx #(
    parameter int unsigned NUM_LANES = 8,
    parameter logic [7:0]  CFG_ID    = 8'h77
) (
    // Clock and reset, lane clock
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    // Tuning values
    input  logic               [                15:0]                         i_am_interval,
    input  logic               [                15:0]                         i_skip_interval,
    // Lane control from gys_train
    input  gys_pkg::ltx_mode_e [         NUM_LANES:0]                         i_tx_mode,
    input  gys_pkg::width_e                                                   i_tx_width,
    input  logic               [       NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] i_tx_map,
    input  logic               [         NUM_LANES:0][gys_pkg::LANE_ID_W-1:0] i_tx_ts_log_lane,
    input  logic               [gys_pkg::MAX_PHY-1:0]                         i_tx_ts_rx_good,
    input  gys_pkg::lsg_t                                                     i_tx_ts_lsg,
    // FEC from gys_train: offer FEC in every TS (level), FEC mode of the link (level)
    input  logic                                                              i_fec_offer,
    input  logic                                                              i_fec_mode,
    // Rows from gys_replay
    input  logic                                                              i_row_valid,
    output logic                                                              o_row_ready,
    input  logic               [    64*NUM_LANES-1:0]                         i_row_data,
    input  logic                                                              i_row_first,
    // Blocks to gys_pcs, before scrambling
    output logic               [         NUM_LANES:0][                  63:0] o_tx_blk_data,
    output gys_pkg::sync_hdr_t [         NUM_LANES:0]                         o_tx_blk_hdr
);

  import gys_pkg::*;

  localparam int unsigned NUM_PHY = NUM_LANES + 1;
  localparam int unsigned BLK_W = 64;
  localparam int unsigned BIP_W = 8;
  localparam int unsigned BLK_PER_FLIT = 32;
  localparam int unsigned BT_W = $clog2(BLK_PER_FLIT);
  localparam int unsigned LOG_LANES = $clog2(NUM_LANES);
  localparam int unsigned SUB_W = (LOG_LANES > 0) ? LOG_LANES : 1;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned CRC_IN_BLK = 32;  // CRC in the high half of the last flit block
  localparam width_e MAX_WIDTH = width_e'(LOG_LANES);
  localparam int unsigned WIDTH_CODES = 4;  // x1, x2, x4, x8

  typedef logic [BLK_W-1:0] blk_t;
  typedef logic [BT_W-1:0] bt_t;
  typedef logic [SUB_W-1:0] sub_t;
  typedef logic [CNT_W-1:0] cnt_t;

  typedef enum logic [1:0] {
    SLOT_NONE = 2'd0,  // no lane in data mode
    SLOT_AM   = 2'd1,  // AM on the data lanes
    SLOT_SKIP = 2'd2,  // SKIP on every lane not off or waiting
    SLOT_DATA = 2'd3   // a data block time of the current flit
  } slot_e;

  localparam blk_t LIDLE_BLK = blk_t'(BT_LIDLE);
  localparam blk_t SKIP_BLK = blk_t'(BT_SKIP);
  localparam blk_t NULL_LAST_BLK = {NULL_FLIT_CRC, {CRC_IN_BLK{1'b0}}};
  // Null idle flit in FEC mode, line form: bytes 0..235 zero, then the CRC field and the parity
  // (FEC page). Blocks 29 to 31 of the flit are the only ones that are not zero.
  localparam logic [FLIT_W-1:0] NULL_FEC_FLIT = {
    gys_fec_pkg::FEC_NULL_TAIL, {(8 * gys_fec_pkg::FEC_CRC_BYTE) {1'b0}}
  };

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES) &&
        ((NUM_LANES & (NUM_LANES - 1)) == 0))) begin : g_bad_param
    $error("gys_mlane_tx: NUM_LANES must be a power of two from 2 to MAX_LANES");
  end
  // The TS and AM formats fill the block payload exactly (lane format page).
  if (($bits(ts_blk_t) != $bits(blk_t)) || ($bits(am_blk_t) != $bits(blk_t))) begin : g_bad_fmt
    $error("gys_mlane_tx: TS or AM format is not one block payload");
  end

  // Last block time of a flit and block times per row, at width code w.
  function automatic bt_t bt_last(width_e w);
    return bt_t'((BLK_PER_FLIT >> w) - 1);
  endfunction

  function automatic sub_t sub_mask(width_e w);
    return sub_t'((NUM_LANES >> w) - 1);
  endfunction

  // TS block type: TS1 or TS2, the FEC kind while this end offers FEC.
  function automatic btype_e ts_btype(logic ts2, logic fec);
    if (ts2) return fec ? BT_TS2F : BT_TS2;
    return fec ? BT_TS1F : BT_TS1;
  endfunction

  function automatic cnt_t sat_inc(cnt_t c);
    return (c == '1) ? c : c + cnt_t'(1);
  endfunction

  function automatic logic [BIP_W-1:0] bip_fold(blk_t b);
    logic [BIP_W-1:0] f;
    f = '0;
    for (int unsigned k = 0; k < BLK_W / BIP_W; k++) begin
      f = f ^ b[BIP_W*k+:BIP_W];
    end
    return f;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                                     data_on;
  width_e                                   tx_width_lim;
  logic                                     skip_due;
  logic                                     am_due;
  slot_e                                    slot_r;
  slot_e                                    slot_nxt;
  bt_t                                      slot_bt_r;
  bt_t                                      slot_bt_nxt;
  sub_t                                     slot_sub;
  sub_t                                     sub_nxt;
  bt_t                                      nx_bt_r;  // block time of the next data slot
  bt_t                                      nx_bt_nxt;
  logic                                     grp_run_r;
  width_e                                   grp_w_r;
  width_e                                   grp_w_nxt;
  cnt_t                                     skip_cnt_r;
  cnt_t                                     skip_cnt_nxt;
  cnt_t                                     am_cnt_r;
  cnt_t                                     am_cnt_nxt;
  logic                                     null_r;
  logic                                     null_cur;
  logic                                     row_ready_nxt;
  logic                                     row_ready_r;
  logic                                     row_take;
  blk_t      [NUM_LANES-1:0]                row_r;
  blk_t      [NUM_LANES-1:0]                cur_row;
  blk_t      [NUM_LANES-1:0]                data_blk;
  blk_t      [NUM_LANES-1:0]                grp_blk;
  sync_hdr_t [NUM_LANES-1:0]                grp_hdr;
  logic      [NUM_LANES-1:0]                lane_act;
  logic      [NUM_LANES-1:0][    BIP_W-1:0] bip_r;
  logic      [NUM_LANES-1:0][    BIP_W-1:0] bip_nxt;
  logic      [  NUM_PHY-1:0][NUM_LANES-1:0] phy_hit;
  blk_t      [  NUM_PHY-1:0]                tx_blk_r;
  blk_t      [  NUM_PHY-1:0]                tx_blk_nxt;
  sync_hdr_t [  NUM_PHY-1:0]                tx_hdr_r;
  sync_hdr_t [  NUM_PHY-1:0]                tx_hdr_nxt;

  // ---------------------------------------------------------------------------------------
  // Sequencer: decides the next block time, registered (slot_r is the current one)
  // ---------------------------------------------------------------------------------------
  // The AM interval in whole units of 32 data blocks: the value the TS carry to the far end's
  // deskew (bits below TS_AM_LSB are ignored, so both ends count the same interval).
  logic      [         15:0]                am_int_tx;

  assign am_int_tx = {i_am_interval[15:TS_AM_LSB], TS_AM_LSB'(0)};

  /* verilator lint_off UNUSEDSIGNAL */
  logic am_int_unused;  // bits below TS_AM_LSB: not part of the interval
  assign am_int_unused = ^i_am_interval[TS_AM_LSB-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin : c_on
    data_on = 1'b0;
    for (int unsigned p = 0; p < NUM_PHY; p++) begin
      data_on |= (i_tx_mode[p] == LTX_DATA);
    end
    skip_due = (i_skip_interval != '0) && (skip_cnt_r >= i_skip_interval);
    am_due   = (am_int_tx != '0) && (am_cnt_r >= am_int_tx);
  end

  // Widths beyond the configuration are clamped (and flagged by an assertion).
  if (LOG_LANES < WIDTH_CODES - 1) begin : g_width_clamp
    assign tx_width_lim = (i_tx_width > MAX_WIDTH) ? MAX_WIDTH : i_tx_width;
  end else begin : g_width_full
    assign tx_width_lim = i_tx_width;
  end

  always_comb begin : c_slot
    grp_w_nxt   = grp_w_r;
    slot_bt_nxt = slot_bt_r;
    nx_bt_nxt   = nx_bt_r;
    am_cnt_nxt  = am_cnt_r;
    if (data_on && !grp_run_r) begin
      slot_nxt  = SLOT_AM;  // entering data mode
      grp_w_nxt = tx_width_lim;
    end else if (data_on && (nx_bt_r == '0) && am_due) begin
      slot_nxt = SLOT_AM;
    end else if (skip_due) begin
      slot_nxt = SLOT_SKIP;
    end else if (data_on) begin
      slot_nxt = SLOT_DATA;
    end else begin
      slot_nxt = SLOT_NONE;
    end
    unique case (slot_nxt)
      SLOT_AM: begin
        am_cnt_nxt = '0;
        nx_bt_nxt  = '0;
      end
      SLOT_DATA: begin
        am_cnt_nxt  = sat_inc(am_cnt_r);
        slot_bt_nxt = nx_bt_r;
        nx_bt_nxt   = (nx_bt_r == bt_last(grp_w_r)) ? '0 : nx_bt_r + bt_t'(1);
      end
      SLOT_SKIP: begin
      end
      default: begin
        am_cnt_nxt = '0;
        nx_bt_nxt  = '0;
      end
    endcase
    skip_cnt_nxt = (slot_nxt == SLOT_SKIP) ? '0 : sat_inc(skip_cnt_r);
  end

  // Null flit state: decided at the flit's first block time from the row offer.
  assign null_cur = ((slot_r == SLOT_DATA) && (slot_bt_r == '0)) ? !i_row_valid : null_r;
  assign slot_sub = sub_t'(slot_bt_r) & sub_mask(grp_w_r);
  assign sub_nxt  = sub_t'(slot_bt_nxt) & sub_mask(grp_w_nxt);

  // Pull a row for the next block time when it starts a row of a flit that is not null.
  always_comb begin : c_row_ready
    row_ready_nxt = (slot_nxt == SLOT_DATA) && (sub_nxt == '0) &&
        ((slot_bt_nxt == '0) || !null_cur);
  end

  // The pull was decided a cycle ahead; when the lanes have just left data mode (link reset
  // or the end of a drain) the current block time is not sent, so no row is taken in it.
  assign o_row_ready = row_ready_r && data_on;
  assign row_take    = row_ready_r && i_row_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r      <= SLOT_NONE;
      slot_bt_r   <= '0;
      nx_bt_r     <= '0;
      grp_run_r   <= 1'b0;
      grp_w_r     <= WIDTH_X1;
      skip_cnt_r  <= '0;
      am_cnt_r    <= '0;
      null_r      <= 1'b1;
      row_ready_r <= 1'b0;
    end else begin
      slot_r      <= slot_nxt;
      slot_bt_r   <= slot_bt_nxt;
      nx_bt_r     <= nx_bt_nxt;
      grp_run_r   <= data_on;
      grp_w_r     <= grp_w_nxt;
      skip_cnt_r  <= skip_cnt_nxt;
      am_cnt_r    <= am_cnt_nxt;
      null_r      <= null_cur;
      row_ready_r <= row_ready_nxt;
    end
  end

  // Datapath: the row being striped, loaded at each pull (zeros for a row missing inside a flit).
  always_ff @(posedge i_clk) begin
    if (row_ready_r) begin
      row_r <= i_row_valid ? i_row_data : '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Striper: logical lane l sends row block (sub * W + l); the first sub-time of a row comes
  // straight from the transfer, later ones from the held row.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_stripe
    if (slot_sub != '0) begin
      cur_row = row_r;
    end else if (row_ready_r && !i_row_valid) begin
      cur_row = '0;
    end else begin
      cur_row = i_row_data;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      sub_t idx;
      logic [BT_W+LOG_LANES:0] j;
      lane_act[l] = (l < (1 << grp_w_r));
      idx = sub_t'((int'(slot_sub) << grp_w_r) + l);
      j = ((BT_W + LOG_LANES + 1)'(slot_bt_r) << grp_w_r) + (BT_W + LOG_LANES + 1)'(l);
      if (null_cur && i_fec_mode) begin
        data_blk[l] = NULL_FEC_FLIT[BLK_W*j[BT_W-1:0]+:BLK_W];
      end else if (null_cur) begin
        data_blk[l] = (j == (BT_W + LOG_LANES + 1)'(BLK_PER_FLIT - 1)) ? NULL_LAST_BLK : '0;
      end else begin
        data_blk[l] = cur_row[idx];
      end
    end
  end

  // Group blocks per logical lane: AM or data.
  always_comb begin : c_grp
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      am_blk_t am;
      am.pattern = AM_PATTERN;
      am.bip_inv = ~bip_r[l];
      am.bip     = bip_r[l];
      am.width   = grp_w_r;
      am.rsvd_w  = '0;
      am.lane    = LANE_ID_W'(l);
      am.btype   = BT_AM;
      if (slot_r == SLOT_AM) begin
        grp_blk[l] = blk_t'(am);
        grp_hdr[l] = SH_CTRL;
      end else begin
        grp_blk[l] = data_blk[l];
        grp_hdr[l] = SH_DATA;
      end
    end
  end

  // BIP-8 of the data blocks sent since the last AM, per logical lane.
  always_comb begin : c_bip
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      unique case (slot_r)
        SLOT_DATA: bip_nxt[l] = bip_r[l] ^ bip_fold(data_blk[l]);
        SLOT_SKIP: bip_nxt[l] = bip_r[l];
        default:   bip_nxt[l] = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Physical lanes: mode select, lane map, TS build
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_phy
    for (int unsigned p = 0; p < NUM_PHY; p++) begin
      ts_blk_t   ts;
      blk_t      map_blk;
      sync_hdr_t map_hdr;
      logic      map_hit;
      map_blk = '0;
      map_hdr = '0;
      map_hit = 1'b0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        phy_hit[p][l] = lane_act[l] && (i_tx_map[l] == LANE_ID_W'(p));
        if (phy_hit[p][l]) begin
          map_blk = map_blk | grp_blk[l];
          map_hdr = map_hdr | grp_hdr[l];
        end
        map_hit = map_hit | phy_hit[p][l];
      end
      ts.pattern    = TS_PATTERN;
      ts.cfg_id     = CFG_ID;
      ts.rx_good    = i_tx_ts_rx_good;
      ts.am_int     = am_int_tx[TS_AM_LSB+:TS_AM_W];
      ts.lsg        = i_tx_ts_lsg;
      ts.width      = (i_tx_mode[p] == LTX_TS2) ? tx_width_lim : WIDTH_X1;
      ts.phy_lane   = LANE_ID_W'(p);
      ts.log_lane   = (i_tx_mode[p] == LTX_TS2) ? i_tx_ts_log_lane[p] : '0;
      ts.btype      = ts_btype(i_tx_mode[p] == LTX_TS2, i_fec_offer);
      tx_blk_nxt[p] = LIDLE_BLK;
      tx_hdr_nxt[p] = SH_CTRL;
      unique case (i_tx_mode[p])
        LTX_DATA: begin
          if (slot_r == SLOT_SKIP) begin
            tx_blk_nxt[p] = SKIP_BLK;
          end else if (((slot_r == SLOT_AM) || (slot_r == SLOT_DATA)) && map_hit) begin
            tx_blk_nxt[p] = map_blk;
            tx_hdr_nxt[p] = map_hdr;
          end
        end
        LTX_TS1, LTX_TS2: begin
          if (slot_r == SLOT_SKIP) begin
            tx_blk_nxt[p] = SKIP_BLK;
          end else begin
            tx_blk_nxt[p] = blk_t'(ts);
          end
        end
        LTX_IDLE: begin
          if (slot_r == SLOT_SKIP) begin
            tx_blk_nxt[p] = SKIP_BLK;
          end
        end
        LTX_WAIT: begin
          tx_blk_nxt[p] = WAIT_LIDLE_BLK;  // failed, waiting for the far end: no SKIP
        end
        default: begin
          tx_blk_nxt[p] = LIDLE_BLK;  // off: constant LIDLE, no SKIP
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bip_r <= '0;
    end else begin
      bip_r <= bip_nxt;
    end
  end

  // Datapath: one block per physical lane every lane cycle.
  always_ff @(posedge i_clk) begin
    tx_blk_r <= tx_blk_nxt;
    tx_hdr_r <= tx_hdr_nxt;
  end

  assign o_tx_blk_data = tx_blk_r;
  assign o_tx_blk_hdr  = tx_hdr_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (LOG_LANES < WIDTH_CODES - 1) begin : g_width_chk
    a_width_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) data_on |-> (i_tx_width <= MAX_WIDTH))
    else $error("gys_mlane_tx: transmit width wider than the configuration");
  end

  a_width_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grp_run_r && data_on |-> (i_tx_width == grp_w_r))
  else $error("gys_mlane_tx: transmit width changed in data mode");

  // The transmit map is checked only in data mode: training may leave it unset.
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_phy_chk
    a_map_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grp_run_r && data_on |-> $onehot0(
        phy_hit[p]
    ))
    else $error("gys_mlane_tx: two logical lanes mapped to one physical lane");

    a_mode_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tx_mode[p] inside {LTX_IDLE, LTX_TS1, LTX_TS2, LTX_DATA, LTX_OFF, LTX_WAIT})
    else $error("gys_mlane_tx: illegal lane mode");
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_map_chk
    a_map_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grp_run_r && data_on && lane_act[l] |-> (i_tx_map[l] < LANE_ID_W'(NUM_PHY)))
    else $error("gys_mlane_tx: active logical lane mapped to no physical lane");
  end

  a_slot_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
      {slot_r == SLOT_NONE, slot_r == SLOT_AM, slot_r == SLOT_SKIP, slot_r == SLOT_DATA}
  ))
  else $error("gys_mlane_tx: illegal slot");

  a_row_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_take |-> (i_row_first == (slot_bt_r == '0)))
  else $error("gys_mlane_tx: row first flag off the flit grid");

  a_ready_on_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_ready |-> (slot_r == SLOT_DATA) && (slot_sub == '0))
  else $error("gys_mlane_tx: row pulled outside a data block time");

  // The FEC mode is decided while the lanes are out of data mode, so no flit mixes the two null
  // forms; the offer changes only in the link reset, where no lane sends TS.
  a_fec_mode_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grp_run_r && data_on |-> $stable(
      i_fec_mode
  ))
  else $error("gys_mlane_tx: FEC mode changed in data mode");

  for (genvar p = 0; p < NUM_PHY; p++) begin : g_offer_chk
    a_fec_offer_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_tx_mode[p] inside {LTX_TS1, LTX_TS2}) && ($past(
        i_tx_mode[p]
    ) inside {LTX_TS1, LTX_TS2}) |-> $stable(
        i_fec_offer
    ))
    else $error("gys_mlane_tx: FEC offer changed while TS are sent");
  end

  a_am_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_nxt == SLOT_AM) && grp_run_r |-> (nx_bt_r == '0))
  else $error("gys_mlane_tx: AM inside a flit");
`endif

endmodule
