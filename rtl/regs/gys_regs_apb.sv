// gys_regs_apb: APB4 slave of gys_regs and the arbiter of the APB-domain register file.
//
// Function:   decodes each access in its setup cycle (registered: block, word, route). An
//             access to the GEN, TUNE, TSTAB or INJ block completes in its first access cycle
//             on gys_regs_store; an unmapped address completes there with PSLVERR; any other
//             access (STATUS, IRQ, DBG, SB, REMOTE) is handed to the core-domain request path
//             and waits for its answer. Remote accesses to the register file (i_sto_*, from the
//             core domain) use the store port in any cycle that is not a local store access
//             cycle: a remote access waits at most one cycle and never behind a local access
//             that waits for the core domain or the far end. LAST_ACCESS records each local
//             access.
// Latency:    store blocks: PREADY in the first access cycle (no wait state). Core blocks:
//             PREADY one cycle after the answer arrives. Remote store access: answered from
//             the cycle after its strobe.
// Handshakes: APB4. i_sto_req_valid is a strobe; i_sto_req holds until o_sto_rsp_valid (the
//             caller's crossing register), and no new strobe comes before the answer.
//             o_loc_req_valid/i_loc_req_ready; i_loc_rsp_valid strobe.
module gys_regs_apb (
    // Clock and reset (APB domain)
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // APB4 slave
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  gys_reg_pkg::reg_addr_t       i_paddr,
    input  gys_reg_pkg::reg_data_t       i_pwdata,
    input  logic                   [3:0] i_pstrb,
    input  logic                   [2:0] i_pprot,
    output logic                         o_pready,
    output gys_reg_pkg::reg_data_t       o_prdata,
    output logic                         o_pslverr,
    // Register file access port (gys_regs_store)
    output logic                         o_acc_valid,
    output logic                         o_acc_write,
    output gys_regs_pkg::sdec_t          o_acc_dec,
    output gys_reg_pkg::reg_data_t       o_acc_wdata,
    output logic                   [3:0] o_acc_wstrb,
    input  gys_reg_pkg::reg_data_t       i_acc_rdata,
    input  logic                         i_acc_err,
    output gys_reg_pkg::reg_data_t       o_last_access,
    // Local accesses to the core-domain blocks (to gys_regs_core)
    output logic                         o_loc_req_valid,
    input  logic                         i_loc_req_ready,
    output gys_reg_pkg::reg_req_t        o_loc_req,
    input  logic                         i_loc_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t        i_loc_rsp,
    // Remote accesses to the register file (from gys_regs_core)
    input  logic                         i_sto_req_valid,
    input  gys_reg_pkg::reg_req_t        i_sto_req,
    output logic                         o_sto_rsp_valid,
    input  logic                         i_sto_rsp_ready,
    output gys_reg_pkg::reg_rsp_t        o_sto_rsp
);

  import gys_reg_pkg::*;
  import gys_regs_pkg::*;

  // Route of a local access, decided in its setup cycle.
  typedef enum logic [1:0] {
    LR_STORE = 2'd0,
    LR_CORE  = 2'd1,
    LR_ERR   = 2'd2
  } lroute_e;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic      setup;  // APB setup cycle
  logic      access;  // APB access cycle
  logic      done;  // access completes this cycle
  logic      loc_acc;  // local access to the store this cycle
  logic      sto_exec;  // remote access to the store this cycle
  route_e    rt;

  sdec_t     loc_dec_r;
  lroute_e   loc_rt_r;
  logic      loc_pend_r;  // core-domain request not yet handed over
  logic      loc_pend_nxt;
  logic      core_done_r;  // core-domain answer arrived
  logic      core_done_nxt;
  reg_rsp_t  core_rsp_r;
  sdec_t     sto_dec_r;
  logic      sto_pend_r;
  logic      sto_pend_nxt;
  reg_data_t last_r;

  // ---------------------------------------------------------------------------------------
  // Setup-cycle decode (registered)
  // ---------------------------------------------------------------------------------------
  assign setup  = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign rt     = route(i_paddr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loc_dec_r <= '0;
      loc_rt_r  <= LR_ERR;
    end else if (setup) begin
      loc_dec_r <= sdec(i_paddr);
      case (rt)
        RT_STORE: loc_rt_r <= LR_STORE;
        RT_ERR:   loc_rt_r <= LR_ERR;
        default:  loc_rt_r <= LR_CORE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Core-domain requests: handed over after the setup cycle, answered later
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_loc_pend
    loc_pend_nxt = loc_pend_r;
    if (setup && (rt != RT_STORE) && (rt != RT_ERR)) begin
      loc_pend_nxt = 1'b1;
    end else if (o_loc_req_valid && i_loc_req_ready) begin
      loc_pend_nxt = 1'b0;
    end
  end

  always_comb begin : c_core_done
    core_done_nxt = core_done_r;
    if (i_loc_rsp_valid) begin
      core_done_nxt = 1'b1;
    end else if (done) begin
      core_done_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loc_pend_r  <= 1'b0;
      core_done_r <= 1'b0;
    end else begin
      loc_pend_r  <= loc_pend_nxt;
      core_done_r <= core_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_loc_rsp_valid) begin
      core_rsp_r <= i_loc_rsp;
    end
  end

  // The APB master holds address, direction, data and strobes through the access phase.
  assign o_loc_req_valid = loc_pend_r;
  assign o_loc_req.write = i_pwrite;
  assign o_loc_req.addr  = i_paddr;
  assign o_loc_req.wdata = i_pwdata;
  assign o_loc_req.wstrb = i_pstrb;

  // ---------------------------------------------------------------------------------------
  // APB completion
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_apb_rsp
    o_pready  = 1'b0;
    o_prdata  = '0;
    o_pslverr = 1'b0;
    if (access) begin
      case (loc_rt_r)
        LR_STORE: begin
          o_pready  = 1'b1;
          o_prdata  = i_acc_rdata;
          o_pslverr = i_acc_err;
        end
        LR_CORE: begin
          o_pready  = core_done_r;
          o_prdata  = core_done_r ? core_rsp_r.rdata : '0;
          o_pslverr = core_done_r && core_rsp_r.err;
        end
        default: begin
          o_pready  = 1'b1;
          o_pslverr = 1'b1;
        end
      endcase
    end
  end

  assign done = access && o_pready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else if (done) begin
      last_r <= {22'd0, o_pslverr, i_pwrite, 5'd0, i_pprot};
    end
  end

  assign o_last_access = last_r;

  // ---------------------------------------------------------------------------------------
  // Store port: the local access in its access cycle, remote accesses in any other cycle
  // ---------------------------------------------------------------------------------------
  assign loc_acc = access && (loc_rt_r == LR_STORE);
  assign sto_exec = sto_pend_r && !loc_acc && i_sto_rsp_ready;

  always_comb begin : c_sto_pend
    sto_pend_nxt = sto_pend_r;
    if (i_sto_req_valid) begin
      sto_pend_nxt = 1'b1;
    end else if (sto_exec) begin
      sto_pend_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sto_pend_r <= 1'b0;
      sto_dec_r  <= '0;
    end else begin
      sto_pend_r <= sto_pend_nxt;
      if (i_sto_req_valid) begin
        sto_dec_r <= sdec(i_sto_req.addr);
      end
    end
  end

  assign o_acc_valid = loc_acc || sto_exec;
  assign o_acc_write = loc_acc ? i_pwrite : i_sto_req.write;
  assign o_acc_dec = loc_acc ? loc_dec_r : sto_dec_r;
  assign o_acc_wdata = loc_acc ? i_pwdata : i_sto_req.wdata;
  assign o_acc_wstrb = loc_acc ? i_pstrb : i_sto_req.wstrb;

  assign o_sto_rsp_valid = sto_exec;
  assign o_sto_rsp.rdata = i_acc_rdata;
  assign o_sto_rsp.err = i_acc_err;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The master's hold rules (APB4) are checked at the block's pins (gys_c2c), where the reset
  // input is seen: this block's reset is the synchronized one, which arrives some cycles after
  // the master may have ended a transfer for the reset.

  // A store access lasts one cycle.
  a_store_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_acc |-> o_pready);

  // No core-domain request is handed over while the previous answer is still pending.
  a_loc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loc_req_valid |-> !core_done_r);

  // One remote access at a time.
  a_sto_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sto_req_valid |-> !sto_pend_r);

  // A remote access waits at most one cycle for the port when its answer can go.
  a_sto_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sto_pend_r && i_sto_rsp_ready && loc_acc) |=> !sto_pend_r || !i_sto_rsp_ready ||
      sto_exec);
`endif

endmodule
