// gys_regs_store: APB-domain register file of gys_regs: the GEN, TUNE (shadows), TSTAB
// (shadows) and INJ blocks.
//
// Function:   one access port, used in turn by the local APB and by remote accesses. The
//             address comes already decoded (gys_regs_pkg::sdec_t, registered by the caller),
//             so this cycle only selects the word: read data and error are combinational,
//             writes take effect at the end of the cycle. RW words merge the enabled bytes;
//             WO words (APPLY, CMD, FORCE_FAIL, INJ_CMD) give single-cycle command pulses;
//             a write to a RO word is an error and changes nothing; a write with no byte
//             enabled does nothing and is no error. The shadows are given out whole.
// Latency:    read data and error in the access cycle; written values and command pulses
//             from the next cycle.
// Handshakes: i_acc_valid for one cycle per access.
module gys_regs_store #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned REPLAY_DEPTH = 64,
    parameter int unsigned RXBUF_BYTES = 32768,
    parameter int unsigned TRACE_DEPTH = 2048,
    parameter int unsigned NUM_COUNTERS = 64,
    parameter int unsigned DESKEW_DEPTH = 16,
    // Derived; not to be overridden.
    parameter int unsigned NUM_PHY = NUM_LANES + 1
) (
    // Clock and reset (APB domain)
    input logic i_clk,
    input logic i_rst_n,
    // Access port
    input logic i_acc_valid,
    input logic i_acc_write,
    input gys_regs_pkg::sdec_t i_acc_dec,
    input gys_reg_pkg::reg_data_t i_acc_wdata,
    input logic [3:0] i_acc_wstrb,
    output gys_reg_pkg::reg_data_t o_acc_rdata,
    output logic o_acc_err,
    // Read-only words kept elsewhere
    input gys_reg_pkg::reg_data_t i_apply_status,
    input gys_reg_pkg::reg_data_t i_last_access,
    input gys_reg_pkg::reg_data_t i_inj_count,
    // Shadows and controls
    output gys_reg_pkg::reg_data_t [gys_regs_pkg::TUNE_WORDS-1:0] o_tune,
    output logic [gys_pkg::TS_ENTRIES-1:0][gys_cfg_pkg::MAX_VCS-1:0] o_tstab,
    output logic o_link_disable,
    output gys_reg_pkg::reg_data_t o_inj_ctrl,
    output logic [23:0] o_inj_spacing,
    output gys_reg_pkg::reg_data_t o_inj_fec_word,
    // Command pulses
    output logic o_apply_go,
    output logic o_sw_retrain,
    output logic o_clear_failed,
    output logic [NUM_PHY-1:0] o_force_fail,
    output logic o_inj_go,
    output logic o_inj_stop
);

  import gys_reg_pkg::*;
  import gys_regs_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if ((NUM_VCS > gys_cfg_pkg::MAX_VCS) || (NUM_LANES > gys_cfg_pkg::MAX_LANES) ||
      (NUM_PHY != NUM_LANES + 1)) begin : g_bad_params
    $error("gys_regs_store: NUM_VCS, NUM_LANES out of range or NUM_PHY overridden");
  end

  localparam int unsigned ROW_BYTES = 8 * NUM_LANES;
  localparam logic [31:0] ID_WORD = {ID_MAGIC, ID_VERSION, gys_pkg::cfg_id(NUM_VCS, NUM_LANES)};
  localparam logic [31:0] CONFIG0_WORD = {
    8'($clog2(TRACE_DEPTH)), 8'($clog2(REPLAY_DEPTH)), 8'(NUM_VCS), 8'(NUM_LANES)
  };
  localparam logic [31:0] CONFIG1_WORD = {
    8'd0, 8'(DESKEW_DEPTH), 8'(NUM_COUNTERS), 8'($clog2(RXBUF_BYTES))
  };
  localparam logic [gys_cfg_pkg::MAX_VCS-1:0] VC_MASK = (gys_cfg_pkg::MAX_VCS)'(ones(NUM_VCS));

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  reg_data_t                                            wmask;  // enabled bytes of the write
  logic                                                 wr;  // write with a byte enabled
  logic                                                 wr_gen;
  logic                                                 wr_tune;
  logic                                                 wr_tstab;
  logic                                                 wr_inj;
  logic                                                 ro_word;
  reg_data_t                                            rd_gen;
  reg_data_t                                            rd_tune;
  reg_data_t                                            rd_tstab;
  reg_data_t                                            rd_inj;

  reg_data_t                                            scratch_r;
  logic                                                 control_r;
  reg_data_t [TUNE_WORDS-1:0]                           tune_r;
  logic      [TS_ENTRIES-1:0][gys_cfg_pkg::MAX_VCS-1:0] tstab_r;
  reg_data_t                                            inj_ctrl_r;
  logic      [          23:0]                           inj_spacing_r;
  reg_data_t                                            inj_fec_r;
  logic                                                 apply_go_r;
  logic                                                 sw_retrain_r;
  logic                                                 clear_failed_r;
  logic      [   NUM_PHY-1:0]                           force_fail_r;
  logic                                                 inj_go_r;
  logic                                                 inj_stop_r;

  // ---------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_ro
    ro_word = 1'b0;
    if (i_acc_dec.gen) begin
      ro_word = (i_acc_dec.word == GW_ID) || (i_acc_dec.word == GW_CONFIG0) ||
          (i_acc_dec.word == GW_CONFIG1) || (i_acc_dec.word == GW_APPLY_STATUS) ||
          (i_acc_dec.word == GW_LAST_ACCESS);
    end else if (i_acc_dec.inj) begin
      ro_word = (i_acc_dec.word == IW_COUNT);
    end
  end

  assign wmask = strb_mask(i_acc_wstrb);
  assign wr = i_acc_valid && i_acc_write && (i_acc_wstrb != '0) && i_acc_dec.mapped && !ro_word;
  assign wr_gen = wr && i_acc_dec.gen;
  assign wr_tune = wr && i_acc_dec.tune;
  assign wr_tstab = wr && i_acc_dec.tstab;
  assign wr_inj = wr && i_acc_dec.inj;

  assign o_acc_err = !i_acc_dec.mapped || (i_acc_write && ro_word && (i_acc_wstrb != '0));

  // ---------------------------------------------------------------------------------------
  // Read multiplexer: one block at most is selected
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_rd_gen
    case (i_acc_dec.word)
      GW_ID:           rd_gen = ID_WORD;
      GW_CONFIG0:      rd_gen = CONFIG0_WORD;
      GW_CONFIG1:      rd_gen = CONFIG1_WORD;
      GW_SCRATCH:      rd_gen = scratch_r;
      GW_APPLY_STATUS: rd_gen = i_apply_status;
      GW_LAST_ACCESS:  rd_gen = i_last_access;
      GW_CONTROL:      rd_gen = {31'd0, control_r};
      default:         rd_gen = '0;  // WO words and holes
    endcase
  end

  always_comb begin : c_rd_tune
    rd_tune = '0;
    if (int'(i_acc_dec.word) < TUNE_WORDS) begin
      rd_tune = tune_r[i_acc_dec.word];
    end
  end

  always_comb begin : c_rd_tstab
    rd_tstab = '0;
    rd_tstab[gys_cfg_pkg::MAX_VCS-1:0] = tstab_r[i_acc_dec.word];
  end

  always_comb begin : c_rd_inj
    case (i_acc_dec.word)
      IW_CTRL:    rd_inj = inj_ctrl_r;
      IW_SPACING: rd_inj = {8'd0, inj_spacing_r};
      IW_COUNT:   rd_inj = i_inj_count;
      IW_FEC:     rd_inj = inj_fec_r;
      default:    rd_inj = '0;
    endcase
  end

  always_comb begin : c_rd
    o_acc_rdata = '0;
    if (i_acc_dec.mapped && !i_acc_write) begin
      o_acc_rdata = ({32{i_acc_dec.gen}} & rd_gen) | ({32{i_acc_dec.tune}} & rd_tune) |
          ({32{i_acc_dec.tstab}} & rd_tstab) | ({32{i_acc_dec.inj}} & rd_inj);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
      control_r <= 1'b0;
    end else if (wr_gen) begin
      if (i_acc_dec.word == GW_SCRATCH) begin
        scratch_r <= (scratch_r & ~wmask) | (i_acc_wdata & wmask);
      end
      if ((i_acc_dec.word == GW_CONTROL) && i_acc_wstrb[0]) begin
        control_r <= i_acc_wdata[0];
      end
    end
  end

  for (genvar w = 0; w < TUNE_WORDS; w++) begin : g_tune
    localparam reg_data_t MASK = tune_mask(w, NUM_VCS, NUM_PHY);
    localparam reg_data_t RST = tune_reset(w, NUM_VCS, NUM_PHY, RXBUF_BYTES, ROW_BYTES);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tune_r[w] <= RST;
      end else if (wr_tune && (int'(i_acc_dec.word) == w)) begin
        tune_r[w] <= ((tune_r[w] & ~wmask) | (i_acc_wdata & wmask)) & MASK;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < TS_ENTRIES; t++) begin
        tstab_r[t] <= VC_MASK;
      end
    end else if (wr_tstab && i_acc_wstrb[0]) begin
      tstab_r[i_acc_dec.word] <= i_acc_wdata[gys_cfg_pkg::MAX_VCS-1:0] & VC_MASK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_ctrl_r    <= '0;
      inj_spacing_r <= INJ_SPACING_RST;
      inj_fec_r     <= '0;
    end else if (wr_inj) begin
      if (i_acc_dec.word == IW_CTRL) begin
        inj_ctrl_r <= ((inj_ctrl_r & ~wmask) | (i_acc_wdata & wmask)) & INJ_CTRL_MASK;
      end
      if (i_acc_dec.word == IW_SPACING) begin
        inj_spacing_r <= (inj_spacing_r & ~wmask[23:0]) | (i_acc_wdata[23:0] & wmask[23:0]);
      end
      if (i_acc_dec.word == IW_FEC) begin
        inj_fec_r <= ((inj_fec_r & ~wmask) | (i_acc_wdata & wmask)) & INJ_FEC_MASK;
      end
    end
  end

  // Command pulses, registered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_go_r     <= 1'b0;
      sw_retrain_r   <= 1'b0;
      clear_failed_r <= 1'b0;
      force_fail_r   <= '0;
      inj_go_r       <= 1'b0;
      inj_stop_r     <= 1'b0;
    end else begin
      apply_go_r <= wr_gen && (i_acc_dec.word == GW_APPLY) && i_acc_wstrb[0] && i_acc_wdata[0];
      sw_retrain_r   <= wr_gen && (i_acc_dec.word == GW_CMD) && i_acc_wstrb[0] &&
          i_acc_wdata[CMD_SW_RETRAIN];
      clear_failed_r <= wr_gen && (i_acc_dec.word == GW_CMD) && i_acc_wstrb[0] &&
          i_acc_wdata[CMD_CLEAR_FAILED];
      force_fail_r   <= (wr_gen && (i_acc_dec.word == GW_FORCE_FAIL)) ?
          NUM_PHY'(i_acc_wdata & wmask) : '0;
      inj_go_r <= wr_inj && (i_acc_dec.word == IW_CMD) && i_acc_wstrb[0] && i_acc_wdata[0];
      inj_stop_r <= wr_inj && (i_acc_dec.word == IW_CMD) && i_acc_wstrb[0] && i_acc_wdata[1];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign o_tune         = tune_r;
  assign o_tstab        = tstab_r;
  assign o_link_disable = control_r;
  assign o_inj_ctrl     = inj_ctrl_r;
  assign o_inj_spacing  = inj_spacing_r;
  assign o_inj_fec_word = inj_fec_r;
  assign o_apply_go     = apply_go_r;
  assign o_sw_retrain   = sw_retrain_r;
  assign o_clear_failed = clear_failed_r;
  assign o_force_fail   = force_fail_r;
  assign o_inj_go       = inj_go_r;
  assign o_inj_stop     = inj_stop_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // At most one block is selected by a decoded address.
  a_dec_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_valid |-> $onehot0(
      {i_acc_dec.gen, i_acc_dec.tune, i_acc_dec.tstab, i_acc_dec.inj}
  ));

  // An access to a word that is not a register never writes.
  a_unmapped_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_acc_dec.mapped |-> !wr);

  // INJ_FEC keeps only its field bits.
  a_inj_fec_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (inj_fec_r & ~INJ_FEC_MASK) == '0);

  // The shadows keep only their writable bits.
  for (genvar w = 0; w < TUNE_WORDS; w++) begin : g_a_mask
    a_tune_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (tune_r[w] & ~tune_mask(
        w, NUM_VCS, NUM_PHY
    )) == '0);
  end
`endif

endmodule
