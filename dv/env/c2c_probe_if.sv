// c2c_probe_if: status and event pulses of one gys_c2c that the top-level checks read until
// the debug unit's counters exist. The bench assigns the inputs from the design's hierarchy;
// the interface counts the event pulses.
`timescale 1ps / 1fs
interface c2c_probe_if (
    input logic clk_lane
);
  localparam int unsigned MAX_VCS = gys_cfg_pkg::MAX_VCS;
  localparam longint unsigned REPLAY_RUN_MIN = 8;

  logic lanes_up;
  logic init_done;
  logic retrain;
  logic [MAX_VCS-1:0][gys_pkg::CREDIT_W-1:0] credit_avail;
  logic [MAX_VCS-1:0][gys_pkg::CREDIT_W-1:0] grant_cum;
  logic evt_replay;
  logic evt_replay_flit;
  logic evt_timer;
  logic evt_nack_sent;
  logic evt_crc_err;
  logic evt_dup;
  logic evt_retrain;
  // Lane repair and link-layer race probes
  logic [1:0] tx_width;  // width code this end sends
  logic [1:0] rx_width;
  logic [gys_pkg::MAX_PHY-1:0] lane_failed;
  logic [gys_pkg::MAX_PHY-1:0][3:0] lane_fail_reason;  // gys_pkg::lane_fail_e per lane
  logic [gys_pkg::MAX_PHY-1:0] skip_del;  // receive SKIP deleted, per lane
  logic [3:0] train_state;
  logic evt_nack_rcvd;
  logic evt_tx_data;
  logic replay_active;
  logic [gys_pkg::SEQ_W-1:0] ack_seq;  // last acknowledged SEQ
  logic [gys_pkg::SEQ_W-1:0] next_seq;  // SEQ of the next new flit

  longint unsigned n_replay;
  longint unsigned n_timer;
  longint unsigned n_nack_sent;
  longint unsigned n_crc_err;
  longint unsigned n_dup;
  longint unsigned n_retrain;
  longint unsigned lane_cycles;
  longint unsigned n_nack_rcvd;
  longint unsigned replay_run_cycles;  // of the current run
  longint unsigned n_nack_in_replay;  // NACK while replaying
  longint unsigned n_replay_wrap;  // run across SEQ wrap
  longint unsigned n_tx_data;
  longint unsigned n_skip_del[gys_pkg::MAX_PHY];
  bit log_on;  // +probe_log: one line per link-layer event, for reading a failing run

  initial begin
    log_on = $test$plusargs("probe_log");
    n_replay = 0;
    n_timer = 0;
    n_nack_sent = 0;
    n_crc_err = 0;
    n_dup = 0;
    n_retrain = 0;
    lane_cycles = 0;
    n_nack_rcvd = 0;
    replay_run_cycles = 0;
    n_nack_in_replay = 0;
    n_replay_wrap = 0;
    n_tx_data = 0;
    foreach (n_skip_del[p]) n_skip_del[p] = 0;
  end

  always @(posedge clk_lane) begin
    lane_cycles++;
    if (evt_replay === 1'b1) n_replay++;
    if (evt_timer === 1'b1) n_timer++;
    if (evt_nack_sent === 1'b1) n_nack_sent++;
    if (evt_crc_err === 1'b1) n_crc_err++;
    if (evt_dup === 1'b1) n_dup++;
    if (evt_retrain === 1'b1) n_retrain++;
    if (evt_nack_rcvd === 1'b1) n_nack_rcvd++;
    // A NACK that reaches the sender well inside a replay run: the run that a NACK itself
    // starts is already active when that NACK's registered event is seen, so a run counts
    // only after REPLAY_RUN_MIN cycles.
    if ((evt_nack_rcvd === 1'b1) && (replay_run_cycles >= REPLAY_RUN_MIN)) n_nack_in_replay++;
    replay_run_cycles = (replay_active === 1'b1) ? replay_run_cycles + 1 : 0;
    if (evt_tx_data === 1'b1) n_tx_data++;
    if (log_on) begin
      string what;
      what = "";
      if (evt_crc_err === 1'b1) what = {what, " crc_err"};
      if (evt_nack_sent === 1'b1) what = {what, " nack_sent"};
      if (evt_nack_rcvd === 1'b1) what = {what, " nack_rcvd"};
      if (evt_replay === 1'b1) what = {what, " replay"};
      if (evt_timer === 1'b1) what = {what, " timer"};
      if (evt_retrain === 1'b1) what = {what, " retrain"};
      if (what != "") begin
        $display("[%0t] %m:%s ack_seq %0d next_seq %0d replaying %0b lanes_up %0b", $time, what,
                 ack_seq, next_seq, replay_active, lanes_up);
      end
    end
    // A replay run whose outstanding window, ack_seq + 1 up to next_seq - 1, holds both SEQ
    // 1023 and SEQ 0.
    if ((evt_replay === 1'b1) && (ack_seq != '1) && (next_seq != '0) && (next_seq <= ack_seq)) begin
      n_replay_wrap++;
    end
  end
endinterface
