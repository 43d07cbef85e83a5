// gys_mlane_rx_class: receive block classification and TS decode, per physical lane.
//
// Function: for every physical lane, whatever the lane map: data blocks (header SH_DATA, or an
//           invalid header, kept so the lane's block count stays right), good AMs and damaged
//           AMs (gys_pkg::am_kind: header not SH_DATA, type and pattern within AM_TOL_BITS)
//           go on to the deskew FIFOs (o_keep, o_am_kind, o_blk_data); SKIP, LIDLE and TS
//           blocks do not. A control block of unknown type, or a TS with a wrong pattern, is a
//           bad control block: counted and dropped (a damaged AM never is). TS1/TS2 of both
//           kinds (TS1F and TS2F offer FEC) are decoded, also inverted ones (header SH_DATA,
//           complemented payload), with the true fields, the type included, and o_rx_ts_inv.
//           Inverted decode is off on the physical lanes of an aligned logical lane (i_no_inv):
//           their data blocks must not be taken for inverted TS. o_rx_far_wait: the last block
//           of the lane but SKIP was a wait LIDLE (lane-off code LOFF_WAIT, the rest of the
//           payload zero), also inverted where inverted decode is on.
// Latency:  1 lane cycle for everything: the kept block with its kind (a register stage that
//           takes the AM mismatch count off the deskew's pop path, all lanes alike), the TS
//           outputs, the wait flag and the events.
// Handshakes: i_blk_valid marks a block; o_keep marks a block for the deskew. o_rx_ts_valid
//           and o_evt_bad_ctrl are single-cycle pulses; o_rx_ts and o_rx_ts_inv hold until the
//           next TS.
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
    // Kept blocks to the deskew stage (registered), o_am_kind and o_blk_data with o_keep
    output logic               [NUM_PHY-1:0]       o_keep,
    output gys_pkg::am_kind_e  [NUM_PHY-1:0]       o_am_kind,
    output logic               [NUM_PHY-1:0][63:0] o_blk_data,
    // TS decode and events
    output logic               [NUM_PHY-1:0]       o_rx_ts_valid,
    output gys_pkg::ts_blk_t   [NUM_PHY-1:0]       o_rx_ts,
    output logic               [NUM_PHY-1:0]       o_rx_ts_inv,
    output logic               [NUM_PHY-1:0]       o_evt_bad_ctrl,
    // The far end sends wait LIDLE on the lane (it holds the lane failed, waiting on this end)
    output logic               [NUM_PHY-1:0]       o_rx_far_wait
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
  logic [NUM_PHY-1:0] keep_r;
  logic [NUM_PHY-1:0] keep_nxt;
  am_kind_e [NUM_PHY-1:0] kind_r;
  am_kind_e [NUM_PHY-1:0] kind_nxt;
  blk_t [NUM_PHY-1:0] blk_r;
  ts_blk_t [NUM_PHY-1:0] ts_pos_f;  // payload read as a TS
  ts_blk_t [NUM_PHY-1:0] ts_neg_f;  // complemented payload read as a TS
  logic [NUM_PHY-1:0] far_wait_r;
  logic [NUM_PHY-1:0] far_wait_nxt;

  always_comb begin : c_class
    for (int unsigned p = 0; p < NUM_PHY; p++) begin
      logic   ctrl;
      logic   known;
      logic   pos_ok;
      logic   neg_ok;
      logic   ts_pos;
      logic   ts_neg;
      btype_e bt;
      ts_pos_f[p] = ts_blk_t'(i_blk_data[p]);
      ts_neg_f[p] = ts_blk_t'(~i_blk_data[p]);
      kind_nxt[p] = am_kind(i_blk_data[p], i_blk_hdr[p]);
      ctrl = (i_blk_hdr[p] == SH_CTRL);
      bt = ts_pos_f[p].btype;  // the type field is common to all control blocks
      // Both kinds of TS (with and without the FEC offer); the block keeps its type.
      pos_ok = (is_ts1(ts_pos_f[p].btype) || is_ts2(ts_pos_f[p].btype)) &&
          (ts_pos_f[p].pattern == TS_PATTERN);
      neg_ok = (is_ts1(ts_neg_f[p].btype) || is_ts2(ts_neg_f[p].btype)) &&
          (ts_neg_f[p].pattern == TS_PATTERN);
      ts_pos = ctrl && pos_ok;
      ts_neg = !i_no_inv[p] && (i_blk_hdr[p] == SH_DATA) && neg_ok;
      // An AM candidate is kept whatever its type reads as: a good TS is at least nine of the
      // 40 bits from an AM, a LIDLE or SKIP (zero payload) twenty, so none is taken for one.
      known = (bt == BT_LIDLE) || (bt == BT_SKIP) || pos_ok || (kind_nxt[p] != AMK_DATA);
      keep_nxt[p] = i_blk_valid[p] && (!ctrl || (kind_nxt[p] != AMK_DATA));
      bad_ctrl_nxt[p] = i_blk_valid[p] && ctrl && !known;
      ts_valid_nxt[p] = i_blk_valid[p] && (ts_pos || ts_neg);
      ts_inv_nxt[p] = !ts_pos;
      ts_nxt[p] = ts_pos ? i_blk_data[p] : ~i_blk_data[p];
    end
  end

  // Wait flag: a far end that fails a lane sends one block kind on it for as long as it stays
  // failed, so the flag follows every block but SKIP (which the far end does not send on a
  // failed lane, and which the elastic buffer may repeat or drop); an exact match only. A
  // failed lane's receive polarity may be unknown here (a lane never trained at this end, its
  // wire inverted), so the inverted wait LIDLE (header SH_DATA, payload complemented) counts
  // too, except where a data block could match it (aligned data lanes, as for inverted TS).
  logic [NUM_PHY-1:0] wait_pos;
  logic [NUM_PHY-1:0] wait_neg;

  always_comb begin : c_far_wait
    for (int unsigned p = 0; p < NUM_PHY; p++) begin
      wait_pos[p] = (i_blk_hdr[p] == SH_CTRL) && (i_blk_data[p] == WAIT_LIDLE_BLK);
      wait_neg[p] = !i_no_inv[p] && (i_blk_hdr[p] == SH_DATA) && (~i_blk_data[p] == WAIT_LIDLE_BLK);
      far_wait_nxt[p] = far_wait_r[p];
      if (i_blk_valid[p]
          && !((i_blk_hdr[p] == SH_CTRL) && (i_blk_data[p][LOFF_LSB-1:0] == BT_SKIP))) begin
        far_wait_nxt[p] = wait_pos[p] || wait_neg[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_valid_r <= '0;
      bad_ctrl_r <= '0;
      keep_r     <= '0;
      far_wait_r <= '0;
    end else begin
      ts_valid_r <= ts_valid_nxt;
      bad_ctrl_r <= bad_ctrl_nxt;
      keep_r     <= keep_nxt;
      far_wait_r <= far_wait_nxt;
    end
  end

  // Datapath: the kept block and its kind, loaded with each kept block (read only with
  // o_keep).
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_blk_reg
    always_ff @(posedge i_clk) begin
      if (keep_nxt[p]) begin
        blk_r[p]  <= i_blk_data[p];
        kind_r[p] <= kind_nxt[p];
      end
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

  assign o_keep         = keep_r;
  assign o_am_kind      = kind_r;
  assign o_blk_data     = blk_r;
  assign o_rx_ts_valid  = ts_valid_r;
  assign o_rx_ts        = ts_r;
  assign o_rx_ts_inv    = ts_inv_r;
  assign o_evt_bad_ctrl = bad_ctrl_r;
  assign o_rx_far_wait  = far_wait_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_chk
    a_ts_not_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ts_valid_nxt[p] && !ts_inv_nxt[p] |-> !keep_nxt[p])
    else $error("gys_mlane_rx_class: TS block passed to deskew");

    a_bad_not_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_ctrl_nxt[p] |-> !keep_nxt[p])
    else $error("gys_mlane_rx_class: bad control block passed to deskew");

    // The wait flag rises only with a wait LIDLE: as sent, never with a block kept for the
    // deskew, or inverted, never on an aligned data lane.
    a_wait_blk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        far_wait_nxt[p] && !far_wait_r[p] |-> i_blk_valid[p]
        && ((!keep_nxt[p] && (i_blk_data[p] == WAIT_LIDLE_BLK))
        || (!i_no_inv[p] && (~i_blk_data[p] == WAIT_LIDLE_BLK))))
    else $error("gys_mlane_rx_class: wait flag without a wait LIDLE");

    // A damaged AM is kept and never counted as a bad control block.
    a_damaged_not_bad :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_blk_valid[p] && (kind_nxt[p] == AMK_DAMAGED) |-> keep_nxt[p] && !bad_ctrl_nxt[p])
    else $error("gys_mlane_rx_class: damaged AM counted as a bad control block or dropped");

    // An AM candidate is never a data-header block, and a good AM has the control header.
    a_kind_hdr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (kind_nxt[p] != AMK_DATA) |-> (i_blk_hdr[p] != SH_DATA))
    else $error("gys_mlane_rx_class: data-header block taken as an AM");

    a_kind_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_keep[p] |-> (o_am_kind[p] inside {AMK_DATA, AMK_GOOD, AMK_DAMAGED}))
    else $error("gys_mlane_rx_class: kept block with an illegal AM kind");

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
