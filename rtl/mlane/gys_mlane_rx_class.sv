// gys_mlane_rx_class: receive block classification and TS decode, per physical lane.
//
// Function: for every physical lane, whatever the lane map: data blocks (header SH_DATA, or an
//           invalid header, kept so the lane's block count stays right) and AMs with the right
//           pattern go on to the deskew FIFOs (o_keep, o_am, combinational); SKIP, LIDLE and
//           TS blocks do not. A control block of unknown type, or an AM or TS with a wrong
//           pattern, is a bad control block: counted and dropped. TS1/TS2 of both kinds (TS1F
//           and TS2F offer FEC) are decoded, also inverted ones (header SH_DATA, complemented
//           payload), reported with the true fields, the type included, and o_rx_ts_inv.
//           Inverted TS decode is off on the physical lanes that carry an aligned logical lane
//           (i_no_inv): their data blocks must not be taken for inverted TS (the ten-bit
//           pattern and one of four types), and their polarity is set long before.
// Latency:  o_keep/o_am combinational; TS outputs and events 1 lane cycle (registered).
// Handshakes: i_blk_valid marks a block. o_rx_ts_valid and o_evt_bad_ctrl are single-cycle
//           pulses; o_rx_ts and o_rx_ts_inv hold until the next TS.
module gys_mlane_rx_class #(
    parameter int unsigned NUM_PHY = 9
) (
    // Clock and reset, lane clock
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Physical lanes where inverted TS decode is off (aligned data lanes)
    input  logic               [NUM_PHY-1:0]       i_no_inv,
    // Receive blocks from gys_pcs
    input  logic               [NUM_PHY-1:0]       i_blk_valid,
    input  logic               [NUM_PHY-1:0][63:0] i_blk_data,
    input  gys_pkg::sync_hdr_t [NUM_PHY-1:0]       i_blk_hdr,
    // Classification to the deskew stage (combinational)
    output logic               [NUM_PHY-1:0]       o_keep,
    output logic               [NUM_PHY-1:0]       o_am,
    // TS decode and events
    output logic               [NUM_PHY-1:0]       o_rx_ts_valid,
    output gys_pkg::ts_blk_t   [NUM_PHY-1:0]       o_rx_ts,
    output logic               [NUM_PHY-1:0]       o_rx_ts_inv,
    output logic               [NUM_PHY-1:0]       o_evt_bad_ctrl
);

  import gys_pkg::*;

  localparam int unsigned BLK_W = 64;

  typedef logic [BLK_W-1:0] blk_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_PHY >= 3) && (NUM_PHY <= MAX_PHY))) begin : g_bad_param
    $error("gys_mlane_rx_class: NUM_PHY out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic [NUM_PHY-1:0] ts_valid_r;
  logic [NUM_PHY-1:0] ts_valid_nxt;
  logic [NUM_PHY-1:0] ts_inv_r;
  ts_blk_t [NUM_PHY-1:0] ts_r;
  logic [NUM_PHY-1:0] bad_ctrl_r;
  logic [NUM_PHY-1:0] ts_inv_nxt;
  blk_t [NUM_PHY-1:0] ts_nxt;
  logic [NUM_PHY-1:0] bad_ctrl_nxt;
  ts_blk_t [NUM_PHY-1:0] ts_pos_f;  // payload read as a TS
  ts_blk_t [NUM_PHY-1:0] ts_neg_f;  // complemented payload read as a TS
  am_blk_t [NUM_PHY-1:0] am_f;  // payload read as an AM

  always_comb begin : c_class
    for (int unsigned p = 0; p < NUM_PHY; p++) begin
      logic   ctrl;
      logic   known;
      logic   pos_ok;
      logic   neg_ok;
      logic   am_ok;
      logic   ts_pos;
      logic   ts_neg;
      btype_e bt;
      ts_pos_f[p] = ts_blk_t'(i_blk_data[p]);
      ts_neg_f[p] = ts_blk_t'(~i_blk_data[p]);
      am_f[p] = am_blk_t'(i_blk_data[p]);
      ctrl = (i_blk_hdr[p] == SH_CTRL);
      bt = am_f[p].btype;  // the type field is common to all control blocks
      // Both kinds of TS (with and without the FEC offer); the block keeps its type.
      pos_ok = (is_ts1(ts_pos_f[p].btype) || is_ts2(ts_pos_f[p].btype)) &&
          (ts_pos_f[p].pattern == TS_PATTERN);
      neg_ok = (is_ts1(ts_neg_f[p].btype) || is_ts2(ts_neg_f[p].btype)) &&
          (ts_neg_f[p].pattern == TS_PATTERN);
      am_ok = (am_f[p].btype == BT_AM) && (am_f[p].pattern == AM_PATTERN);
      ts_pos = ctrl && pos_ok;
      ts_neg = !i_no_inv[p] && (i_blk_hdr[p] == SH_DATA) && neg_ok;
      known = (bt == BT_LIDLE) || (bt == BT_SKIP) || am_ok || pos_ok;
      o_am[p] = ctrl && am_ok;
      o_keep[p] = i_blk_valid[p] && (!ctrl || am_ok);
      bad_ctrl_nxt[p] = i_blk_valid[p] && ctrl && !known;
      ts_valid_nxt[p] = i_blk_valid[p] && (ts_pos || ts_neg);
      ts_inv_nxt[p] = !ts_pos;
      ts_nxt[p] = ts_pos ? i_blk_data[p] : ~i_blk_data[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_valid_r <= '0;
      bad_ctrl_r <= '0;
    end else begin
      ts_valid_r <= ts_valid_nxt;
      bad_ctrl_r <= bad_ctrl_nxt;
    end
  end

  // Datapath: TS fields, loaded with each TS of the lane.
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_ts_reg
    always_ff @(posedge i_clk) begin
      if (ts_valid_nxt[p]) begin
        ts_r[p]     <= ts_blk_t'(ts_nxt[p]);
        ts_inv_r[p] <= ts_inv_nxt[p];
      end
    end
  end

  assign o_rx_ts_valid  = ts_valid_r;
  assign o_rx_ts        = ts_r;
  assign o_rx_ts_inv    = ts_inv_r;
  assign o_evt_bad_ctrl = bad_ctrl_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_chk
    a_ts_not_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ts_valid_nxt[p] && !ts_inv_nxt[p] |-> !o_keep[p])
    else $error("gys_mlane_rx_class: TS block passed to deskew");

    a_bad_not_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_ctrl_nxt[p] |-> !o_keep[p])
    else $error("gys_mlane_rx_class: bad control block passed to deskew");

    a_ts_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rx_ts_valid[p] |-> (o_rx_ts[p].pattern == TS_PATTERN))
    else $error("gys_mlane_rx_class: TS reported with a wrong pattern");

    a_ts_type :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_ts_valid[p] |-> is_ts1(
        o_rx_ts[p].btype
    ) || is_ts2(
        o_rx_ts[p].btype
    ))
    else $error("gys_mlane_rx_class: TS reported with a type that is not a TS");
  end
`endif

endmodule
