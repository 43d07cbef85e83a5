// gys_regs_inj: error-injection generator of gys_regs (INJ block behaviour).
//
// Function:   INJ_CMD.GO makes one injection request, or, with INJ_CTRL.REPEAT, starts
//             requests every INJ_SPACING APB cycles (at least 64) until STOP or REPEAT is
//             cleared. A request takes the kind, lane, bit and VC of INJ_CTRL and the INJ_FEC
//             fields (count and value mapped to 1..16 and nonzero) at that moment and goes to
//             the domain of the unit that applies it: lane domain (flit CRC, SEQ, ACK drop,
//             NACK drop, lane bit flip, PRBS error, FEC symbols) or core domain (poison,
//             sideband CRC), each through a gys_bus_sync. A request made while the previous one
//             of its domain is still crossing merges with it (the newest parameters go). The
//             destination turns each request into one single-cycle pulse on the unit hook; the
//             FEC fields load with their pulse and hold until the next one. INJ_COUNT counts
//             the requests made.
// Latency:    hook pulse STAGES+2 destination cycles after the request, plus sampling
//             uncertainty; a crossing is free again after about STAGES+1 destination plus
//             STAGES APB cycles, well inside the 64-cycle minimum spacing.
// Handshakes: i_go, i_stop single-cycle pulses (APB domain). Hook outputs are single-cycle
//             pulses; o_inj_bit is valid with o_inj_bit_flip; o_inj_fec_* are valid from
//             o_inj_fec to the next o_inj_fec.
module gys_regs_inj #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_VCS   = 8,
    // Derived; not to be overridden.
    parameter int unsigned NUM_PHY   = NUM_LANES + 1
) (
    // APB domain: clock, reset, INJ registers
    input  logic                                 i_clk_apb,
    input  logic                                 i_rst_apb_n,
    input  gys_reg_pkg::reg_data_t               i_ctrl,
    input  logic                   [       23:0] i_spacing,
    input  gys_reg_pkg::reg_data_t               i_fec,
    input  logic                                 i_go,
    input  logic                                 i_stop,
    output gys_reg_pkg::reg_data_t               o_count,
    // Core domain: clock, reset and hooks
    input  logic                                 i_clk_core,
    input  logic                                 i_rst_core_n,
    output logic                   [NUM_VCS-1:0] o_inj_poison,
    output logic                                 o_inj_sb_crc,
    // Lane domain: clock, reset and hooks
    input  logic                                 i_clk_lane,
    input  logic                                 i_rst_lane_n,
    output logic                                 o_inj_flit_crc,
    output logic                                 o_inj_seq,
    output logic                                 o_inj_ack_drop,
    output logic                                 o_inj_nack_drop,
    output logic                   [NUM_PHY-1:0] o_inj_bit_flip,
    output logic                   [        6:0] o_inj_bit,
    output logic                   [NUM_PHY-1:0] o_inj_prbs_err,
    output logic                                 o_inj_fec,
    output logic                   [        2:0] o_inj_fec_lane,
    output logic                   [        7:0] o_inj_fec_pos,
    output logic                   [        4:0] o_inj_fec_count,
    output logic                   [        7:0] o_inj_fec_val
);

  import gys_reg_pkg::*;
  import gys_regs_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if ((NUM_VCS > gys_cfg_pkg::MAX_VCS) || (NUM_LANES > gys_cfg_pkg::MAX_LANES) ||
      (NUM_PHY != NUM_LANES + 1)) begin : g_bad_params
    $error("gys_regs_inj: NUM_VCS, NUM_LANES out of range or NUM_PHY overridden");
  end

  localparam int unsigned REQ_W = $bits(inj_req_t);

  if ((FEC_LANE_W != 3) || (FEC_POS_W != 8) || (FEC_CNT_W != 5) || (FEC_VAL_W != 8))
  begin : g_bad_fec_fields
    $error("gys_regs_inj: INJ_FEC field widths differ from the FEC injection ports");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic            rep_r;  // repeating
  logic            rep_nxt;
  logic     [23:0] gap_r;  // APB cycles since the last repeated request
  logic     [23:0] gap_nxt;
  logic     [23:0] spacing;  // spacing with the minimum applied
  logic            tick;
  logic            req;
  inj_req_t        req_now;
  logic     [31:0] count_r;

  logic            core_pend_r;
  inj_req_t        core_req_r;
  logic            core_ready;
  logic            core_valid;
  inj_req_t        core_data;
  logic            lane_pend_r;
  inj_req_t        lane_req_r;
  logic            lane_ready;
  logic            lane_valid;
  inj_req_t        lane_data;
  logic            fec_now;  // lane domain: an FEC symbol request arrives
  logic     [ 2:0] fec_lane_r;
  logic     [ 7:0] fec_pos_r;
  logic     [ 4:0] fec_count_r;
  logic     [ 7:0] fec_val_r;

  // ---------------------------------------------------------------------------------------
  // Request generation (APB domain)
  // ---------------------------------------------------------------------------------------
  assign spacing           = (i_spacing < INJ_SPACING_MIN) ? INJ_SPACING_MIN : i_spacing;
  assign tick              = rep_r && (gap_r + 24'd1 >= spacing);
  assign req               = i_go || tick;

  assign req_now.kind      = i_ctrl[3:0];
  assign req_now.lane      = i_ctrl[INJ_LANE_LSB+:4];
  assign req_now.bit_idx   = i_ctrl[INJ_BIT_LSB+:7];
  assign req_now.vc        = i_ctrl[INJ_VC_LSB+:3];
  assign req_now.fec_lane  = i_fec[FEC_LANE_W-1:0];
  assign req_now.fec_pos   = i_fec[FEC_POS_LSB+:FEC_POS_W];
  assign req_now.fec_count = fec_count_of(i_fec[FEC_CNT_LSB+:FEC_CNT_W]);
  assign req_now.fec_val   = fec_val_of(i_fec[FEC_VAL_LSB+:FEC_VAL_W]);

  always_comb begin : c_rep
    rep_nxt = rep_r;
    gap_nxt = gap_r;
    if (i_stop || !i_ctrl[INJ_REPEAT]) begin
      rep_nxt = 1'b0;
      gap_nxt = '0;
    end else if (i_go) begin
      rep_nxt = 1'b1;
      gap_nxt = '0;
    end else if (rep_r) begin
      gap_nxt = tick ? '0 : gap_r + 24'd1;
    end
  end

  always_ff @(posedge i_clk_apb) begin
    if (!i_rst_apb_n) begin
      rep_r   <= 1'b0;
      gap_r   <= '0;
      count_r <= '0;
    end else begin
      rep_r <= rep_nxt;
      gap_r <= gap_nxt;
      if (req) begin
        count_r <= count_r + 32'd1;
      end
    end
  end

  assign o_count = count_r;

  // Pending request per destination domain; a newer request replaces a pending one.
  always_ff @(posedge i_clk_apb) begin
    if (!i_rst_apb_n) begin
      core_pend_r <= 1'b0;
      lane_pend_r <= 1'b0;
    end else begin
      if (req && inj_is_core(req_now.kind)) begin
        core_pend_r <= 1'b1;
      end else if (core_ready) begin
        core_pend_r <= 1'b0;
      end
      if (req && !inj_is_core(req_now.kind)) begin
        lane_pend_r <= 1'b1;
      end else if (lane_ready) begin
        lane_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk_apb) begin
    if (req && inj_is_core(req_now.kind)) begin
      core_req_r <= req_now;
    end
    if (req && !inj_is_core(req_now.kind)) begin
      lane_req_r <= req_now;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------
  gys_bus_sync #(
      .WIDTH(REQ_W)
  ) u_core_sync (
      .i_src_clk  (i_clk_apb),
      .i_src_rst_n(i_rst_apb_n),
      .i_src_valid(core_pend_r),
      .o_src_ready(core_ready),
      .i_src_data (core_req_r),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_rst_core_n),
      .o_dst_valid(core_valid),
      .o_dst_data (core_data)
  );

  gys_bus_sync #(
      .WIDTH(REQ_W)
  ) u_lane_sync (
      .i_src_clk  (i_clk_apb),
      .i_src_rst_n(i_rst_apb_n),
      .i_src_valid(lane_pend_r),
      .o_src_ready(lane_ready),
      .i_src_data (lane_req_r),
      .i_dst_clk  (i_clk_lane),
      .i_dst_rst_n(i_rst_lane_n),
      .o_dst_valid(lane_valid),
      .o_dst_data (lane_data)
  );

  // ---------------------------------------------------------------------------------------
  // Hook pulses, registered
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      o_inj_poison <= '0;
      o_inj_sb_crc <= 1'b0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        o_inj_poison[v] <= core_valid && (core_data.kind == INJ_POISON) &&
            (int'(core_data.vc) == v);
      end
      o_inj_sb_crc <= core_valid && (core_data.kind == INJ_SB_CRC);
    end
  end

  assign fec_now = lane_valid && (lane_data.kind == INJ_FEC_SYM);

  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
      o_inj_fec       <= 1'b0;
      o_inj_flit_crc  <= 1'b0;
      o_inj_seq       <= 1'b0;
      o_inj_ack_drop  <= 1'b0;
      o_inj_nack_drop <= 1'b0;
      o_inj_bit_flip  <= '0;
      o_inj_prbs_err  <= '0;
    end else begin
      o_inj_fec       <= fec_now;
      o_inj_flit_crc  <= lane_valid && (lane_data.kind == INJ_FLIT_CRC);
      o_inj_seq       <= lane_valid && (lane_data.kind == INJ_SEQ);
      o_inj_ack_drop  <= lane_valid && (lane_data.kind == INJ_ACK_DROP);
      o_inj_nack_drop <= lane_valid && (lane_data.kind == INJ_NACK_DROP);
      for (int p = 0; p < NUM_PHY; p++) begin
        o_inj_bit_flip[p] <= lane_valid && (lane_data.kind == INJ_BIT_FLIP) &&
            (int'(lane_data.lane) == p);
        o_inj_prbs_err[p] <= lane_valid && (lane_data.kind == INJ_PRBS_ERR) &&
            (int'(lane_data.lane) == p);
      end
    end
  end

  // The crossing register holds the parameters until the next request of any lane kind; the
  // FEC fields load with their own pulse, so a later request of another kind cannot change
  // them before the next FEC request. Reset to the mapped values of a zero INJ_FEC word, so
  // the count is 1..16 and the value nonzero in every cycle.
  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
      fec_lane_r  <= '0;
      fec_pos_r   <= '0;
      fec_count_r <= 5'd1;
      fec_val_r   <= 8'd1;
    end else if (fec_now) begin
      fec_lane_r  <= lane_data.fec_lane;
      fec_pos_r   <= lane_data.fec_pos;
      fec_count_r <= lane_data.fec_count;
      fec_val_r   <= lane_data.fec_val;
    end
  end

  assign o_inj_bit       = lane_data.bit_idx;
  assign o_inj_fec_lane  = fec_lane_r;
  assign o_inj_fec_pos   = fec_pos_r;
  assign o_inj_fec_count = fec_count_r;
  assign o_inj_fec_val   = fec_val_r;

  // Core kinds carry no lane, bit or FEC fields, lane kinds no VC; the INJ_FEC word has bits
  // outside its fields (stored as zero).
  logic unused_fields;
  assign unused_fields = ^{
    i_fec[FEC_POS_LSB-1:FEC_LANE_W],
    i_fec[FEC_VAL_LSB-1:FEC_CNT_LSB+FEC_CNT_W],
    core_data.lane,
    core_data.bit_idx,
    core_data.fec_lane,
    core_data.fec_pos,
    core_data.fec_count,
    core_data.fec_val,
    lane_data.vc
  };

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One hook pulse per request at most.
  a_lane_onehot :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n) $onehot0(
      {
        o_inj_flit_crc,
        o_inj_seq,
        o_inj_ack_drop,
        o_inj_nack_drop,
        o_inj_bit_flip,
        o_inj_prbs_err,
        o_inj_fec
      }
  ));

  // The FEC fields are legal in every cycle and change only with their pulse.
  a_fec_range :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n)
      (o_inj_fec_count >= 5'd1) && (o_inj_fec_count <= 5'd16) && (o_inj_fec_val != '0));

  a_fec_hold :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n) !o_inj_fec |-> $stable(
      {o_inj_fec_lane, o_inj_fec_pos, o_inj_fec_count, o_inj_fec_val}
  ));

  a_core_onehot :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n) $onehot0(
      {o_inj_poison, o_inj_sb_crc}
  ));
`endif

endmodule
