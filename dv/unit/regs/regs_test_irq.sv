// regs_test_irq: the interrupt block. Lane-domain causes at full rate (random causes every
// lane cycle) and as single one-cycle pulses all reach RAW; core-domain causes; W1C with a
// cause in the same cycle; SET; EN with byte enables; STATUS = RAW & EN; the three outputs.
// Expected RAW bits follow the cause table of doc/registers.rst.
class regs_test_irq extends regs_test_base;
  localparam int unsigned NCAUSE = 13;  // lane causes of lane_cause()

  function new(regs_env env_);
    super.new(env_);
  endfunction

  // Drives one lane-domain cause (index into the bench's list) for the current cycle and
  // returns the RAW bits it must set: {line, bit} pairs as err and link masks.
  task automatic lane_cause(int unsigned k, ref bit [31:0] err, ref bit [31:0] link);
    case (k)
      0: begin
        vif.evt_lane.crc_err = 1;
        err[0] = 1;
      end
      1: begin
        vif.evt_lane.seq_gap = 1;
        err[1] = 1;
      end
      2: begin
        vif.evt_lane.bad_ctrl = 1;
        err[2] = 1;
      end
      3: begin
        vif.evt_lane.bad_slot = 1;
        err[3] = 1;
      end
      4: begin
        vif.evt_lane.slot_overflow = 1;
        err[4] = 1;
      end
      5: begin
        vif.evt_lane.eb_err[urand(num_phy)] = 1;
        err[8] = 1;
      end
      6: begin
        vif.evt_lane.deskew_ovf[urand(num_lanes)] = 1;
        err[9] = 1;
      end
      7: begin
        vif.evt_lane.bip_err[urand(num_lanes)] = 1;
        err[10] = 1;
      end
      8: begin
        vif.evt_lane.timer_expiry = 1;
        err[15] = 1;
      end
      9: begin
        vif.evt_lane.link_down = 1;
        err[16] = 1;
        link[5] = 1;
      end
      10: begin
        vif.evt_lane.retrain = 1;
        link[2] = 1;
      end
      11: begin
        vif.evt_lane.lane_fail = 1;
        link[3] = 1;
      end
      12: begin
        vif.evt_lane.fec_unc_irq = 1;
        err[18] = 1;
      end
      default: ;
    endcase
  endtask

  task read_raw(output bit [31:0] err, output bit [31:0] link, output bit [31:0] dbg);
    env.rd_ok(gys_reg_pkg::R_IRQ_ERR_RAW, err);
    env.rd_ok(gys_reg_pkg::R_IRQ_LINK_RAW, link);
    env.rd_ok(gys_reg_pkg::R_IRQ_DBG_RAW, dbg);
  endtask

  task clear_all();
    env.wr_ok(gys_reg_pkg::R_IRQ_ERR_RAW, '1);
    env.wr_ok(gys_reg_pkg::R_IRQ_LINK_RAW, '1);
    env.wr_ok(gys_reg_pkg::R_IRQ_DBG_RAW, '1);
  endtask

  task check_raw(bit [31:0] e_err, bit [31:0] e_link, bit [31:0] e_dbg, string what);
    bit [31:0] err, link, dbg;
    read_raw(err, link, dbg);
    regs_log::check(err == e_err, $sformatf(
                    "%s: IRQ_ERR_RAW 0x%05h, expected 0x%05h", what, err, e_err));
    regs_log::check(link == e_link, $sformatf(
                    "%s: IRQ_LINK_RAW 0x%02h, expected 0x%02h", what, link, e_link));
    regs_log::check(dbg == e_dbg, $sformatf(
                    "%s: IRQ_DBG_RAW 0x%02h, expected 0x%02h", what, dbg, e_dbg));
  endtask

  virtual task run();
    bit [31:0] e_err, e_link, e_dbg, d;
    bit up;
    // Full rate: random causes in every lane cycle, lanes-up toggling.
    e_err = 0;
    e_link = 0;
    e_dbg = 0;
    up = 0;
    for (int c = 0; c < 400; c++) begin
      @(posedge vif.clk_lane);
      #1;
      vif.evt_lane = '0;
      for (int n = urand(4); n > 0; n--) lane_cause(urand(NCAUSE), e_err, e_link);
      if (urand(50) == 0) begin
        up = !up;
        vif.lane_status.lanes_up = up;
        if (up) e_link[0] = 1;
        else e_link[1] = 1;
      end
      if (c == 200) begin
        vif.lane_status.tx_ready_drop_sticky = 1;
        e_link[4] = 1;
      end
    end
    @(posedge vif.clk_lane);
    #1 vif.evt_lane = '0;
    env.core_cycles(40);
    check_raw(e_err, e_link, e_dbg, "lane causes at full rate");
    clear_all();
    check_raw(0, 0, 0, "after W1C of everything");

    // Every lane cause alone, as one single-cycle pulse.
    for (int k = 0; k < NCAUSE; k++) begin
      e_err  = 0;
      e_link = 0;
      @(posedge vif.clk_lane);
      #1 lane_cause(k, e_err, e_link);
      @(posedge vif.clk_lane);
      #1 vif.evt_lane = '0;
      env.core_cycles(30);
      check_raw(e_err, e_link, 0, $sformatf("single pulse of lane cause %0d", k));
      clear_all();
    end
    // One lane cause every lane cycle without a break: the bit is set, and stays set across a
    // W1C while the cause goes on.
    fork
      begin
        for (int c = 0; c < 2000; c++) begin
          @(posedge vif.clk_lane);
          #1 vif.evt_lane.crc_err = 1;
        end
        @(posedge vif.clk_lane);
        #1 vif.evt_lane.crc_err = 0;
      end
      begin
        env.core_cycles(50);
        env.wr_ok(gys_reg_pkg::R_IRQ_ERR_RAW, 32'h1);
        env.rd_expect(gys_reg_pkg::R_IRQ_ERR_RAW, 32'h1, "W1C while the cause continues");
      end
    join
    env.core_cycles(40);
    clear_all();
    check_raw(0, 0, 0, "after the continuous cause");

    // Core causes, one single-cycle pulse each.
    for (int k = 0; k < 15; k++) begin
      e_err  = 0;
      e_link = 0;
      e_dbg  = 0;
      @(posedge vif.clk_core);
      #1;
      case (k)
        0: begin
          vif.evt_core.frame_err[urand(num_vcs)] = 1;
          e_err[6] = 1;
        end
        1: begin
          vif.evt_core.rxb_overrun[urand(num_vcs)] = 1;
          e_err[5] = 1;
        end
        2: begin
          vif.evt_core.rxb_len_err[urand(num_vcs)] = 1;
          e_err[7] = 1;
        end
        3: begin
          vif.dbg_irq.axi_err = 1;
          e_err[11] = 1;
        end
        4: begin
          vif.sb_irq.crc_err = 1;
          e_err[12] = 1;
        end
        5: begin
          vif.sb_irq.down = 1;
          e_err[13] = 1;
        end
        6: begin
          vif.sb_irq.rmt_err = 1;
          e_err[14] = 1;
        end
        7: begin
          vif.sb_irq.far_err = 1;
          e_err[17] = 1;
        end
        8: begin
          vif.sb_irq.param_mismatch = 1;
          e_link[6] = 1;
        end
        9: begin
          vif.sb_irq.far_link = 1;
          e_link[7] = 1;
        end
        10: begin
          vif.dbg_irq.trace_trigger = 1;
          e_dbg[0] = 1;
        end
        11: begin
          vif.dbg_irq.trace_done = 1;
          e_dbg[1] = 1;
        end
        12: begin
          vif.dbg_irq.drain_done = 1;
          e_dbg[2] = 1;
        end
        13: begin
          vif.dbg_irq.cnt_ovf = 1;
          e_dbg[3] = 1;
        end
        default: begin
          vif.sb_irq.far_dbg = 1;
          e_dbg[4] = 1;
        end
      endcase
      @(posedge vif.clk_core);
      #1;
      vif.evt_core = '0;
      vif.dbg_irq  = '0;
      vif.sb_irq   = '0;
      check_raw(e_err, e_link, e_dbg, $sformatf("core cause %0d", k));
      clear_all();
    end

    // SET, EN with byte enables, STATUS and the outputs.
    for (int n = 0; n < 8; n++) begin
      bit [31:0] s[3], en[3], g;
      bit [3:0] strb;
      bit [31:0] lm[3] = '{m.ones(19), m.ones(8), m.ones(5)};
      for (int l = 0; l < 3; l++) begin
        s[l] = rand32() & lm[l];
        env.wr_ok(16'(gys_reg_pkg::R_IRQ_ERR_SET + 16 * l), s[l]);
        env.rd_ok(16'(gys_reg_pkg::R_IRQ_ERR_EN + 16 * l), en[l]);
        g = rand32();
        strb = 4'(urand(16));
        env.wr_ok(16'(gys_reg_pkg::R_IRQ_ERR_EN + 16 * l), g, strb);
        en[l] = ((en[l] & ~{{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}}) |
                 (g & {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}})) & lm[l];
        env.rd_expect(16'(gys_reg_pkg::R_IRQ_ERR_EN + 16 * l), en[l], "IRQ EN with PSTRB");
        env.rd_expect(16'(gys_reg_pkg::R_IRQ_ERR_RAW + 16 * l), s[l], "IRQ RAW after SET");
        env.rd_expect(16'(gys_reg_pkg::R_IRQ_ERR_STATUS + 16 * l), s[l] & en[l], "IRQ STATUS");
      end
      env.core_cycles(4);
      regs_log::check(vif.irq_err == ((s[0] & en[0]) != 0), "o_irq_err level");
      regs_log::check(vif.irq_link == ((s[1] & en[1]) != 0), "o_irq_link level");
      regs_log::check(vif.irq_dbg == ((s[2] & en[2]) != 0), "o_irq_dbg level");
      regs_log::check(vif.irq_raw.err == s[0][18:0], "raw causes output");
      clear_all();
      env.core_cycles(4);
      regs_log::check(!vif.irq_err && !vif.irq_link && !vif.irq_dbg, "interrupts after W1C");
    end
    // W1C honours the byte enables.
    env.wr_ok(gys_reg_pkg::R_IRQ_ERR_SET, 32'h7_0101);
    env.wr_ok(gys_reg_pkg::R_IRQ_ERR_RAW, '1, 4'h2);
    env.rd_expect(gys_reg_pkg::R_IRQ_ERR_RAW, 32'h7_0001, "W1C with PSTRB");
    clear_all();
    // FEC_UNC (bit 18) with its enable alone raises o_irq_err and reaches the raw causes
    // output given to the sideband (irq_vec_t, 32 bits).
    env.wr_ok(gys_reg_pkg::R_IRQ_ERR_EN, 32'h4_0000);
    @(posedge vif.clk_lane);
    #1 vif.evt_lane.fec_unc_irq = 1;
    @(posedge vif.clk_lane);
    #1 vif.evt_lane.fec_unc_irq = 0;
    env.core_cycles(30);
    regs_log::check(vif.irq_err, "FEC_UNC cause with its enable: o_irq_err low");
    regs_log::check(vif.irq_raw.err == 19'h4_0000, $sformatf(
                    "FEC_UNC cause: raw causes output 0x%05h", vif.irq_raw.err));
    regs_log::check($bits(gys_reg_pkg::irq_vec_t) == 32, "irq_vec_t is not 32 bits");
    env.rd_expect(gys_reg_pkg::R_IRQ_ERR_STATUS, 32'h4_0000, "IRQ_ERR_STATUS of FEC_UNC");
    clear_all();
    env.core_cycles(4);
    regs_log::check(!vif.irq_err, "o_irq_err after the W1C of FEC_UNC");
    env.wr_ok(gys_reg_pkg::R_IRQ_ERR_EN, 32'h0);
  endtask
endclass
