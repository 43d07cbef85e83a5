// tb_link: link-layer testbench. End A and end B, each a gys_replay and a gys_rx_check wired as
// at the top level, joined back to back by the flit-level channel model of link_env.
//
// Function: instantiates the four units for configuration CONFIG (gys_cfg_pkg tables), drives
//           the lane clock, samples every output at each rising edge into link_env, and
//           applies the inputs link_env leaves for the next cycle (nonblocking, so the units
//           see them after the edge); the receive mode of each gys_rx_check (i_rx_mode) and
//           its entry control (o_slot_ctl) come from and go to link_env as well. Handshake
//           assertions on both ends at the end.
// Latency:  the bench adds one register stage between the channel model and the units.
// Handshakes: rows under i_row_ready, bodies under valid/ready (AXI rules), slot entries
//           under i_slot_ready (an entry offered with i_slot_ready low is lost).
module tb_link #(
    parameter int unsigned CONFIG = 0
);
  import link_tb_pkg::*;

  localparam int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[CONFIG];
  localparam int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[CONFIG];
  localparam int unsigned REPLAY_DEPTH = gys_cfg_pkg::REPLAY_DEPTH_TAB[CONFIG];
  localparam int unsigned ROW_W = 64 * NUM_LANES;
  localparam int unsigned SPR = ROW_W / gys_pkg::SLOT_W;
  localparam int unsigned ROWS = gys_pkg::FLIT_W / ROW_W;
  localparam int unsigned OUT_W = $clog2(REPLAY_DEPTH + 1);
  localparam logic [7:0] CFG_ID = gys_pkg::cfg_id(NUM_VCS, NUM_LANES);
  localparam longint unsigned WATCHDOG = 64'd3_000_000;  // lane cycles for the whole run

  if (!(CONFIG < gys_cfg_pkg::NUM_CFGS)) begin : g_bad_param
    $error("tb_link: CONFIG out of range");
  end

  logic clk = 1'b0;
  always #1 clk = ~clk;  // lane clock; the bench counts in lane cycles only

  end_in_t                                                       in_r             [2];
  fec_in_t                                                       fin_r            [2];
  end_out_t                                                      out_s            [2];

  // Per-end signals
  logic                  [1:0]                                   rst_n;
  logic                  [1:0]                                   blk_rst_n;
  logic                  [1:0]                                   body_valid;
  logic                  [1:0]                                   body_ready;
  logic                  [1:0][  ROW_W-1:0]                      body_data;
  logic                  [1:0]                                   body_last;
  gys_pkg::replay_cfg_t  [1:0]                                   cfg;
  logic                  [1:0]                                   rx_ack_valid;
  gys_pkg::seq_t         [1:0]                                   rx_ack;
  logic                  [1:0]                                   rx_nack;
  logic                  [1:0]                                   rx_init_valid;
  gys_pkg::init_fields_t [1:0]                                   rx_init;
  logic                  [1:0]                                   rx_other_valid;
  gys_pkg::seq_t         [1:0]                                   local_ack;
  logic                  [1:0]                                   local_acc;
  logic                  [1:0]                                   nack_req;
  gys_pkg::credit_t      [1:0][NUM_VCS-1:0]                      credit_cum;
  logic                  [1:0]                                   credit_flit_req;
  logic                  [1:0]                                   credit_flit_sent;
  logic                  [1:0]                                   lanes_up;
  logic                  [1:0]                                   retrain;
  logic                  [1:0]                                   retrain_req;
  logic                  [1:0]                                   init_done;
  logic                  [1:0]                                   far_reset;
  logic                  [1:0]                                   tx_row_valid;
  logic                  [1:0]                                   tx_row_ready;
  logic                  [1:0][  ROW_W-1:0]                      tx_row_data;
  logic                  [1:0]                                   tx_row_first;
  logic                  [1:0][  OUT_W-1:0]                      outstanding;
  logic                  [1:0]                                   rtt_valid;
  logic                  [1:0][       15:0]                      rtt;
  logic                  [1:0][        7:0]                      evt_tx;
  logic                  [1:0][        3:0]                      evt_inj;
  logic                  [1:0]                                   rx_row_valid;
  logic                  [1:0][  ROW_W-1:0]                      rx_row_data;
  logic                  [1:0]                                   rx_row_first;
  logic                  [1:0]                                   slot_valid;
  logic                  [1:0]                                   slot_ready;
  gys_pkg::slot_tag_t    [1:0][    SPR-1:0]                      slot_tag;
  logic                  [1:0][    SPR-1:0][gys_pkg::SLOT_W-1:0] slot_data;
  gys_pkg::entry_ctl_t   [1:0]                                   slot_ctl;
  gys_pkg::rx_mode_e     [1:0]                                   rx_mode;
  gys_pkg::credit_t      [1:0][NUM_VCS-1:0]                      fe_credit;
  gys_pkg::credit_t      [1:0][NUM_VCS-1:0]                      credit_sent_cum;
  logic                  [1:0][        8:0]                      evt_rx;

  for (genvar e = 0; e < 2; e++) begin : g_end
    // Inputs from the bench
    assign rst_n[e] = in_r[e].rst_n;
    assign blk_rst_n[e] = in_r[e].blk_rst_n;
    assign body_valid[e] = in_r[e].body_valid;
    assign body_data[e] = in_r[e].body_data[ROW_W-1:0];
    assign body_last[e] = in_r[e].body_last;
    assign cfg[e].replay_timer = in_r[e].replay_timer;
    assign cfg[e].replay_limit = in_r[e].replay_limit;
    assign cfg[e].ack_coal_count = in_r[e].ack_coal_count;
    assign cfg[e].ack_coal_timer = in_r[e].ack_coal_timer;
    assign credit_flit_req[e] = in_r[e].credit_flit_req;
    assign lanes_up[e] = in_r[e].lanes_up;
    assign retrain[e] = in_r[e].retrain;
    assign tx_row_ready[e] = in_r[e].row_ready;
    assign rx_row_valid[e] = in_r[e].rx_row_valid;
    assign rx_row_data[e] = in_r[e].rx_row_data[ROW_W-1:0];
    assign rx_row_first[e] = in_r[e].rx_row_first;
    assign slot_ready[e] = in_r[e].slot_ready;
    assign rx_mode[e] = gys_pkg::rx_mode_e'(in_r[e].rx_mode);
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign credit_cum[e][v] = in_r[e].credit_cum[v];
    end

    gys_replay #(
        .ROW_W(ROW_W),
        .NUM_VCS(NUM_VCS),
        .REPLAY_DEPTH(REPLAY_DEPTH),
        .CFG_ID(CFG_ID)
    ) u_replay (
        .i_clk(clk),
        .i_rst_n(rst_n[e]),
        .i_blk_rst_n(blk_rst_n[e]),
        .i_cfg(cfg[e]),
        .i_body_valid(body_valid[e]),
        .o_body_ready(body_ready[e]),
        .i_body_data(body_data[e]),
        .i_body_last(body_last[e]),
        .i_rx_ack_valid(rx_ack_valid[e]),
        .i_rx_ack(rx_ack[e]),
        .i_rx_nack(rx_nack[e]),
        .i_rx_init_valid(rx_init_valid[e]),
        .i_rx_init(rx_init[e]),
        .i_rx_other_valid(rx_other_valid[e]),
        .i_local_ack(local_ack[e]),
        .i_local_acc(local_acc[e]),
        .i_nack_req(nack_req[e]),
        .i_credit_cum(credit_cum[e]),
        .i_credit_flit_req(credit_flit_req[e]),
        .o_credit_flit_sent(credit_flit_sent[e]),
        .o_credit_sent_cum(credit_sent_cum[e]),
        .i_lanes_up(lanes_up[e]),
        .i_retrain(retrain[e]),
        .o_retrain_req(retrain_req[e]),
        .o_init_done(init_done[e]),
        .o_far_reset(far_reset[e]),
        .i_inj_crc(in_r[e].inj_crc),
        .i_inj_seq(in_r[e].inj_seq),
        .i_inj_ack_drop(in_r[e].inj_ack_drop),
        .i_inj_nack_drop(in_r[e].inj_nack_drop),
        .o_row_valid(tx_row_valid[e]),
        .i_row_ready(tx_row_ready[e]),
        .o_row_data(tx_row_data[e]),
        .o_row_first(tx_row_first[e]),
        .o_outstanding(outstanding[e]),
        .o_rtt_valid(rtt_valid[e]),
        .o_rtt(rtt[e]),
        .o_evt_tx_data(evt_tx[e][0]),
        .o_evt_tx_ctrl(evt_tx[e][1]),
        .o_evt_replay(evt_tx[e][2]),
        .o_evt_replay_flit(evt_tx[e][3]),
        .o_evt_timer_expiry(evt_tx[e][4]),
        .o_evt_nack_sent(evt_tx[e][5]),
        .o_evt_nack_rcvd(evt_tx[e][6]),
        .o_evt_ack_sent(evt_tx[e][7]),
        .o_evt_inj_crc(evt_inj[e][0]),
        .o_evt_inj_seq(evt_inj[e][1]),
        .o_evt_inj_ack_drop(evt_inj[e][2]),
        .o_evt_inj_nack_drop(evt_inj[e][3])
    );

    gys_rx_check #(
        .ROW_W(ROW_W),
        .NUM_VCS(NUM_VCS),
        .REPLAY_DEPTH(REPLAY_DEPTH),
        .CFG_ID(CFG_ID)
    ) u_rx_check (
        .i_clk(clk),
        .i_rst_n(rst_n[e]),
        .i_row_valid(rx_row_valid[e]),
        .i_row_data(rx_row_data[e]),
        .i_row_first(rx_row_first[e]),
        .i_lanes_up(lanes_up[e]),
        .i_init_done(init_done[e]),
        .i_fec_mode(fin_r[e].fec_mode),
        .i_vrd_valid(fin_r[e].vrd_valid),
        .i_vrd_drop(fin_r[e].vrd_drop),
        .i_vrd_uncorr(fin_r[e].vrd_uncorr),
        .i_rx_mode(rx_mode[e]),
        .o_slot_valid(slot_valid[e]),
        .i_slot_ready(slot_ready[e]),
        .o_slot_tag(slot_tag[e]),
        .o_slot_data(slot_data[e]),
        .o_slot_ctl(slot_ctl[e]),
        .o_rx_ack_valid(rx_ack_valid[e]),
        .o_rx_ack(rx_ack[e]),
        .o_rx_nack(rx_nack[e]),
        .o_rx_init_valid(rx_init_valid[e]),
        .o_rx_init(rx_init[e]),
        .o_rx_other_valid(rx_other_valid[e]),
        .o_local_ack(local_ack[e]),
        .o_local_acc(local_acc[e]),
        .o_nack_req(nack_req[e]),
        .o_fe_credit(fe_credit[e]),
        .o_evt_rx_data(evt_rx[e][0]),
        .o_evt_rx_ctrl(evt_rx[e][1]),
        .o_evt_crc_err(evt_rx[e][2]),
        .o_evt_seq_gap(evt_rx[e][3]),
        .o_evt_dup(evt_rx[e][4]),
        .o_evt_episode(evt_rx[e][5]),
        .o_evt_bad_ctrl(evt_rx[e][6]),
        .o_evt_bad_slot(evt_rx[e][7]),
        .o_evt_slot_overflow(evt_rx[e][8])
    );

    // Sampled outputs, packed for the bench classes
    always_comb begin
      out_s[e] = '0;
      out_s[e].body_ready = body_ready[e];
      out_s[e].row_valid = tx_row_valid[e];
      out_s[e].row_data[ROW_W-1:0] = tx_row_data[e];
      out_s[e].row_first = tx_row_first[e];
      out_s[e].credit_flit_sent = credit_flit_sent[e];
      out_s[e].retrain_req = retrain_req[e];
      out_s[e].init_done = init_done[e];
      out_s[e].far_reset = far_reset[e];
      out_s[e].outstanding = 10'(outstanding[e]);
      out_s[e].rtt_valid = rtt_valid[e];
      out_s[e].rtt = rtt[e];
      out_s[e].evt_tx_data = evt_tx[e][0];
      out_s[e].evt_tx_ctrl = evt_tx[e][1];
      out_s[e].evt_replay = evt_tx[e][2];
      out_s[e].evt_replay_flit = evt_tx[e][3];
      out_s[e].evt_timer_expiry = evt_tx[e][4];
      out_s[e].evt_nack_sent = evt_tx[e][5];
      out_s[e].evt_nack_rcvd = evt_tx[e][6];
      out_s[e].evt_ack_sent = evt_tx[e][7];
      out_s[e].evt_inj = evt_inj[e];
      out_s[e].slot_valid = slot_valid[e];
      out_s[e].slot_ctl = slot_ctl[e];
      for (int p = 0; p < SPR; p++) begin
        out_s[e].slot_tag[p]  = slot_tag[e][p];
        out_s[e].slot_data[p] = slot_data[e][p];
      end
      out_s[e].rx_ack_valid = rx_ack_valid[e];
      out_s[e].rx_ack = rx_ack[e];
      out_s[e].rx_nack = rx_nack[e];
      out_s[e].rx_init_valid = rx_init_valid[e];
      out_s[e].rx_init = rx_init[e];
      out_s[e].rx_other_valid = rx_other_valid[e];
      out_s[e].local_ack = local_ack[e];
      out_s[e].local_acc = local_acc[e];
      out_s[e].nack_req = nack_req[e];
      for (int v = 0; v < NUM_VCS; v++) out_s[e].fe_credit[v] = fe_credit[e][v];
      for (int v = 0; v < NUM_VCS; v++) out_s[e].credit_sent_cum[v] = credit_sent_cum[e][v];
      out_s[e].evt_rx_data = evt_rx[e][0];
      out_s[e].evt_rx_ctrl = evt_rx[e][1];
      out_s[e].evt_crc_err = evt_rx[e][2];
      out_s[e].evt_seq_gap = evt_rx[e][3];
      out_s[e].evt_dup = evt_rx[e][4];
      out_s[e].evt_episode = evt_rx[e][5];
      out_s[e].evt_bad_ctrl = evt_rx[e][6];
      out_s[e].evt_bad_slot = evt_rx[e][7];
      out_s[e].evt_slot_overflow = evt_rx[e][8];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bench
  // ---------------------------------------------------------------------------------------
  link_env  env;
  link_test test;
  geom_t    geom;
  bit       started = 1'b0;

  initial begin
    int unsigned seed;
    string       err;
    in_r[0]  = '0;
    in_r[1]  = '0;
    fin_r[0] = '0;
    fin_r[1] = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    link_log::seed(seed);
    if (!$value$plusargs("verbose=%d", link_log::verbose)) link_log::verbose = 0;
    err = link_crc::self_test();
    if (err != "") $fatal(1, "FAIL bench CRC-32 self test:%s", err);
    if (link_crc::null_flit() != link_tb_pkg::f_set_crc('0, gys_pkg::NULL_FLIT_CRC))
      $fatal(1, "FAIL null idle flit CRC differs from NULL_FLIT_CRC");
    geom.row_w = ROW_W;
    geom.rows = ROWS;
    geom.spr = SPR;
    geom.num_vcs = NUM_VCS;
    geom.depth = REPLAY_DEPTH;
    geom.lanes = NUM_LANES;
    geom.cfg_id = CFG_ID;
    $display("tb_link: CONFIG %0d ROW_W %0d NUM_VCS %0d REPLAY_DEPTH %0d seed %0d", CONFIG, ROW_W,
             NUM_VCS, REPLAY_DEPTH, seed);
    env = new(geom);
    test = new(env);
    started = 1'b1;
    test.run();
    link_log::measured("total_cycles", longint'(link_log::cyc), "lane_cycles", $sformatf(
                       "<= %0d, watchdog", WATCHDOG));
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (started) begin
      env.tick(out_s[0], out_s[1]);
      in_r[0]  <= env.in[0];
      in_r[1]  <= env.in[1];
      fin_r[0] <= env.fin[0];
      fin_r[1] <= env.fin[1];
      // Injection requests are single-cycle pulses: a test sets one for one cycle.
      for (int e = 0; e < 2; e++) begin
        env.in[e].inj_crc = 1'b0;
        env.in[e].inj_seq = 1'b0;
        env.in[e].inj_ack_drop = 1'b0;
        env.in[e].inj_nack_drop = 1'b0;
      end
      link_log::cyc++;
      if (link_log::cyc > WATCHDOG) $fatal(1, "FAIL watchdog: %0d lane cycles", WATCHDOG);
      ->env.tick_ev;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Handshake assertions, both ends
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar e = 0; e < 2; e++) begin : g_sva
    // Row output: an offered row not taken stays offered with the same data (AXI rules).
    a_row_hold :
    assert property (@(posedge clk) disable iff (!rst_n[e] || !lanes_up[e] || retrain[e])
        tx_row_valid[e] && !tx_row_ready[e] |=>
        tx_row_valid[e] && $stable(
        tx_row_data[e]
    ) && $stable(
        tx_row_first[e]
    ))
    else $fatal(1, "FAIL end %0d: o_row_valid or o_row_data changed before i_row_ready", e);
    // Far-end reset only after initialization.
    a_far_reset :
    assert property (@(posedge clk) disable iff (!rst_n[e]) far_reset[e] |-> init_done[e])
    else $fatal(1, "FAIL end %0d: o_far_reset before o_init_done", e);
    // No body taken while the lanes are down.
    a_body_lanes :
    assert property (@(posedge clk) disable iff (!rst_n[e]) !lanes_up[e] && $past(
        !lanes_up[e]
    ) |-> !body_ready[e])
    else $fatal(1, "FAIL end %0d: o_body_ready high while the lanes are down", e);
    // Outstanding flits within the replay buffer.
    a_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n[e]) outstanding[e] <= REPLAY_DEPTH)
    else $fatal(1, "FAIL end %0d: o_outstanding above REPLAY_DEPTH", e);
    // Accepted flits only after the handshake.
    a_acc_init :
    assert property (@(posedge clk) disable iff (!rst_n[e]) local_acc[e] |-> init_done[e])
    else $fatal(1, "FAIL end %0d: o_local_acc before i_init_done", e);
    // A received flit is CK_INIT or other, never both; a NACK comes with its ACK.
    a_rx_kind :
    assert property (@(posedge clk) disable iff (!rst_n[e])
        !(rx_init_valid[e] && rx_other_valid[e]) && (!rx_nack[e] || rx_ack_valid[e]))
    else $fatal(1, "FAIL end %0d: o_rx_init_valid with o_rx_other_valid, or a lone NACK", e);
    // A store-and-forward entry starts at a valid position (slots of a flit are contiguous
    // from slot 0). In cut-through a verdict entry may hold no slot, and a tentative entry of a
    // flit whose damaged header names a VC at or above NUM_VCS has no valid tag there; the
    // cut-through monitor checks every such entry's tags against the received header.
    a_slot_first :
    assert property (@(posedge clk) disable iff (!rst_n[e])
        slot_valid[e] && (rx_mode[e] == gys_pkg::RXM_STORE_FWD) |-> slot_tag[e][0].valid)
    else $fatal(1, "FAIL end %0d: slot entry with position 0 empty", e);
  end
`endif

endmodule
