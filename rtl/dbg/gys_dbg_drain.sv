// gys_dbg_drain: AXI4 write master that drains the trace RAM into a ring in memory.
//
// Function: from a start, the held entries (i_start_idx, i_held) are written from the oldest,
//           one 128-bit beat each, at DRAIN_BASE + offset, the offset wrapping at DRAIN_SIZE.
//           Each INCR burst has min(DRAIN_CTRL, entries left, beats to the 4 KB boundary,
//           beats to the ring end) beats, so none crosses 4 KB or the ring end. After a setup
//           of 3 cycles (address halves, then the next page's number) the sequencer issues one
//           burst per cycle, each from the previous one's end by short sums only; up to
//           MAX_OUT bursts are outstanding. AW and W are independent: a burst's beats may go
//           before, with or after its AW. The RAM is read only for beats of issued bursts, one
//           read per cycle, into a small W FIFO. Every B is checked: SLVERR and DECERR are
//           counted, the first failure's address and response logged, axi_err pulses, issue
//           stops and, once the outstanding bursts are answered, the drain is stopped; a
//           resume restarts at the failed burst, an abort ends the drain.
// Latency:  start to the first AW 5 cycles; a beat one cycle after its RAM read; one beat per
//           cycle at any burst length while AWREADY and WREADY are high and each B comes
//           within about MAX_OUT cycles of its AW.
// Handshakes: AXI4 valid/ready on AW, W, B; o_bready is always high. Commands are pulses.
module gys_dbg_drain #(
    parameter int unsigned TRACE_DEPTH = 2048,
    parameter int unsigned AXI_ADDR_W = 48,
    parameter int unsigned AXI_ID_W = 4,
    localparam int unsigned IDX_W = $clog2(TRACE_DEPTH)
) (
    // Clock and reset, core domain
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Configuration
    input  logic [          47:0] i_base,
    input  logic [          23:0] i_size,
    input  logic [           4:0] i_blen,
    input  logic                  i_ptr_reset,    // base or size written: offset back to 0
    // Commands, single-cycle pulses
    input  logic                  i_start,
    input  logic                  i_resume,
    input  logic                  i_abort,
    // Trace: the entries held, and whether it is not capturing (a start is taken)
    input  logic                  i_trace_still,
    input  logic [     IDX_W-1:0] i_start_idx,
    input  logic [       IDX_W:0] i_held,
    // Trace RAM read port (data one cycle after the read)
    output logic                  o_rd_en,
    output logic [     IDX_W-1:0] o_rd_idx,
    input  logic [         127:0] i_rd_data,
    // AXI4 write master
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [           7:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [         127:0] o_wdata,
    output logic [          15:0] o_wstrb,
    output logic                  o_wlast,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    // Status
    output logic                  o_busy,
    output logic                  o_stopped,
    output logic                  o_done,
    output logic                  o_active,       // busy or stopped: the trace may not arm
    output logic [           3:0] o_outstanding,
    output logic [          23:0] o_wptr,
    output logic [          47:0] o_err_addr,
    output logic [           1:0] o_err_resp,
    output logic                  o_err_valid,
    output logic [          31:0] o_slverr_cnt,
    output logic [          31:0] o_decerr_cnt,
    output logic [          31:0] o_beats,
    // Interrupt causes, pulses
    output logic                  o_irq_done,
    output logic                  o_irq_axi_err
);
  // Bursts outstanding: with one-beat bursts a burst is held about 6 cycles from its issue to
  // its B at the port, so 8 keep one burst per cycle going with 2 cycles of B latency to spare.
  localparam int unsigned MAX_OUT = 8;
  localparam int unsigned AWQ_DEPTH = 2;  // AW queue: the issue never waits on AWREADY
  localparam int unsigned WQ_DEPTH = 4;  // W data FIFO
  localparam int unsigned HALF_W = 24;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [2:0] AXSIZE_16B = 3'd4;
  localparam logic [1:0] AXBURST_INCR = 2'b01;
  localparam logic [3:0] AXCACHE_NB = 4'b0011;  // normal, non-cacheable, bufferable

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [IDX_W:0] left_t;
  typedef logic [23:0] off_t;
  typedef logic [4:0] len_t;  // beats, 1..16
  typedef logic [19:0] beats_t;  // ring size in beats
  typedef logic [47:12] page_t;  // 4 KB page number of an address
  localparam len_t LEN_MAX = len_t'(16);

  typedef enum logic [2:0] {
    DR_IDLE      = 3'd0,
    DR_RUN       = 3'd1,
    DR_STOP_WAIT = 3'd2,  // error seen, waiting for the outstanding bursts
    DR_STOPPED   = 3'd3,
    DR_ABORT     = 3'd4   // abort, waiting for the outstanding bursts
  } dr_state_e;

  typedef enum logic [1:0] {
    SQ_LO     = 2'd0,  // low half of the address, beats to the ring end
    SQ_HI     = 2'd1,  // high half of the address
    SQ_PAGE   = 2'd2,  // number of the page after the address
    SQ_STREAM = 2'd3   // one burst per cycle
  } sq_state_e;

  // An AW between its issue and its handshake.
  typedef struct packed {
    logic [47:0] addr;
    len_t        len;
  } aw_t;

  // A burst between its issue and its B.
  typedef struct packed {
    logic [47:0] addr;
    off_t        off;
    off_t        off_end;
    idx_t        idx;
    left_t       left;
    len_t        len;
  } burst_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((AXI_ADDR_W >= 32) && (AXI_ADDR_W <= 48) && (AXI_ID_W >= 1))) begin : g_bad_param
    $error("gys_dbg_drain: AXI_ADDR_W must be 32..48, AXI_ID_W at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  dr_state_e                           state_r;
  dr_state_e                           state_nxt;
  sq_state_e                           sq_r;
  sq_state_e                           sq_nxt;
  logic                                done_r;
  off_t                                iss_off_r;
  idx_t                                iss_idx_r;
  left_t                               iss_left_r;
  off_t                                res_off_r;  // resume point: the first failed burst
  idx_t                                res_idx_r;
  left_t                               res_left_r;
  logic                                err_seen_r;  // a failure since the start or resume
  logic      [               HALF_W:0] sq_lo_r;  // setup: low half of the address, with carry
  logic      [                   47:0] nb_addr_r;  // address of the next burst
  logic      [                   47:0] nb_addr_nxt;
  page_t                               nb_page1_r;  // the page after nb_addr_r's
  page_t                               nb_page1_nxt;
  page_t                               base_page1_r;  // the page after DRAIN_BASE's
  beats_t                              to_end_r;  // beats from the next burst to the ring end
  beats_t                              to_end_nxt;
  off_t                                size_eff;  // ring size; 0 acts as one beat
  len_t                                blen_eff;
  len_t                                sat_left;  // entries left, at most 16
  len_t                                sat_4k;  // beats to the 4 KB boundary, at most 16
  len_t                                sat_end;  // beats to the ring end, at most 16
  len_t                                len_ab;
  len_t                                len_cd;
  len_t                                len_calc;
  logic      [                    8:0] pg_sum;  // address bits [11:4] plus the length
  logic                                ring_wrap;  // the burst ends at the ring end
  off_t                                off_end;
  logic                                issue;
  logic                                awq_ready;
  logic                                awq_valid;
  aw_t                                 awq_in;
  aw_t                                 awq_head;
  logic      [$clog2(AWQ_DEPTH+1)-1:0] awq_level;
  burst_t                              iss_burst;
  logic                                ob_ready;
  logic                                ob_valid;
  burst_t                              ob_head;
  logic      [  $clog2(MAX_OUT+1)-1:0] ob_level;
  logic                                wb_ready;
  logic                                wb_valid;
  len_t                                wb_len;
  len_t                                w_beat_r;
  logic                                w_fire;
  logic                                w_last;
  logic                                wq_valid;
  logic      [                  127:0] wq_data;
  logic      [ $clog2(WQ_DEPTH+1)-1:0] wq_level;
  logic      [              IDX_W+5:0] rd_credit_r;  // beats of issued bursts not yet read
  idx_t                                rd_idx_r;
  logic                                rd_en_r;
  logic                                rd_go;
  logic                                bvalid_r;  // B handshake of the cycle before
  logic      [                    1:0] bresp_r;  // its response
  logic                                b_fire;
  logic                                b_err;
  off_t                                wptr_r;
  logic      [                   47:0] err_addr_r;
  logic      [                    1:0] err_resp_r;
  logic                                err_valid_r;
  logic      [                   31:0] slverr_r;
  logic      [                   31:0] decerr_r;
  logic      [                   31:0] beats_r;
  logic                                irq_done_r;
  logic                                irq_err_r;
  logic                                flush;

  logic      [  $clog2(MAX_OUT+1)-1:0] wb_level;
  logic                                wq_ready;
  logic                                unused_status;

  // ---------------------------------------------------------------------------------------
  // Drain state
  // ---------------------------------------------------------------------------------------
  // The B channel is registered at the port (o_bready is always high, so nothing waits on
  // it): the response is acted on one cycle after the handshake, and the counters, the
  // outstanding queue and the state see a flop instead of the input port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else begin
      bvalid_r <= i_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid) begin
      bresp_r <= i_bresp;
    end
  end

  assign b_fire = bvalid_r;
  assign b_err  = b_fire && bresp_r[1];

  always_comb begin : c_state
    state_nxt = state_r;
    case (state_r)
      DR_IDLE:  if (i_start && i_trace_still) state_nxt = DR_RUN;
      DR_RUN: begin
        if (i_abort) state_nxt = DR_ABORT;
        else if (b_err) state_nxt = DR_STOP_WAIT;
        else if ((iss_left_r == '0) && (ob_level == '0) && !awq_valid) state_nxt = DR_IDLE;
      end
      DR_STOP_WAIT: begin
        if (i_abort) state_nxt = DR_ABORT;
        else if ((ob_level == '0) && !awq_valid) state_nxt = DR_STOPPED;
      end
      DR_STOPPED: begin
        if (i_abort) state_nxt = DR_IDLE;
        else if (i_resume) state_nxt = DR_RUN;
      end
      DR_ABORT: if ((ob_level == '0) && !awq_valid) state_nxt = DR_IDLE;
      default:  state_nxt = DR_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= DR_IDLE;
      done_r     <= 1'b0;
      irq_done_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      irq_done_r <= 1'b0;
      if (state_r == DR_IDLE && state_nxt == DR_RUN) done_r <= 1'b0;
      if (state_r == DR_RUN && state_nxt == DR_IDLE) begin
        done_r     <= 1'b1;
        irq_done_r <= 1'b1;
      end
    end
  end

  // Issue position: loaded by a start (from the trace) or a resume (the failed burst).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_off_r  <= '0;
      iss_idx_r  <= '0;
      iss_left_r <= '0;
    end else if (state_r == DR_IDLE && state_nxt == DR_RUN) begin
      iss_off_r  <= wptr_r;
      iss_idx_r  <= i_start_idx;
      iss_left_r <= i_held;
    end else if (state_r == DR_STOPPED && state_nxt == DR_RUN) begin
      iss_off_r  <= res_off_r;
      iss_idx_r  <= res_idx_r;
      iss_left_r <= res_left_r;
    end else if (issue) begin
      iss_off_r  <= off_end;
      iss_idx_r  <= iss_idx_r + idx_t'(len_calc);
      iss_left_r <= iss_left_r - left_t'(len_calc);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Burst sequencer. Setup (after a start or resume): SQ_LO adds the low half of the base
  // to the issue offset and takes the beats to the ring end, SQ_HI adds the high half and
  // the carry, SQ_PAGE takes the number of the page after the address. Then each cycle
  // may issue a burst: its length is the least of four values each cut to 16 beats (a few
  // gates on registers), and the next burst's address, offset, beats to the ring end and
  // entries left follow from it by short sums: the address moves within its 4 KB page
  // (an 8-bit sum of the beat bits) or to the next page (the page number register, whose
  // own increment runs on registers beside it), and returns to DRAIN_BASE at the ring end.
  // ---------------------------------------------------------------------------------------
  assign blen_eff = (i_blen == '0) ? len_t'(1) : ((i_blen > LEN_MAX) ? LEN_MAX : i_blen);
  assign size_eff = (i_size[23:4] == '0) ? off_t'(16) : {i_size[23:4], 4'd0};

  always_comb begin : c_len
    sat_left = (32'(iss_left_r) > 32'(LEN_MAX)) ? LEN_MAX : len_t'(iss_left_r);
    sat_4k   = (nb_addr_r[11:8] == 4'hF) ? (LEN_MAX - len_t'(nb_addr_r[7:4])) : LEN_MAX;
    sat_end  = (32'(to_end_r) > 32'(LEN_MAX)) ? LEN_MAX : len_t'(to_end_r);
    len_ab   = (blen_eff < sat_left) ? blen_eff : sat_left;
    len_cd   = (sat_4k < sat_end) ? sat_4k : sat_end;
    len_calc = (len_ab < len_cd) ? len_ab : len_cd;
  end

  always_comb begin : c_next
    pg_sum    = {1'b0, nb_addr_r[11:4]} + 9'(len_calc);
    ring_wrap = (to_end_r == beats_t'(len_calc));
    off_end   = ring_wrap ? '0 : iss_off_r + {15'd0, len_calc, 4'd0};
    if (ring_wrap) begin
      nb_addr_nxt  = {i_base[47:4], 4'd0};
      nb_page1_nxt = base_page1_r;
      to_end_nxt   = beats_t'(size_eff[23:4]);
    end else begin
      nb_addr_nxt  = {pg_sum[8] ? nb_page1_r : nb_addr_r[47:12], pg_sum[7:0], 4'd0};
      nb_page1_nxt = pg_sum[8] ? nb_page1_r + page_t'(1) : nb_page1_r;
      to_end_nxt   = to_end_r - beats_t'(len_calc);
    end
  end

  assign issue = (state_r == DR_RUN) && (sq_r == SQ_STREAM) && (iss_left_r != '0) && !b_err &&
      !i_abort && awq_ready && ob_ready && wb_ready;

  always_comb begin : c_sq
    sq_nxt = sq_r;
    case (sq_r)
      SQ_LO:     if (iss_left_r != '0) sq_nxt = SQ_HI;
      SQ_HI:     sq_nxt = SQ_PAGE;
      SQ_PAGE:   sq_nxt = SQ_STREAM;
      SQ_STREAM: ;
      default:   sq_nxt = SQ_LO;
    endcase
    if (state_r != DR_RUN) sq_nxt = SQ_LO;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sq_r <= SQ_LO;
    else sq_r <= sq_nxt;
  end

  // Setup and streaming position (datapath: every use follows a setup).
  always_ff @(posedge i_clk) begin
    base_page1_r <= i_base[47:12] + page_t'(1);
    if (sq_r == SQ_LO) begin
      sq_lo_r  <= {1'b0, i_base[HALF_W-1:0]} + {1'b0, iss_off_r};
      to_end_r <= beats_t'((size_eff - iss_off_r) >> 4);
    end else if (issue) begin
      to_end_r <= to_end_nxt;
    end
    if (sq_r == SQ_HI) begin
      nb_addr_r <= {i_base[47:HALF_W] + (48 - HALF_W)'(sq_lo_r[HALF_W]), sq_lo_r[HALF_W-1:0]};
    end else if (issue) begin
      nb_addr_r <= nb_addr_nxt;
    end
    if (sq_r == SQ_PAGE) begin
      nb_page1_r <= nb_addr_r[47:12] + page_t'(1);
    end else if (issue) begin
      nb_page1_r <= nb_page1_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // AW queue, outstanding bursts, W burst lengths
  // ---------------------------------------------------------------------------------------
  assign awq_in = '{addr: nb_addr_r, len: len_calc};

  gys_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(AWQ_DEPTH)
  ) u_aw_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (1'b0),
      .i_wr_valid(issue),
      .o_wr_ready(awq_ready),
      .i_wr_data (awq_in),
      .o_rd_valid(awq_valid),
      .i_rd_ready(i_awready),
      .o_rd_data (awq_head),
      .o_level   (awq_level)
  );

  always_comb begin : c_burst
    iss_burst         = '0;
    iss_burst.addr    = nb_addr_r;
    iss_burst.off     = iss_off_r;
    iss_burst.off_end = off_end;
    iss_burst.idx     = iss_idx_r;
    iss_burst.left    = iss_left_r;
    iss_burst.len     = len_calc;
  end

  gys_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_OUT)
  ) u_out_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (1'b0),
      .i_wr_valid(issue),
      .o_wr_ready(ob_ready),
      .i_wr_data (iss_burst),
      .o_rd_valid(ob_valid),
      .i_rd_ready(b_fire),
      .o_rd_data (ob_head),
      .o_level   (ob_level)
  );

  gys_fifo #(
      .WIDTH($bits(len_t)),
      .DEPTH(MAX_OUT)
  ) u_wlen_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (1'b0),
      .i_wr_valid(issue),
      .o_wr_ready(wb_ready),
      .i_wr_data (len_calc),
      .o_rd_valid(wb_valid),
      .i_rd_ready(w_fire && w_last),
      .o_rd_data (wb_len),
      .o_level   (wb_level)
  );

  // ---------------------------------------------------------------------------------------
  // RAM reads for the beats of issued bursts, into the W FIFO
  // ---------------------------------------------------------------------------------------
  assign rd_go = (rd_credit_r != '0) && (32'(wq_level) + 32'(rd_en_r) < WQ_DEPTH);
  assign flush = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_credit_r <= '0;
      rd_en_r     <= 1'b0;
      rd_idx_r    <= '0;
    end else begin
      rd_credit_r <= rd_credit_r + (IDX_W + 6)'(issue ? len_calc : 5'd0) - (IDX_W + 6)'(rd_go);
      rd_en_r <= rd_go;
      if (state_r == DR_IDLE && state_nxt == DR_RUN) rd_idx_r <= i_start_idx;
      else if (state_r == DR_STOPPED && state_nxt == DR_RUN) rd_idx_r <= res_idx_r;
      else if (rd_go) rd_idx_r <= rd_idx_r + idx_t'(1);
    end
  end

  assign o_rd_en  = rd_go;
  assign o_rd_idx = rd_idx_r;

  gys_fifo #(
      .WIDTH(128),
      .DEPTH(WQ_DEPTH)
  ) u_wdata_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_wr_valid(rd_en_r),
      .o_wr_ready(wq_ready),
      .i_wr_data (i_rd_data),
      .o_rd_valid(wq_valid),
      .i_rd_ready(w_fire),
      .o_rd_data (wq_data),
      .o_level   (wq_level)
  );

  // W beats: each burst's beats in order, WLAST on its last.
  assign w_last = wb_valid && (w_beat_r + len_t'(1) == wb_len);
  assign w_fire = wq_valid && wb_valid && i_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_beat_r <= '0;
    else if (w_fire) w_beat_r <= w_last ? '0 : w_beat_r + len_t'(1);
  end

  // ---------------------------------------------------------------------------------------
  // B responses: counts, the first failure, the acknowledged offset, the resume point
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r      <= '0;
      err_addr_r  <= '0;
      err_resp_r  <= '0;
      err_valid_r <= 1'b0;
      slverr_r    <= '0;
      decerr_r    <= '0;
      beats_r     <= '0;
      err_seen_r  <= 1'b0;
      res_off_r   <= '0;
      res_idx_r   <= '0;
      res_left_r  <= '0;
      irq_err_r   <= 1'b0;
    end else begin
      irq_err_r <= b_err;
      if (i_ptr_reset && state_r == DR_IDLE) wptr_r <= '0;
      if (state_r == DR_IDLE && state_nxt == DR_RUN) begin
        err_valid_r <= 1'b0;
        slverr_r    <= '0;
        decerr_r    <= '0;
        beats_r     <= '0;
        err_seen_r  <= 1'b0;
      end else if (state_r == DR_STOPPED && state_nxt == DR_RUN) begin
        err_seen_r <= 1'b0;
      end else if (b_fire) begin
        if (!bresp_r[1]) begin
          beats_r <= beats_r + 32'(ob_head.len);
          if (!err_seen_r) wptr_r <= ob_head.off_end;
        end else begin
          if (bresp_r == RESP_SLVERR) slverr_r <= slverr_r + 32'd1;
          if (bresp_r == RESP_DECERR) decerr_r <= decerr_r + 32'd1;
          if (!err_valid_r) begin
            err_valid_r <= 1'b1;
            err_addr_r  <= ob_head.addr;
            err_resp_r  <= bresp_r;
          end
          if (!err_seen_r) begin
            err_seen_r <= 1'b1;
            res_off_r  <= ob_head.off;
            res_idx_r  <= ob_head.idx;
            res_left_r <= ob_head.left;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign unused_status = ^{wb_level, wq_ready, awq_level, i_size[3:0]};
  assign o_awvalid     = awq_valid;
  assign o_awid        = '0;
  assign o_awaddr      = awq_head.addr[AXI_ADDR_W-1:0];
  assign o_awlen       = 8'(awq_head.len - len_t'(1));
  assign o_awsize      = AXSIZE_16B;
  assign o_awburst     = AXBURST_INCR;
  assign o_awcache     = AXCACHE_NB;
  assign o_awprot      = 3'b000;
  assign o_wvalid      = wq_valid && wb_valid;
  assign o_wdata       = wq_data;
  assign o_wstrb       = '1;
  assign o_wlast       = w_last;
  assign o_bready      = 1'b1;
  assign o_busy        = (state_r == DR_RUN) || (state_r == DR_STOP_WAIT) || (state_r == DR_ABORT);
  assign o_stopped     = (state_r == DR_STOP_WAIT) || (state_r == DR_STOPPED);
  assign o_done        = done_r;
  assign o_active      = (state_r != DR_IDLE);
  assign o_outstanding = ob_level;
  assign o_wptr        = wptr_r;
  assign o_err_addr    = err_addr_r;
  assign o_err_resp    = err_resp_r;
  assign o_err_valid   = err_valid_r;
  assign o_slverr_cnt  = slverr_r;
  assign o_decerr_cnt  = decerr_r;
  assign o_beats       = beats_r;
  assign o_irq_done    = irq_done_r;
  assign o_irq_axi_err = irq_err_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // AW holds its address and length until accepted.
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ))
  else $error("gys_dbg_drain: AW changed before it was accepted");

  // W holds its data until accepted.
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ))
  else $error("gys_dbg_drain: W changed before it was accepted");

  // No burst crosses a 4 KB boundary or the ring end, or is empty; the streaming position
  // (address, beats to the ring end) agrees with the issue offset.
  a_burst_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (len_calc != '0) && (len_calc <= LEN_MAX) &&
      ((13'(nb_addr_r[11:4]) + 13'(len_calc)) <= 13'd256))
  else $error("gys_dbg_drain: burst crosses 4 KB or is empty");

  a_burst_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> (25'(iss_off_r) + 25'({len_calc, 4'd0}) <= 25'(size_eff)) &&
      (nb_addr_r == {i_base[47:4], 4'd0} + 48'(iss_off_r)) &&
      (32'(to_end_r) * 16 == 32'(size_eff) - 32'(iss_off_r)))
  else $error("gys_dbg_drain: burst position inconsistent or past the ring end");

  // The page-number register is one above the address's page while streaming.
  a_page1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sq_r == SQ_STREAM) |-> (nb_page1_r == nb_addr_r[47:12] + page_t'(1)))
  else $error("gys_dbg_drain: next-page register out of step");

  // Every B belongs to an outstanding burst, with this master's ID.
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> ob_valid && (i_bid == '0))
  else $error("gys_dbg_drain: B without an outstanding burst");

  // Every read's data has room in the W FIFO.
  a_wq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en_r |-> (32'(wq_level) < WQ_DEPTH))
  else $error("gys_dbg_drain: W FIFO overflow");
`endif

endmodule
