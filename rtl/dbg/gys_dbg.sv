// gys_dbg: debug unit: event counters, ACK round-trip histogram, event trace and its AXI4
//          drain master, with the DBG block registers.
//
// Function: every lane cycle with an event or an ACK round-trip sample pushes one word (the
//           lane events, the lane trace context and the sample) into an async FIFO to the core
//           domain, which pops one word per cycle; the core is the faster clock, so the FIFO
//           never fills and no event is lost or merged, and the events of one lane cycle stay
//           together. E0 registers the core events, the core context and the popped lane word
//           in the same cycle, and the flat event vector built from them feeds the counters
//           (gys_dbg_cnt), the trace (gys_dbg_trace) and, for the samples, the histogram
//           (gys_dbg_hist). The trace RAM (single port) is written by the trace while it
//           captures and read by the drain (gys_dbg_drain) only while it does not.
// Latency:  core event to counter value 5 cycles; lane event about 4 lane plus 3 core cycles
//           more. Register responses 2 cycles after the request.
// Handshakes: register bus (one request at a time, one response each); AXI4 write master;
//           o_irq causes are single-cycle pulses. Uses the block resets only: a link retrain
//           or link reset does not touch it. Both resets come from one block reset.
module gys_dbg #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned TRACE_DEPTH = 2048,
    parameter int unsigned NUM_COUNTERS = 64,
    parameter int unsigned AXI_ADDR_W = 48,
    parameter int unsigned AXI_ID_W = 4,
    parameter int unsigned CNT_W = 48  // counter width; below 48 only for short-width tests
) (
    // Clocks and block resets
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_clk_lane,
    input  logic                                          i_rst_lane_n,
    // Register bus target (core domain)
    input  logic                                          i_req_valid,
    input  gys_reg_pkg::reg_req_t                         i_req,
    output logic                                          o_rsp_valid,
    output gys_reg_pkg::reg_rsp_t                         o_rsp,
    // Events and trace context: core domain
    input  gys_evt_pkg::evt_core_t                        i_evt_core,
    input  gys_evt_pkg::trace_ctx_core_t                  i_ctx_core,
    // Events, trace context and ACK round-trip samples: lane domain
    input  gys_evt_pkg::evt_lane_t                        i_evt_lane,
    input  gys_evt_pkg::trace_ctx_lane_t                  i_ctx_lane,
    input  logic                                          i_rtt_valid,
    input  logic                         [          15:0] i_rtt,
    // AXI4 write master for the trace drain (core domain)
    output logic                                          o_awvalid,
    input  logic                                          i_awready,
    output logic                         [  AXI_ID_W-1:0] o_awid,
    output logic                         [AXI_ADDR_W-1:0] o_awaddr,
    output logic                         [           7:0] o_awlen,
    output logic                         [           2:0] o_awsize,
    output logic                         [           1:0] o_awburst,
    output logic                         [           3:0] o_awcache,
    output logic                         [           2:0] o_awprot,
    output logic                                          o_wvalid,
    input  logic                                          i_wready,
    output logic                         [         127:0] o_wdata,
    output logic                         [          15:0] o_wstrb,
    output logic                                          o_wlast,
    input  logic                                          i_bvalid,
    output logic                                          o_bready,
    input  logic                         [  AXI_ID_W-1:0] i_bid,
    input  logic                         [           1:0] i_bresp,
    // Interrupt causes (core domain, pulses)
    output gys_reg_pkg::dbg_irq_t                         o_irq
);
  import gys_dbg_pkg::*;
  import gys_evt_pkg::*;
  import gys_reg_pkg::*;
  import gys_cfg_pkg::MAX_LANES;
  import gys_cfg_pkg::MAX_VCS;

  localparam int unsigned LANE_FIFO_DEPTH = 16;
  // Trace capture FIFO, vectors: an eighth of the trace ring, at most 9 (its flop storage
  // stays within the 4,096 bits of a flop array). Any CAP_DEPTH + 1 consecutive cycles of
  // captured events, however many per cycle, are taken without a drop (the serializer holds
  // one vector, the FIFO the rest), and such a burst fits the ring.
  localparam int unsigned CAP_DEPTH = (TRACE_DEPTH / 8 < 9) ? TRACE_DEPTH / 8 : 9;
  localparam int unsigned TIDX_W = $clog2(TRACE_DEPTH);
  localparam int unsigned CIDX_W = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(gys_cfg_pkg::is_pow2(
          NUM_LANES
      ) && NUM_LANES >= 2 && NUM_LANES <= MAX_LANES)) begin : g_bad_lanes
    $error("gys_dbg: NUM_LANES must be a power of two, 2..MAX_LANES");
  end
  if (!(gys_cfg_pkg::is_pow2(NUM_VCS) && NUM_VCS <= MAX_VCS)) begin : g_bad_vcs
    $error("gys_dbg: NUM_VCS must be a power of two up to MAX_VCS");
  end
  if (!(gys_cfg_pkg::is_pow2(
          TRACE_DEPTH
      ) && TRACE_DEPTH >= 16 && TRACE_DEPTH <= 2048)) begin : g_bad_depth
    $error("gys_dbg: TRACE_DEPTH must be a power of two, 16..2048");
  end
  if (!(NUM_COUNTERS >= 1 && NUM_COUNTERS <= 64)) begin : g_bad_counters
    $error("gys_dbg: NUM_COUNTERS must be 1..64");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  lane_word_t                                        lane_in_r;
  logic            [$clog2(LANE_FIFO_DEPTH):0]       lane_wr_level;
  logic            [$clog2(LANE_FIFO_DEPTH):0]       lane_rd_level;
  logic                                              unused_levels;
  logic                                              lane_in_valid_r;
  logic                                              lane_wr_ready;
  logic                                              lane_rd_valid;
  lane_word_t                                        lane_rd_data;
  evt_core_t                                         e0_core_r;
  trace_ctx_core_t                                   e0_ctx_core_r;
  lane_word_t                                        e0_lane_r;
  ev_vec_t                                           ev;
  ev_slots_t                                         slots;
  ev_sym_t                                           sym;
  dbg_cfg_t                                          cfg;
  dbg_status_t                                       status;
  logic            [         NUM_COUNTERS-1:0]       sel_en;
  evt_code_t       [         NUM_COUNTERS-1:0]       sel_code;
  logic            [                      8:0]       cmd;
  logic                                              drain_ptr_reset;
  logic            [               CIDX_W-1:0]       cnt_rd_idx;
  logic            [                     47:0]       cnt_rd_val;
  logic            [         NUM_COUNTERS-1:0]       cnt_ovf;
  logic                                              cnt_ovf_any_r;
  logic                                              thr_hit;
  trace_state_e                                      trace_state;
  logic            [                 TIDX_W:0]       trace_held;
  logic            [               TIDX_W-1:0]       trace_trig_idx;
  logic            [               TIDX_W-1:0]       trace_start_idx;
  logic                                              trace_wrapped;
  logic            [                     31:0]       trace_dropped;
  logic                                              trace_wr_en;
  logic            [               TIDX_W-1:0]       trace_wr_idx;
  trace_entry_t                                      trace_wr_data;
  logic                                              irq_trigger;
  logic                                              irq_tdone;
  logic                                              drain_rd_en;
  logic            [               TIDX_W-1:0]       drain_rd_idx;
  logic            [                    127:0]       ram_rdata;
  logic                                              drain_active;
  logic                                              trace_still;
  logic                                              irq_ddone;
  logic                                              irq_axi_err;
  logic            [                     15:0][31:0] hist_bins;

  // ---------------------------------------------------------------------------------------
  // Lane domain: one word per lane cycle with an event or a sample, into the async FIFO
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
      lane_in_valid_r <= 1'b0;
    end else begin
      lane_in_valid_r <= (i_evt_lane != '0) || i_rtt_valid;
    end
  end

  always_ff @(posedge i_clk_lane) begin
    lane_in_r.evt       <= i_evt_lane;
    lane_in_r.ctx       <= i_ctx_lane;
    lane_in_r.rtt_valid <= i_rtt_valid;
    lane_in_r.rtt       <= i_rtt;
  end

  gys_async_fifo #(
      .WIDTH ($bits(lane_word_t)),
      .DEPTH (LANE_FIFO_DEPTH),
      .STAGES(2)
  ) u_lane_fifo (
      .i_wr_clk  (i_clk_lane),
      .i_wr_rst_n(i_rst_lane_n),
      .i_wr_valid(lane_in_valid_r),
      .o_wr_ready(lane_wr_ready),
      .i_wr_data (lane_in_r),
      .o_wr_level(lane_wr_level),
      .i_rd_clk  (i_clk),
      .i_rd_rst_n(i_rst_n),
      .o_rd_valid(lane_rd_valid),
      .i_rd_ready(1'b1),
      .o_rd_data (lane_rd_data),
      .o_rd_level(lane_rd_level)
  );

  // ---------------------------------------------------------------------------------------
  // E0: core events, core context and the popped lane word of the same core cycle
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e0_core_r           <= '0;
      e0_lane_r.evt       <= '0;
      e0_lane_r.rtt_valid <= 1'b0;
    end else begin
      e0_core_r           <= i_evt_core;
      e0_lane_r.evt       <= lane_rd_valid ? lane_rd_data.evt : '0;
      e0_lane_r.rtt_valid <= lane_rd_valid && lane_rd_data.rtt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    e0_ctx_core_r <= i_ctx_core;
    if (lane_rd_valid) begin
      e0_lane_r.ctx <= lane_rd_data.ctx;
      e0_lane_r.rtt <= lane_rd_data.rtt;
    end
  end

  assign ev = ev_vec(e0_core_r, e0_lane_r.evt, NUM_VCS, NUM_LANES);

  always_comb begin : c_slots
    for (int v = 0; v < MAX_VCS; v++) begin
      slots[v] = (v < NUM_VCS) ? e0_core_r.slots_in[v] : '0;
    end
  end

  // Corrected symbols per physical lane: a count of 0..8, absent lanes zero.
  always_comb begin : c_sym
    for (int p = 0; p < gys_evt_pkg::MAX_PHY; p++) begin
      sym[p] = (p < NUM_LANES + 1) ? e0_lane_r.evt.fec_sym[p] : '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  gys_dbg_regs #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .TRACE_DEPTH (TRACE_DEPTH)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (i_req_valid),
      .i_req            (i_req),
      .o_rsp_valid      (o_rsp_valid),
      .o_rsp            (o_rsp),
      .o_cfg            (cfg),
      .o_sel_en         (sel_en),
      .o_sel_code       (sel_code),
      .o_cmd            (cmd),
      .o_drain_ptr_reset(drain_ptr_reset),
      .o_cnt_rd_idx     (cnt_rd_idx),
      .i_cnt_rd_val     (cnt_rd_val),
      .i_cnt_ovf        (cnt_ovf),
      .i_status         (status)
  );

  // ---------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------
  gys_dbg_cnt #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .CNT_W       (CNT_W)
  ) u_cnt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ev      (ev),
      .i_slots   (slots),
      .i_sym     (sym),
      .i_sel_en  (sel_en),
      .i_sel_code(sel_code),
      .i_glob_en (cfg.glob_en),
      .i_freeze  (cfg.freeze),
      .i_clear   (cmd[DC_CNT_CLEAR]),
      .i_snapshot(cmd[DC_CNT_SNAPSHOT]),
      .i_rd_idx  (cnt_rd_idx),
      .o_rd_val  (cnt_rd_val),
      .o_ovf     (cnt_ovf),
      .i_thr_idx (cfg.trig_cnt_idx[CIDX_W-1:0]),
      .i_thr     (cfg.trig_thr),
      .o_thr_hit (thr_hit)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cnt_ovf_any_r <= 1'b0;
    else cnt_ovf_any_r <= |cnt_ovf;
  end

  // ---------------------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------------------
  gys_dbg_hist u_hist (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (e0_lane_r.rtt_valid),
      .i_rtt     (e0_lane_r.rtt),
      .i_base    (cfg.hist_base),
      .i_log2w   (cfg.hist_log2w),
      .i_thr_mode(cfg.hist_thr_mode),
      .i_thresh  (cfg.hist_thresh),
      .i_clear   (cmd[DC_HIST_CLEAR]),
      .o_bins    (hist_bins),
      .o_count   (status.hist_count),
      .o_min     (status.hist_min),
      .o_max     (status.hist_max),
      .o_last    (status.hist_last),
      .o_sum     (status.hist_sum)
  );

  assign status.hist_bins = hist_bins;

  // ---------------------------------------------------------------------------------------
  // Trace capture and RAM
  // ---------------------------------------------------------------------------------------
  gys_dbg_trace #(
      .TRACE_DEPTH(TRACE_DEPTH),
      .CAP_DEPTH  (CAP_DEPTH),
      .NUM_VCS    (NUM_VCS),
      .NUM_LANES  (NUM_LANES)
  ) u_trace (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ev          (ev),
      .i_slots       (slots),
      .i_ctx_lane    (e0_lane_r.ctx),
      .i_ctx_core    (e0_ctx_core_r),
      .i_mask        (cfg.trace_mask),
      .i_trig_code   (cfg.trig_code),
      .i_trig_cmask  (cfg.trig_cmask),
      .i_trig_code_en(cfg.trig_code_en),
      .i_trig_cnt_en (cfg.trig_cnt_en),
      .i_pre         (cfg.trace_pre),
      .i_post        (cfg.trace_post),
      .i_thr_hit     (thr_hit),
      .i_arm         (cmd[DC_TRACE_ARM]),
      .i_sw_trig     (cmd[DC_TRACE_TRIGGER]),
      .i_stop        (cmd[DC_TRACE_STOP]),
      .i_drain_active(drain_active),
      .o_state       (trace_state),
      .o_held        (trace_held),
      .o_wrapped     (trace_wrapped),
      .o_dropped     (trace_dropped),
      .o_trig_idx    (trace_trig_idx),
      .o_start_idx   (trace_start_idx),
      .o_wr_en       (trace_wr_en),
      .o_wr_idx      (trace_wr_idx),
      .o_wr_data     (trace_wr_data),
      .o_irq_trigger (irq_trigger),
      .o_irq_done    (irq_tdone)
  );

  assign trace_still = (trace_state == TRACE_IDLE) || (trace_state == TRACE_DONE);

  // The trace writes only while it captures and the drain starts only while it does not,
  // and an arm is ignored while the drain is active: the two never share a cycle.
  gys_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(TRACE_DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_req  (trace_wr_en || drain_rd_en),
      .i_we   (trace_wr_en),
      .i_addr (trace_wr_en ? trace_wr_idx : drain_rd_idx),
      .i_wdata(trace_wr_data),
      .o_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Drain master
  // ---------------------------------------------------------------------------------------
  gys_dbg_drain #(
      .TRACE_DEPTH(TRACE_DEPTH),
      .AXI_ADDR_W (AXI_ADDR_W),
      .AXI_ID_W   (AXI_ID_W)
  ) u_drain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_base       (cfg.drain_base),
      .i_size       (cfg.drain_size),
      .i_blen       (cfg.drain_blen),
      .i_ptr_reset  (drain_ptr_reset),
      .i_start      (cmd[DC_DRAIN_START]),
      .i_resume     (cmd[DC_DRAIN_RESUME]),
      .i_abort      (cmd[DC_DRAIN_ABORT]),
      .i_trace_still(trace_still),
      .i_start_idx  (trace_start_idx),
      .i_held       (trace_held),
      .o_rd_en      (drain_rd_en),
      .o_rd_idx     (drain_rd_idx),
      .i_rd_data    (ram_rdata),
      .o_awvalid    (o_awvalid),
      .i_awready    (i_awready),
      .o_awid       (o_awid),
      .o_awaddr     (o_awaddr),
      .o_awlen      (o_awlen),
      .o_awsize     (o_awsize),
      .o_awburst    (o_awburst),
      .o_awcache    (o_awcache),
      .o_awprot     (o_awprot),
      .o_wvalid     (o_wvalid),
      .i_wready     (i_wready),
      .o_wdata      (o_wdata),
      .o_wstrb      (o_wstrb),
      .o_wlast      (o_wlast),
      .i_bvalid     (i_bvalid),
      .o_bready     (o_bready),
      .i_bid        (i_bid),
      .i_bresp      (i_bresp),
      .o_busy       (status.drain_busy),
      .o_stopped    (status.drain_stopped),
      .o_done       (status.drain_done),
      .o_active     (drain_active),
      .o_outstanding(status.drain_outstanding),
      .o_wptr       (status.drain_wptr),
      .o_err_addr   (status.drain_err_addr),
      .o_err_resp   (status.drain_err_resp),
      .o_err_valid  (status.drain_err_valid),
      .o_slverr_cnt (status.drain_slverr),
      .o_decerr_cnt (status.drain_decerr),
      .o_beats      (status.drain_beats),
      .o_irq_done   (irq_ddone),
      .o_irq_axi_err(irq_axi_err)
  );

  // ---------------------------------------------------------------------------------------
  // Status and interrupt causes
  // ---------------------------------------------------------------------------------------
  assign status.trace_state     = trace_state;
  assign status.trace_held      = 13'(trace_held);
  assign status.trace_wrapped   = trace_wrapped;
  assign status.trace_dropped   = trace_dropped;
  assign status.trace_trig_idx  = 12'(trace_trig_idx);
  assign status.trace_start_idx = 12'(trace_start_idx);

  assign o_irq.trace_trigger    = irq_trigger;
  assign o_irq.trace_done       = irq_tdone;
  assign o_irq.drain_done       = irq_ddone;
  assign o_irq.cnt_ovf          = cnt_ovf_any_r;
  assign o_irq.axi_err          = irq_axi_err;

  assign unused_levels          = ^{lane_wr_level, lane_rd_level};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The lane words never meet a full FIFO: the core pops every cycle and runs faster.
  a_lane_no_loss :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n)
      lane_in_valid_r |-> lane_wr_ready)
  else $error("gys_dbg: lane event word lost at the crossing");

  // FEC events as the FEC page gives them: a histogram bin and symbol counts (0..8 per lane)
  // only with a corrected flit, one bin per corrected flit.
  a_fec_hist :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n) $onehot0(
      i_evt_lane.fec_hist
  ) && ((i_evt_lane.fec_hist != '0) == i_evt_lane.fec_corr))
  else $error("gys_dbg: FEC histogram bin without a corrected flit, or several");

  for (genvar p = 0; p < gys_evt_pkg::MAX_PHY; p++) begin : g_a_sym
    a_fec_sym :
    assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n)
        (i_evt_lane.fec_sym[p] <= FEC_SYM_W'(8)) &&
        ((i_evt_lane.fec_sym[p] == '0) || i_evt_lane.fec_corr))
    else $error("gys_dbg: FEC symbol count above 8 or without a corrected flit");
  end

  // The trace RAM is never written and read in the same cycle.
  a_ram_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(trace_wr_en && drain_rd_en))
  else $error("gys_dbg: trace RAM written and read in one cycle");
`endif

endmodule
