// gys_regs_core: core-domain request path of gys_regs: local APB accesses to the core blocks,
// remote accesses from the far end, and the register bus to the core-domain targets.
//
// Function:   two independent request paths. The local path takes the APB's requests to the
//             STATUS, IRQ, DBG, SB and REMOTE blocks across a gys_bus_sync; a REMOTE window
//             access goes to its own port (o_win_*) and waits there for the far end, holding
//             nothing else. The remote path takes one far-end request at a time (i_rmt_*), in
//             order: GEN, TUNE, TSTAB and INJ go across a gys_bus_sync to the APB-domain
//             register file, which serves them between local accesses. Both paths share one
//             executor for STATUS/IRQ (gys_regs_stat), DBG and SB, one request at a time,
//             alternating when both wait; every one of these targets answers in bounded time.
//             So a remote access never waits for a window access (no deadlock when both dies
//             access each other's window at once). Unmapped addresses, and remote accesses at
//             or above 0x8000, answer with an error.
// Latency:    STATUS/IRQ: 3 core cycles after the request is decoded; DBG, SB: the target's
//             latency plus 2; each crossing STAGES+1 destination cycles plus sampling.
// Handshakes: register bus ports: single-cycle request strobe, one request outstanding per
//             port, one rsp_valid strobe per request. i_rmt_*: valid/ready request, holds
//             until accepted; o_rmt_rsp_valid strobe, one per request, in request order.
module gys_regs_core (
    // APB domain: clock, reset, local requests and the register file port
    input  logic                  i_clk_apb,
    input  logic                  i_rst_apb_n,
    input  logic                  i_loc_req_valid,
    output logic                  o_loc_req_ready,
    input  gys_reg_pkg::reg_req_t i_loc_req,
    output logic                  o_loc_rsp_valid,
    output gys_reg_pkg::reg_rsp_t o_loc_rsp,
    output logic                  o_sto_req_valid,
    output gys_reg_pkg::reg_req_t o_sto_req,
    input  logic                  i_sto_rsp_valid,
    output logic                  o_sto_rsp_ready,
    input  gys_reg_pkg::reg_rsp_t i_sto_rsp,
    // Core domain: clock and reset
    input  logic                  i_clk_core,
    input  logic                  i_rst_core_n,
    // STATUS and IRQ blocks (gys_regs_stat)
    output logic                  o_stat_req_valid,
    output gys_reg_pkg::reg_req_t o_stat_req,
    input  logic                  i_stat_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t i_stat_rsp,
    // DBG block target (gys_dbg)
    output logic                  o_dbg_req_valid,
    output gys_reg_pkg::reg_req_t o_dbg_req,
    input  logic                  i_dbg_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t i_dbg_rsp,
    // SB block target (gys_sb)
    output logic                  o_sb_req_valid,
    output gys_reg_pkg::reg_req_t o_sb_req,
    input  logic                  i_sb_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t i_sb_rsp,
    // REMOTE window target (gys_sb): offset in the far end's space
    output logic                  o_win_req_valid,
    output gys_reg_pkg::reg_req_t o_win_req,
    input  logic                  i_win_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t i_win_rsp,
    // Remote accesses from the far end (gys_sb)
    input  logic                  i_rmt_req_valid,
    output logic                  o_rmt_req_ready,
    input  gys_reg_pkg::reg_req_t i_rmt_req,
    output logic                  o_rmt_rsp_valid,
    output gys_reg_pkg::reg_rsp_t o_rmt_rsp
);

  import gys_reg_pkg::*;
  import gys_regs_pkg::*;

  localparam int unsigned REQ_W = $bits(reg_req_t);
  localparam int unsigned RSP_W = $bits(reg_rsp_t);

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  // Local path
  logic     lq_valid;  // local request arrived (strobe)
  reg_req_t lq_data;  // held by the crossing until the next request
  logic     loc_v_r;  // local request being served
  logic     loc_wait_r;  // issued, waiting for its answer
  route_e   loc_rt_r;
  logic     lr_pend_r;  // answer waiting for its crossing
  reg_rsp_t lr_rsp_r;
  logic     lr_ready;
  logic     loc_done;
  reg_rsp_t loc_rsp;
  // Remote path
  logic     rm_v_r;
  logic     rm_wait_r;
  route_e   rm_rt_r;
  reg_req_t rm_req_r;
  logic     sq_pend_r;  // request waiting for its crossing to the register file
  logic     sq_ready;
  logic     sr_valid;
  reg_rsp_t sr_data;
  logic     rm_done;
  reg_rsp_t rm_rsp;
  logic     rm_rsp_v_r;
  reg_rsp_t rm_rsp_r;
  // Executor
  logic     want_loc;
  logic     want_rmt;
  logic     gnt_loc;
  logic     gnt_rmt;
  logic     ex_busy_r;
  logic     ex_issue_r;  // request strobe this cycle
  logic     ex_rmt_r;  // serving the remote path
  logic     ex_last_rmt_r;  // the last grant went to the remote path
  route_e   ex_rt_r;
  reg_req_t ex_req;
  logic     ex_rsp_valid;
  reg_rsp_t ex_rsp;

  // ---------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------
  gys_bus_sync #(
      .WIDTH(REQ_W)
  ) u_lq_sync (
      .i_src_clk  (i_clk_apb),
      .i_src_rst_n(i_rst_apb_n),
      .i_src_valid(i_loc_req_valid),
      .o_src_ready(o_loc_req_ready),
      .i_src_data (i_loc_req),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_rst_core_n),
      .o_dst_valid(lq_valid),
      .o_dst_data (lq_data)
  );

  gys_bus_sync #(
      .WIDTH(RSP_W)
  ) u_lr_sync (
      .i_src_clk  (i_clk_core),
      .i_src_rst_n(i_rst_core_n),
      .i_src_valid(lr_pend_r),
      .o_src_ready(lr_ready),
      .i_src_data (lr_rsp_r),
      .i_dst_clk  (i_clk_apb),
      .i_dst_rst_n(i_rst_apb_n),
      .o_dst_valid(o_loc_rsp_valid),
      .o_dst_data (o_loc_rsp)
  );

  gys_bus_sync #(
      .WIDTH(REQ_W)
  ) u_sq_sync (
      .i_src_clk  (i_clk_core),
      .i_src_rst_n(i_rst_core_n),
      .i_src_valid(sq_pend_r),
      .o_src_ready(sq_ready),
      .i_src_data (rm_req_r),
      .i_dst_clk  (i_clk_apb),
      .i_dst_rst_n(i_rst_apb_n),
      .o_dst_valid(o_sto_req_valid),
      .o_dst_data (o_sto_req)
  );

  gys_bus_sync #(
      .WIDTH(RSP_W)
  ) u_sr_sync (
      .i_src_clk  (i_clk_apb),
      .i_src_rst_n(i_rst_apb_n),
      .i_src_valid(i_sto_rsp_valid),
      .o_src_ready(o_sto_rsp_ready),
      .i_src_data (i_sto_rsp),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_rst_core_n),
      .o_dst_valid(sr_valid),
      .o_dst_data (sr_data)
  );

  // ---------------------------------------------------------------------------------------
  // Executor: STATUS/IRQ, DBG and SB, one request at a time for both paths
  // ---------------------------------------------------------------------------------------
  function automatic logic exec_route(route_e r);
    return (r == RT_STAT) || (r == RT_DBG) || (r == RT_SB);
  endfunction

  assign want_loc = loc_v_r && !loc_wait_r && exec_route(loc_rt_r);
  assign want_rmt = rm_v_r && !rm_wait_r && exec_route(rm_rt_r);
  assign gnt_loc  = !ex_busy_r && want_loc && (!want_rmt || ex_last_rmt_r);
  assign gnt_rmt  = !ex_busy_r && want_rmt && !gnt_loc;

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      ex_busy_r     <= 1'b0;
      ex_issue_r    <= 1'b0;
      ex_rmt_r      <= 1'b0;
      ex_last_rmt_r <= 1'b0;
      ex_rt_r       <= RT_ERR;
    end else begin
      ex_issue_r <= gnt_loc || gnt_rmt;
      if (gnt_loc || gnt_rmt) begin
        ex_busy_r     <= 1'b1;
        ex_rmt_r      <= gnt_rmt;
        ex_last_rmt_r <= gnt_rmt;
        ex_rt_r       <= gnt_rmt ? rm_rt_r : loc_rt_r;
      end else if (ex_rsp_valid) begin
        ex_busy_r <= 1'b0;
      end
    end
  end

  assign ex_req           = ex_rmt_r ? rm_req_r : lq_data;

  assign o_stat_req_valid = ex_issue_r && (ex_rt_r == RT_STAT);
  assign o_dbg_req_valid  = ex_issue_r && (ex_rt_r == RT_DBG);
  assign o_sb_req_valid   = ex_issue_r && (ex_rt_r == RT_SB);
  assign o_stat_req       = ex_req;
  assign o_dbg_req        = ex_req;
  assign o_sb_req         = ex_req;

  always_comb begin : c_ex_rsp
    ex_rsp_valid = 1'b0;
    ex_rsp       = '0;
    if (ex_busy_r) begin
      case (ex_rt_r)
        RT_STAT: begin
          ex_rsp_valid = i_stat_rsp_valid;
          ex_rsp       = i_stat_rsp;
        end
        RT_DBG: begin
          ex_rsp_valid = i_dbg_rsp_valid;
          ex_rsp       = i_dbg_rsp;
        end
        RT_SB: begin
          ex_rsp_valid = i_sb_rsp_valid;
          ex_rsp       = i_sb_rsp;
        end
        default: begin
          ex_rsp_valid = 1'b0;
          ex_rsp       = '0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Local path
  // ---------------------------------------------------------------------------------------
  assign o_win_req_valid = loc_v_r && !loc_wait_r && (loc_rt_r == RT_WIN);
  assign o_win_req       = lq_data;

  always_comb begin : c_loc_done
    loc_done = 1'b0;
    loc_rsp  = '0;
    if (loc_v_r) begin
      if (!exec_route(loc_rt_r) && (loc_rt_r != RT_WIN)) begin
        loc_done = 1'b1;
        loc_rsp  = '{rdata: '0, err: 1'b1};
      end else if ((loc_rt_r == RT_WIN) && loc_wait_r && i_win_rsp_valid) begin
        loc_done = 1'b1;
        loc_rsp  = i_win_rsp;
      end else if (ex_rsp_valid && !ex_rmt_r) begin
        loc_done = 1'b1;
        loc_rsp  = ex_rsp;
      end
    end
  end

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      loc_v_r    <= 1'b0;
      loc_wait_r <= 1'b0;
      loc_rt_r   <= RT_ERR;
      lr_pend_r  <= 1'b0;
    end else begin
      if (lq_valid) begin
        loc_v_r  <= 1'b1;
        loc_rt_r <= route(lq_data.addr);
      end else if (loc_done) begin
        loc_v_r <= 1'b0;
      end
      if (loc_done) begin
        loc_wait_r <= 1'b0;
      end else if (o_win_req_valid || gnt_loc) begin
        loc_wait_r <= 1'b1;
      end
      if (loc_done) begin
        lr_pend_r <= 1'b1;
      end else if (lr_ready) begin
        lr_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk_core) begin
    if (loc_done) begin
      lr_rsp_r <= loc_rsp;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Remote path: one request at a time, answered in order
  // ---------------------------------------------------------------------------------------
  assign o_rmt_req_ready = !rm_v_r && !rm_rsp_v_r;

  always_comb begin : c_rm_done
    rm_done = 1'b0;
    rm_rsp  = '0;
    if (rm_v_r) begin
      if (rm_rt_r == RT_STORE) begin
        rm_done = sr_valid;
        rm_rsp  = sr_data;
      end else if (!exec_route(rm_rt_r)) begin
        // Unmapped, or the window: the far end cannot reach through to a third register file.
        rm_done = 1'b1;
        rm_rsp  = '{rdata: '0, err: 1'b1};
      end else if (ex_rsp_valid && ex_rmt_r) begin
        rm_done = 1'b1;
        rm_rsp  = ex_rsp;
      end
    end
  end

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      rm_v_r     <= 1'b0;
      rm_wait_r  <= 1'b0;
      rm_rt_r    <= RT_ERR;
      sq_pend_r  <= 1'b0;
      rm_rsp_v_r <= 1'b0;
    end else begin
      if (i_rmt_req_valid && o_rmt_req_ready) begin
        rm_v_r  <= 1'b1;
        rm_rt_r <= route(i_rmt_req.addr);
      end else if (rm_done) begin
        rm_v_r <= 1'b0;
      end
      if (rm_done) begin
        rm_wait_r <= 1'b0;
      end else if (gnt_rmt || (sq_pend_r && sq_ready)) begin
        rm_wait_r <= 1'b1;
      end
      if (rm_v_r && !rm_wait_r && !sq_pend_r && (rm_rt_r == RT_STORE)) begin
        sq_pend_r <= 1'b1;
      end else if (sq_ready) begin
        sq_pend_r <= 1'b0;
      end
      rm_rsp_v_r <= rm_done;
    end
  end

  always_ff @(posedge i_clk_core) begin
    if (i_rmt_req_valid && o_rmt_req_ready) begin
      rm_req_r <= i_rmt_req;
    end
    if (rm_done) begin
      rm_rsp_r <= rm_rsp;
    end
  end

  assign o_rmt_rsp_valid = rm_rsp_v_r;
  assign o_rmt_rsp       = rm_rsp_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One grant at a time, and only while the executor is free.
  a_gnt_onehot :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      !(gnt_loc && gnt_rmt) && (!(gnt_loc || gnt_rmt) || !ex_busy_r));

  // A new local request never arrives while the previous one is being served.
  a_loc_one :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      lq_valid |-> !loc_v_r && !lr_pend_r);

  // Answers: each crossing is free when its answer goes.
  a_lr_free :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n) loc_done |-> !lr_pend_r);

  // No response strobe of a target arrives without its request outstanding.
  a_dbg_rsp :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      i_dbg_rsp_valid |-> ex_busy_r && (ex_rt_r == RT_DBG) && !ex_issue_r);

  a_sb_rsp :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      i_sb_rsp_valid |-> ex_busy_r && (ex_rt_r == RT_SB) && !ex_issue_r);

  a_win_rsp :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      i_win_rsp_valid |-> loc_v_r && loc_wait_r && (loc_rt_r == RT_WIN));

  // The remote request holds until accepted.
  a_rmt_hold :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      (i_rmt_req_valid && !o_rmt_req_ready) |=> i_rmt_req_valid && $stable(
      i_rmt_req
  ));
`endif

endmodule
