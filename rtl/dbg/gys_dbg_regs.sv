// gys_dbg_regs: the DBG block registers of gys_dbg on the internal register bus.
//
// Function: decodes a request of the DBG block (register map, DBG block): RW registers take
//           the write under its byte enables, W1C clears the overflow stickies (a wrap in the
//           same cycle wins), DBG_CMD gives one-cycle command pulses. Writes to RO registers
//           and unmapped offsets answer err; a write with no byte enabled does nothing (no
//           pointer reset, no command) and is no error on a mapped offset; reads of DBG_CMD
//           return 0. R1 registers the read value of everything but CNT_VAL, and the counter
//           index for the counters' read port; R2 registers the response.
// Latency:  o_rsp_valid 2 cycles after i_req_valid; a write acts at the end of the request
//           cycle, a command pulse is on o_cmd the cycle after the request.
// Handshakes: one request at a time (the bus rule); exactly one response per request.
module gys_dbg_regs #(
    parameter int unsigned NUM_COUNTERS = 64,
    parameter int unsigned TRACE_DEPTH = 2048,
    localparam int unsigned IDX_W = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1
) (
    // Clock and reset, core domain
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Register bus target
    input  logic                                        i_req_valid,
    input  gys_reg_pkg::reg_req_t                       i_req,
    output logic                                        o_rsp_valid,
    output gys_reg_pkg::reg_rsp_t                       o_rsp,
    // Configuration and command pulses (DBG_CMD bits)
    output gys_dbg_pkg::dbg_cfg_t                       o_cfg,
    output logic                     [NUM_COUNTERS-1:0] o_sel_en,
    output gys_evt_pkg::evt_code_t   [NUM_COUNTERS-1:0] o_sel_code,
    output logic                     [             8:0] o_cmd,
    output logic                                        o_drain_ptr_reset,
    // Counter snapshot read port and overflow pulses
    output logic                     [       IDX_W-1:0] o_cnt_rd_idx,
    input  logic                     [            47:0] i_cnt_rd_val,
    input  logic                     [NUM_COUNTERS-1:0] i_cnt_ovf,
    // Status of the units
    input  gys_dbg_pkg::dbg_status_t                    i_status
);
  import gys_reg_pkg::*;
  import gys_dbg_pkg::*;

  typedef logic [31:0] word_t;

  localparam logic [15:0] HALF_DEPTH = 16'(TRACE_DEPTH / 2);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_COUNTERS >= 1) && (NUM_COUNTERS <= 64))) begin : g_bad_param
    $error("gys_dbg_regs: NUM_COUNTERS must be 1..64");
  end

  function automatic word_t merge(word_t old, word_t wdata, logic [3:0] wstrb);
    word_t m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = wstrb[b] ? wdata[8*b+:8] : old[8*b+:8];
    return m;
  endfunction

  function automatic word_t strb_mask(logic [3:0] wstrb);
    word_t m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{wstrb[b]}};
    return m;
  endfunction

  function automatic dbg_cfg_t cfg_reset();
    dbg_cfg_t c;
    c            = '0;
    c.glob_en    = 1'b1;
    c.hist_log2w = 4'd2;
    for (int i = 0; i < 15; i++) c.hist_thresh[i] = 16'(16 * (i + 1));
    c.trace_pre  = HALF_DEPTH;
    c.trace_post = HALF_DEPTH;
    c.trace_mask = '1;
    c.drain_size = 24'h1000;
    c.drain_blen = 5'd16;
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  dbg_cfg_t                                  cfg_r;
  dbg_cfg_t                                  cfg_nxt;
  logic                   [NUM_COUNTERS-1:0] sel_en_r;
  logic                   [NUM_COUNTERS-1:0] sel_en_nxt;
  gys_evt_pkg::evt_code_t [NUM_COUNTERS-1:0] sel_code_r;
  gys_evt_pkg::evt_code_t [NUM_COUNTERS-1:0] sel_code_nxt;
  logic                   [            63:0] ovf_r;
  logic                   [            63:0] ovf_nxt;
  logic                   [             8:0] cmd_r;
  logic                   [             8:0] cmd_nxt;
  logic                                      ptr_reset_r;
  logic                                      ptr_reset_nxt;
  reg_addr_t                                 a;
  logic                                      wr;
  logic                                      rd;
  word_t                                     wd;
  word_t                                     wmask;
  logic                                      mapped;
  logic                                      ro;
  word_t                                     rdata;
  logic                                      is_cnt_sel;
  logic                                      is_cnt_val;
  logic                                      is_hist_bin;
  logic                                      is_hist_thr;
  logic                   [       IDX_W-1:0] cidx;
  logic                   [             3:0] hidx;
  logic                                      r1_valid_r;
  logic                                      r1_err_r;
  logic                                      r1_cnt_r;
  logic                                      r1_cnt_hi_r;
  word_t                                     r1_rdata_r;
  logic                                      rsp_valid_r;
  reg_rsp_t                                  rsp_r;
  word_t                                     cnt_word;

  word_t                                     sel_m;  // CNT_SEL write merged under the byte enables
  logic                                      unused_sel_m;

  // ---------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------
  assign a            = {i_req.addr[15:2], 2'b00};
  // A write with no byte enabled is no write: it acts on nothing and no RO word rejects it.
  assign wr           = i_req_valid && i_req.write && (i_req.wstrb != '0);
  assign rd           = i_req_valid && !i_req.write;
  assign wd           = i_req.wdata;
  assign wmask        = strb_mask(i_req.wstrb);
  assign cidx         = a[2+:IDX_W];
  assign hidx         = a[5:2];
  assign is_cnt_sel   = (a[15:8] == R_CNT_SEL0[15:8]) && (32'(a[7:2]) < NUM_COUNTERS);
  assign is_cnt_val   = (a[15:9] == R_CNT_VAL0[15:9]) && (32'(a[8:3]) < NUM_COUNTERS);
  assign is_hist_bin  = (a[15:6] == R_HIST_BIN0[15:6]);
  assign is_hist_thr  = (a[15:6] == R_HIST_THRESH0[15:6]) && (a[5:2] != 4'd15);
  assign o_cnt_rd_idx = a[3+:IDX_W];

  // Read value and the map: mapped offsets, and which of them are read-only.
  always_comb begin : c_read
    rdata  = '0;
    mapped = 1'b1;
    ro     = 1'b0;
    if (is_cnt_sel) begin
      rdata = {15'd0, sel_en_r[cidx], 7'd0, sel_code_r[cidx]};
    end else if (is_cnt_val) begin
      ro = 1'b1;
    end else if (is_hist_bin) begin
      rdata = i_status.hist_bins[hidx];
      ro    = 1'b1;
    end else if (is_hist_thr) begin
      rdata = {16'd0, cfg_r.hist_thresh[hidx]};
    end else begin
      case (a)
        R_DBG_CTRL: rdata = {30'd0, cfg_r.freeze, cfg_r.glob_en};
        R_DBG_CMD: rdata = '0;
        R_CNT_OVF0: rdata = ovf_r[31:0];
        R_CNT_OVF1: rdata = ovf_r[63:32];
        R_HIST_CFG: begin
          rdata = {7'd0, cfg_r.hist_thr_mode, 4'd0, cfg_r.hist_log2w, cfg_r.hist_base};
        end
        R_HIST_COUNT: {ro, rdata} = {1'b1, i_status.hist_count};
        R_HIST_MIN: {ro, rdata} = {1'b1, 16'd0, i_status.hist_min};
        R_HIST_MAX: {ro, rdata} = {1'b1, 16'd0, i_status.hist_max};
        R_HIST_LAST: {ro, rdata} = {1'b1, 16'd0, i_status.hist_last};
        R_HIST_SUM_LO: {ro, rdata} = {1'b1, i_status.hist_sum[31:0]};
        R_HIST_SUM_HI: {ro, rdata} = {1'b1, 16'd0, i_status.hist_sum[47:32]};
        R_TRACE_PRE: rdata = {16'd0, cfg_r.trace_pre};
        R_TRACE_POST: rdata = {16'd0, cfg_r.trace_post};
        R_TRACE_MASK: rdata = 32'(cfg_r.trace_mask);
        R_TRACE_TRIG: begin
          rdata = {2'd0, cfg_r.trig_cnt_en, cfg_r.trig_code_en, 3'd0, cfg_r.trig_cmask, 7'd0,
                   cfg_r.trig_code};
        end
        R_TRACE_TRIG_CNT: rdata = {26'd0, cfg_r.trig_cnt_idx};
        R_TRACE_TRIG_THR_LO: rdata = cfg_r.trig_thr[31:0];
        R_TRACE_TRIG_THR_HI: rdata = {16'd0, cfg_r.trig_thr[47:32]};
        R_TRACE_STATUS: begin
          ro    = 1'b1;
          rdata = {i_status.trace_wrapped, 3'd0, i_status.trace_held[11:0], 14'd0,
                   i_status.trace_state};
        end
        R_TRACE_DROPPED: {ro, rdata} = {1'b1, i_status.trace_dropped};
        R_TRACE_TRIG_IDX: {ro, rdata} = {1'b1, 20'd0, i_status.trace_trig_idx};
        R_TRACE_START_IDX: {ro, rdata} = {1'b1, 20'd0, i_status.trace_start_idx};
        R_DRAIN_BASE_LO: rdata = {cfg_r.drain_base[31:4], 4'd0};
        R_DRAIN_BASE_HI: rdata = {16'd0, cfg_r.drain_base[47:32]};
        R_DRAIN_SIZE: rdata = {8'd0, cfg_r.drain_size};
        R_DRAIN_CTRL: rdata = {27'd0, cfg_r.drain_blen};
        R_DRAIN_WPTR: {ro, rdata} = {1'b1, 8'd0, i_status.drain_wptr};
        R_DRAIN_STATUS: begin
          ro    = 1'b1;
          rdata = {20'd0, i_status.drain_outstanding, 5'd0, i_status.drain_done,
                   i_status.drain_stopped, i_status.drain_busy};
        end
        R_DRAIN_ERR_ADDR_LO: {ro, rdata} = {1'b1, i_status.drain_err_addr[31:0]};
        R_DRAIN_ERR_ADDR_HI: {ro, rdata} = {1'b1, 16'd0, i_status.drain_err_addr[47:32]};
        R_DRAIN_ERR_RESP: begin
          {ro, rdata} = {1'b1, i_status.drain_err_valid, 29'd0, i_status.drain_err_resp};
        end
        R_DRAIN_SLVERR_CNT: {ro, rdata} = {1'b1, i_status.drain_slverr};
        R_DRAIN_DECERR_CNT: {ro, rdata} = {1'b1, i_status.drain_decerr};
        R_DRAIN_BEATS: {ro, rdata} = {1'b1, i_status.drain_beats};
        default: mapped = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_write_cfg
    word_t m;
    cfg_nxt       = cfg_r;
    ptr_reset_nxt = 1'b0;
    m             = '0;
    if (wr && mapped && !ro) begin
      if (is_hist_thr) begin
        m = merge({16'd0, cfg_r.hist_thresh[hidx]}, wd, i_req.wstrb);
        cfg_nxt.hist_thresh[hidx] = m[15:0];
      end else begin
        case (a)
          R_DBG_CTRL: begin
            m = merge({30'd0, cfg_r.freeze, cfg_r.glob_en}, wd, i_req.wstrb);
            {cfg_nxt.freeze, cfg_nxt.glob_en} = m[1:0];
          end
          R_HIST_CFG: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.hist_base = m[15:0];
            cfg_nxt.hist_log2w = m[19:16];
            cfg_nxt.hist_thr_mode = m[24];
          end
          R_TRACE_PRE: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.trace_pre = m[15:0];
          end
          R_TRACE_POST: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.trace_post = m[15:0];
          end
          R_TRACE_MASK: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.trace_mask = m[gys_evt_pkg::NUM_TRACE_GROUPS-1:0];
          end
          R_TRACE_TRIG: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.trig_code = m[8:0];
            cfg_nxt.trig_cmask = m[24:16];
            cfg_nxt.trig_code_en = m[28];
            cfg_nxt.trig_cnt_en = m[29];
          end
          R_TRACE_TRIG_CNT: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.trig_cnt_idx = m[5:0];
          end
          R_TRACE_TRIG_THR_LO: cfg_nxt.trig_thr[31:0] = merge(rdata, wd, i_req.wstrb);
          R_TRACE_TRIG_THR_HI: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.trig_thr[47:32] = m[15:0];
          end
          R_DRAIN_BASE_LO: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.drain_base[31:0] = {m[31:4], 4'd0};
            ptr_reset_nxt = 1'b1;
          end
          R_DRAIN_BASE_HI: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.drain_base[47:32] = m[15:0];
            ptr_reset_nxt = 1'b1;
          end
          R_DRAIN_SIZE: begin
            // Whole beats only: bits [3:0] read as zero (the size is rounded down to 16
            // bytes); a size of zero acts as one beat in the drain.
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.drain_size = {m[23:4], 4'd0};
            ptr_reset_nxt = 1'b1;
          end
          R_DRAIN_CTRL: begin
            m = merge(rdata, wd, i_req.wstrb);
            cfg_nxt.drain_blen = m[4:0];
          end
          default: ;
        endcase
      end
    end
  end

  assign sel_m = merge(rdata, wd, i_req.wstrb);
  assign unused_sel_m = ^{sel_m[31:17], sel_m[15:9]};

  always_comb begin : c_write_sel
    sel_en_nxt   = sel_en_r;
    sel_code_nxt = sel_code_r;
    if (wr && is_cnt_sel) begin
      sel_en_nxt[cidx]   = sel_m[16];
      sel_code_nxt[cidx] = sel_m[8:0];
    end
  end

  // Overflow stickies: a wrap sets, a W1C write clears, the set wins in the same cycle.
  always_comb begin : c_ovf
    ovf_nxt = ovf_r;
    if (wr && a == R_CNT_OVF0) ovf_nxt[31:0] = ovf_r[31:0] & ~(wd & wmask);
    if (wr && a == R_CNT_OVF1) ovf_nxt[63:32] = ovf_r[63:32] & ~(wd & wmask);
    ovf_nxt[NUM_COUNTERS-1:0] = ovf_nxt[NUM_COUNTERS-1:0] | i_cnt_ovf;
    for (int c = NUM_COUNTERS; c < 64; c++) ovf_nxt[c] = 1'b0;
  end

  always_comb begin : c_cmd
    cmd_nxt = '0;
    if (wr && a == R_DBG_CMD) cmd_nxt = wd[8:0] & wmask[8:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r       <= cfg_reset();
      sel_en_r    <= '0;
      sel_code_r  <= '0;
      ovf_r       <= '0;
      cmd_r       <= '0;
      ptr_reset_r <= 1'b0;
    end else begin
      cfg_r       <= cfg_nxt;
      sel_en_r    <= sel_en_nxt;
      sel_code_r  <= sel_code_nxt;
      ovf_r       <= ovf_nxt;
      cmd_r       <= cmd_nxt;
      ptr_reset_r <= ptr_reset_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Response pipeline
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r  <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      r1_valid_r  <= i_req_valid;
      rsp_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) begin
      r1_err_r    <= !mapped || (wr && ro);
      r1_cnt_r    <= rd && is_cnt_val;
      r1_cnt_hi_r <= a[2];
      r1_rdata_r  <= (rd && mapped) ? rdata : '0;
    end
  end

  assign cnt_word = r1_cnt_hi_r ? {16'd0, i_cnt_rd_val[47:32]} : i_cnt_rd_val[31:0];

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      rsp_r.err   <= r1_err_r;
      rsp_r.rdata <= r1_err_r ? '0 : (r1_cnt_r ? cnt_word : r1_rdata_r);
    end
  end

  assign o_rsp_valid       = rsp_valid_r;
  assign o_rsp             = rsp_r;
  assign o_cfg             = cfg_r;
  assign o_sel_en          = sel_en_r;
  assign o_sel_code        = sel_code_r;
  assign o_cmd             = cmd_r;
  assign o_drain_ptr_reset = ptr_reset_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One request at a time: none while one is in the response pipeline.
  // The ring size holds whole beats.
  a_drain_size_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_r.drain_size[3:0] == '0)
  else $error("gys_dbg_regs: DRAIN_SIZE not a multiple of 16 bytes");

  a_one_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> !r1_valid_r)
  else $error("gys_dbg_regs: request while one is outstanding");

  // Exactly one response, two cycles after its request.
  a_rsp_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> ##2 o_rsp_valid)
  else $error("gys_dbg_regs: response missing");
`endif

endmodule
