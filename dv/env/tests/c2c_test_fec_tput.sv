// c2c_test_fec_tput: the throughput test in FEC mode (+fec=1): both directions, all VCs,
// 80-byte messages, no errors. A data flit holds at most 14 slots in FEC mode, and messages
// run on from one flit into the next, so a flit carries 2.8 messages of five slots; a flit
// takes 32 / W lane cycles at W lanes (4 at x8), so one direction carries at most
// 14 / 5 / (32 / W) messages per lane cycle (the reference model's peak_msg_rate: 0.70 at
// SOCKET's x8, 0.175 at TESTCHIP's x2). Measured over a window after warm-up, each way:
// at least TARGET at SOCKET, and never above the peak (with the messages of EDGE_FLITS flits
// of margin for the window's ends). The lane models check the line form of every flit and
// that none holds more than 14 slots; the packer must fill flits to 14 slots under this load.
class c2c_test_fec_tput extends c2c_test_fec_base;
  localparam real TARGET = 0.68;
  localparam int unsigned WARMUP = 2000;
  localparam int unsigned WINDOW = 6000;
  localparam int unsigned MSG_SLOTS = 5;
  localparam int unsigned EDGE_FLITS = 2;

  function new(c2c_env env);
    super.new(env, "fec_tput", 0);
  endfunction

  virtual task body();
    longint unsigned start[2];
    real rate[2];
    need_fec();
    bring_up(1);
    env.check_fec_status();
    fork
      begin
        env.keep_fed(8, MSG_SLOTS, MSG_SLOTS, '1, 0);
      end
    join_none
    env.lane_cycles(WARMUP);
    for (int d = 0; d < 2; d++) start[d] = env.model.total_delivered(d);
    env.lane_cycles(WINDOW);
    env.stop_feeding();
    for (int d = 0; d < 2; d++) begin
      int unsigned lanes;
      real peak;
      real margin;
      lanes = 1 << env.probe[d].tx_width;
      peak = env.model.peak_msg_rate(MSG_SLOTS, lanes);
      margin = real'(EDGE_FLITS * env.model.slots_per_flit) / real'(MSG_SLOTS) / real'(WINDOW);
      rate[d] = real'(env.model.total_delivered(d) - start[d]) / real'(WINDOW);
      $display("MEASURED %s dir%0d_msgs_per_lane_cycle %0.3f", name, d, rate[d]);
      $display("MEASURED %s dir%0d_peak_msgs_per_lane_cycle %0.3f", name, d, peak);
      if ((env.cfg == gys_cfg_pkg::CFG_SOCKET) && (rate[d] < TARGET)) begin
        $fatal(1, "%s: direction %0d: %0.3f messages per lane cycle, target at least %0.2f", name,
               d, rate[d], TARGET);
      end
      if (rate[d] > peak + margin) begin
        $fatal(1, "%s: direction %0d: %0.3f messages per lane cycle, above the %0.3f %s", name, d,
               rate[d], peak, "that 14-slot flits can carry");
      end
      if (env.lane[d].type_seen[env.model.slots_per_flit] == 0) begin
        $fatal(1, "%s: direction %0d: no data flit with %0d slots under full load", name, d,
               env.model.slots_per_flit);
      end
    end
  endtask
endclass
