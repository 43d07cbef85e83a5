// gys_regs_apply: APPLY of the shadowed tuning values: one bus crossing of the whole applied
// set into the core domain and one into the lane domain, and each domain's unit copies.
//
// Function:   an accepted GO loads the shadows, built into the two sets, into a gys_bus_sync
//             per domain in the same APB cycle; each domain loads its whole set into its
//             applied register in one cycle. BUSY is high while either crossing has not
//             returned its acknowledge; a GO while BUSY is ignored and sets IGNORED. The *apply*
//             fields go to the units from the applied register; the *link reset* fields (credit
//             reserves and caps in the core domain; lane enable, loopback, AM interval, the FEC
//             offer and the receive mode in the lane domain) are copied from it only while that
//             domain's link reset is asserted. The core domain's receive mode is the lane
//             domain's latched one, crossed by a gys_sync and taken during the core link reset
//             and the MODE_HOLD cycles after it. The time-slot table is double-buffered: the
//             active table takes the applied one at the table wrap (i_ts_wrap, given through in
//             the wrap cycle itself) or at once when the old or the new set has it disabled.
// Latency:    a domain switches STAGES+2 of its cycles after GO, plus sampling uncertainty;
//             BUSY falls STAGES APB cycles after the slower acknowledge. o_cut_thru settles at
//             most MODE_HOLD core cycles after the release of the core link reset.
// Handshakes: i_go single-cycle pulse; i_ts_wrap single-cycle pulse (core domain).
module gys_regs_apply #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned RXBUF_BYTES = 32768,
    // Derived; not to be overridden.
    parameter int unsigned NUM_PHY = NUM_LANES + 1
) (
    // APB domain: clock, reset, shadows and command
    input  logic                      i_clk_apb,
    input  logic                      i_rst_apb_n,
    input  gys_regs_pkg::tune_words_t i_tune,
    input  gys_regs_pkg::ts_table_t   i_tstab,
    input  logic                      i_go,
    output gys_reg_pkg::reg_data_t    o_apply_status,
    // Core domain: clock, block reset, link reset, table wrap and the applied values
    input  logic                      i_clk_core,
    input  logic                      i_rst_core_n,
    input  logic                      i_link_rst_core_n,
    input  logic                      i_ts_wrap,
    output gys_pkg::qos_cfg_t         o_qos_cfg,
    output gys_pkg::pack_cfg_t        o_pack_cfg,
    output gys_pkg::credit_cfg_t      o_credit_cfg,
    output logic                      o_cut_thru,
    // Lane domain: clock, block reset, link reset and the applied values
    input  logic                      i_clk_lane,
    input  logic                      i_rst_lane_n,
    input  logic                      i_link_rst_lane_n,
    output gys_pkg::replay_cfg_t      o_replay_cfg,
    output gys_pkg::lane_cfg_t        o_lane_cfg,
    output gys_pkg::rx_mode_e         o_rx_mode
);

  import gys_regs_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if ((NUM_VCS > gys_cfg_pkg::MAX_VCS) || (NUM_LANES > gys_cfg_pkg::MAX_LANES) ||
      (NUM_PHY != NUM_LANES + 1)) begin : g_bad_params
    $error("gys_regs_apply: NUM_VCS, NUM_LANES out of range or NUM_PHY overridden");
  end

  localparam int unsigned ROW_BYTES = 8 * NUM_LANES;
  localparam tune_words_t TUNE_RST = tune_reset_all(NUM_VCS, NUM_PHY, RXBUF_BYTES, ROW_BYTES);
  localparam core_set_t CORE_RST = core_set(TUNE_RST);
  localparam lane_set_t LANE_RST = lane_set(TUNE_RST);
  localparam ts_table_t TS_RST = ts_table_reset(NUM_VCS);
  localparam int unsigned CORE_W = $bits(core_set_t) + $bits(ts_table_t);
  localparam int unsigned LANE_W = $bits(lane_set_t);
  // Core cycles after the core link reset in which the crossed receive mode is still taken
  // (lr_core_dly_r holds that many delayed copies of the link reset). The lane copy changes at
  // the latest in the edge that releases the lane link reset; that edge and the new mode reach
  // the core through two synchronizers of the same depth, each with one cycle of sampling
  // uncertainty, so the mode may arrive one cycle after the release and is taken one cycle
  // later still. No slot entry reaches the receive buffer that early: after the link reset the
  // lanes still train.
  localparam int unsigned MODE_HOLD = 2;

  typedef logic [MODE_HOLD-1:0] hold_t;

  // Link-reset fields of each domain.
  typedef struct packed {
    logic [gys_cfg_pkg::MAX_VCS-1:0][9:0]  reserve_pages;
    logic [gys_cfg_pkg::MAX_VCS-1:0][10:0] cap_slots;
  } core_lr_t;

  typedef struct packed {
    logic [15:0]                 am_interval;
    logic [gys_pkg::MAX_PHY-1:0] lane_enable;
    logic [gys_pkg::MAX_PHY-1:0] loopback;
    logic                        fec_req;
    gys_pkg::rx_mode_e           rx_mode;
  } lane_lr_t;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic            core_ready;
  logic            lane_ready;
  logic            busy;
  logic            go_acc;
  logic            wait_r;  // an apply is crossing
  logic            ignored_r;
  logic      [7:0] applies_r;

  logic            core_valid;
  core_set_t       core_data;
  ts_table_t       core_table;
  core_set_t       core_set_r;
  ts_table_t       ts_act_r;
  logic            ts_pend_r;  // an applied table waits for the wrap
  logic            ts_swap_now;  // at the switch: the old or the new set has the table disabled
  logic            ts_swap_wrap;
  core_lr_t        core_lr_r;
  logic            cut_thru_sync;  // the lane domain's latched mode, crossed
  hold_t           lr_core_dly_r;  // the core link reset, 1 to MODE_HOLD cycles late
  logic            mode_take;  // the core copy of the mode loads
  logic            cut_thru_r;

  logic            lane_valid;
  lane_set_t       lane_data;
  lane_set_t       lane_set_r;
  lane_lr_t        lane_lr_r;

  // ---------------------------------------------------------------------------------------
  // APB side: GO, BUSY, IGNORED and the count of applies completed
  // ---------------------------------------------------------------------------------------
  assign busy   = wait_r || !core_ready || !lane_ready;
  assign go_acc = i_go && !busy;

  always_ff @(posedge i_clk_apb) begin
    if (!i_rst_apb_n) begin
      wait_r    <= 1'b0;
      ignored_r <= 1'b0;
      applies_r <= '0;
    end else begin
      if (go_acc) begin
        wait_r    <= 1'b1;
        ignored_r <= 1'b0;
      end else if (i_go) begin
        ignored_r <= 1'b1;
      end else if (wait_r && core_ready && lane_ready) begin
        wait_r    <= 1'b0;
        applies_r <= applies_r + 8'd1;
      end
    end
  end

  assign o_apply_status = {16'd0, applies_r, 6'd0, ignored_r, busy};

  // ---------------------------------------------------------------------------------------
  // Crossings: the whole set per domain, loaded in the GO cycle
  // ---------------------------------------------------------------------------------------
  gys_bus_sync #(
      .WIDTH(CORE_W)
  ) u_core_sync (
      .i_src_clk  (i_clk_apb),
      .i_src_rst_n(i_rst_apb_n),
      .i_src_valid(go_acc),
      .o_src_ready(core_ready),
      .i_src_data ({core_set(i_tune), i_tstab}),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_rst_core_n),
      .o_dst_valid(core_valid),
      .o_dst_data ({core_data, core_table})
  );

  gys_bus_sync #(
      .WIDTH(LANE_W)
  ) u_lane_sync (
      .i_src_clk  (i_clk_apb),
      .i_src_rst_n(i_rst_apb_n),
      .i_src_valid(go_acc),
      .o_src_ready(lane_ready),
      .i_src_data (lane_set(i_tune)),
      .i_dst_clk  (i_clk_lane),
      .i_dst_rst_n(i_rst_lane_n),
      .o_dst_valid(lane_valid),
      .o_dst_data (lane_data)
  );

  // ---------------------------------------------------------------------------------------
  // Core domain. The crossing register holds the applied table until the next apply, so the
  // pending table is read from it at the wrap.
  // ---------------------------------------------------------------------------------------
  assign ts_swap_now  = core_valid && (!core_set_r.ts_en || !core_data.ts_en);
  assign ts_swap_wrap = ts_pend_r && i_ts_wrap;

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      core_set_r <= CORE_RST;
      ts_act_r   <= TS_RST;
      ts_pend_r  <= 1'b0;
    end else begin
      if (core_valid) begin
        core_set_r <= core_data;
      end
      if (ts_swap_now || ts_swap_wrap) begin
        ts_act_r <= core_table;
      end
      if (ts_swap_now || ts_swap_wrap) begin
        ts_pend_r <= 1'b0;
      end else if (core_valid) begin
        ts_pend_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      core_lr_r.reserve_pages <= CORE_RST.credit.reserve_pages;
      core_lr_r.cap_slots     <= CORE_RST.credit.cap_slots;
    end else if (!i_link_rst_core_n) begin
      core_lr_r.reserve_pages <= core_set_r.credit.reserve_pages;
      core_lr_r.cap_slots     <= core_set_r.credit.cap_slots;
    end
  end

  always_comb begin : c_core_out
    o_qos_cfg.prio             = core_set_r.prio;
    o_qos_cfg.tb_rate          = core_set_r.tb_rate;
    o_qos_cfg.tb_depth         = core_set_r.tb_depth;
    // In the wrap cycle gys_tx_qos already reads entry 0 for the next cycle: the pending table
    // is given through at once, and the active register takes it at the end of the cycle.
    o_qos_cfg.ts_table         = ts_swap_wrap ? core_table : ts_act_r;
    o_qos_cfg.ts_period        = core_set_r.ts_period;
    o_qos_cfg.ts_en            = core_set_r.ts_en;
    o_pack_cfg                 = core_set_r.pack;
    o_credit_cfg.reserve_pages = core_lr_r.reserve_pages;
    o_credit_cfg.cap_slots     = core_lr_r.cap_slots;
    o_credit_cfg.thresh_slots  = core_set_r.credit.thresh_slots;
    o_credit_cfg.credit_timer  = core_set_r.credit.credit_timer;
  end

  // ---------------------------------------------------------------------------------------
  // Lane domain
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
      lane_set_r <= LANE_RST;
    end else if (lane_valid) begin
      lane_set_r <= lane_data;
    end
  end

  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
      lane_lr_r.am_interval <= LANE_RST.lane.am_interval;
      lane_lr_r.lane_enable <= LANE_RST.lane.lane_enable;
      lane_lr_r.loopback    <= LANE_RST.lane.loopback;
      lane_lr_r.fec_req     <= LANE_RST.lane.fec_req;
      lane_lr_r.rx_mode     <= LANE_RST.rx_mode;
    end else if (!i_link_rst_lane_n) begin
      lane_lr_r.am_interval <= lane_set_r.lane.am_interval;
      lane_lr_r.lane_enable <= lane_set_r.lane.lane_enable;
      lane_lr_r.loopback    <= lane_set_r.lane.loopback;
      lane_lr_r.fec_req     <= lane_set_r.lane.fec_req;
      lane_lr_r.rx_mode     <= lane_set_r.rx_mode;
    end
  end

  always_comb begin : c_lane_out
    o_replay_cfg           = lane_set_r.replay;
    o_lane_cfg             = lane_set_r.lane;
    o_lane_cfg.am_interval = lane_lr_r.am_interval;
    o_lane_cfg.lane_enable = lane_lr_r.lane_enable;
    // Near-end loopback changes only inside a link reset of this end, so that what this end
    // sends after entering or leaving it belongs to a new link (CK_INIT with SEEN 0), never to
    // the link of before the switch (its ACK and credit counts).
    o_lane_cfg.loopback    = lane_lr_r.loopback;
    o_lane_cfg.fec_req     = lane_lr_r.fec_req;
  end

  assign o_rx_mode = lane_lr_r.rx_mode;

  // ---------------------------------------------------------------------------------------
  // Receive mode into the core domain. Taking the lane domain's latched copy, not a core copy
  // of the applied set, keeps gys_rx_check and gys_rx_buf in one mode even when an apply lands
  // near the end of a link reset (the two sets cross at different times).
  // ---------------------------------------------------------------------------------------
  gys_sync u_mode_sync (
      .i_clk  (i_clk_core),
      .i_rst_n(i_rst_core_n),
      .i_d    (lane_lr_r.rx_mode == gys_pkg::RXM_CUT_THRU),
      .o_q    (cut_thru_sync)
  );

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      lr_core_dly_r <= '0;
    end else begin
      lr_core_dly_r <= {lr_core_dly_r[MODE_HOLD-2:0], i_link_rst_core_n};
    end
  end

  assign mode_take = !i_link_rst_core_n || (lr_core_dly_r != '1);

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      cut_thru_r <= (LANE_RST.rx_mode == gys_pkg::RXM_CUT_THRU);
    end else if (mode_take) begin
      cut_thru_r <= cut_thru_sync;
    end
  end

  assign o_cut_thru = cut_thru_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Both crossings are loaded together.
  a_go_both :
  assert property (@(posedge i_clk_apb) disable iff (!i_rst_apb_n)
      go_acc |-> core_ready && lane_ready);

  // The link-reset fields change only during the link reset.
  a_core_lr_hold :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n) $past(
      i_link_rst_core_n
  ) |-> $stable(
      core_lr_r
  ));

  a_lane_lr_hold :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n) $past(
      i_link_rst_lane_n
  ) |-> $stable(
      lane_lr_r
  ));

  // The core copy of the receive mode changes only during the core link reset and the
  // MODE_HOLD cycles after it.
  a_core_mode_hold :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n) $past(
      !mode_take
  ) |-> $stable(
      cut_thru_r
  ));

  // The active table changes only at a wrap or at a switch with the table disabled.
  a_ts_swap :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n) !$stable(
      ts_act_r
  ) |-> $past(
      ts_swap_now || ts_swap_wrap
  ));
`endif

endmodule
