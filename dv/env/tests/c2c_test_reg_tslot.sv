// c2c_test_reg_tslot: the QoS time-slot table (TSTAB, effect wrap) under traffic on VC0 and
// VC1 of end A. First TS_CTRL.EN with the all-VC table (applied while EN was 0: at once). Then
// a table that allows VC0 only in every slot: it becomes active at the next wrap (64 slots of
// TS_CTRL's period), so after two table periods VC1 must deliver nothing over a window while
// VC0 goes on. Then the all-VC table again: after two table periods VC1 delivers again.
// Traffic is exact throughout.
class c2c_test_reg_tslot extends c2c_test_reg_base;
  localparam int unsigned PERIOD = 16;  // core cycles per slot
  localparam real LANE_PS = 2560.0;
  localparam real CORE_PS = 2000.0;

  function new(c2c_env env);
    super.new(env, "reg_tslot");
  endfunction

  task automatic table_all(logic [31:0] vcs);
    for (int t = 0; t < gys_pkg::TS_ENTRIES; t++) env.regs[0].check_wr(16'(16'h0200 + 4 * t), vcs);
  endtask

  // Deliveries of VC0 and VC1 over a window after two table periods.
  task automatic window(output longint unsigned n0, output longint unsigned n1);
    longint unsigned a0, a1;
    env.lane_cycles(longint'(2.0 * 64 * PERIOD * CORE_PS / LANE_PS) + 500);
    a0 = env.model.delivered[0][0];
    a1 = env.model.delivered[0][1];
    env.lane_cycles(4000);
    n0 = env.model.delivered[0][0] - a0;
    n1 = env.model.delivered[0][1] - a1;
  endtask

  virtual task body();
    longint unsigned n0, n1;
    bring_up(1);
    fork
      begin : feed
        int unsigned feed_ep = env.feed_epoch;
        while (env.feed_epoch == feed_ep) begin
          for (int v = 0; v < 2; v++) begin
            while (env.drv[0].pending[v].size() < 4) env.drv[0].push(env.make_msg(v, 64, 0));
          end
          env.lane_cycles(1);
        end
      end
    join_none
    tune(16'h013C, 32'h1_0000 | PERIOD, 0);
    window(n0, n1);
    $display("MEASURED %s all_vcs_table vc0 %0d vc1 %0d", name, n0, n1);
    if ((n0 == 0) || (n1 == 0))
      $fatal(1, "%s: all-VC table: VC0 %0d, VC1 %0d messages", name, n0, n1);
    table_all(32'h1);
    tune(16'h0200, 32'h1, 0);
    window(n0, n1);
    $display("MEASURED %s vc0_only_table vc0 %0d vc1 %0d", name, n0, n1);
    if ((n0 == 0) || (n1 != 0)) begin
      $fatal(1, "%s: VC0-only table two periods after the apply: VC0 %0d, VC1 %0d messages", name,
             n0, n1);
    end
    table_all(32'hFF);
    tune(16'h0200, 32'hFF, 0);
    window(n0, n1);
    $display("MEASURED %s all_vcs_again vc0 %0d vc1 %0d", name, n0, n1);
    if ((n0 == 0) || (n1 == 0)) $fatal(1, "%s: all-VC table again: VC0 %0d, VC1 %0d", name, n0, n1);
    env.stop_feeding();
    tune(16'h013C, 64, 0);
    report_regs();
  endtask
endclass
