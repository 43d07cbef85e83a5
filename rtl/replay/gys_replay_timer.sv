// gys_replay_timer: replay timer, replay count and retrain request of gys_replay.
//
// Function:   the replay timer counts lane cycles while flits are outstanding and the link is
//             not stopped; it restarts on ACK progress, when a go-back-N starts, at its expiry
//             and while nothing is outstanding; at replay_timer (0: off) it expires (o_expire,
//             a go-back-N request of the framer decision). The replay count counts the
//             go-back-N starts caused by a NACK or the timer (i_replay_count); ACK progress in
//             the same cycle clears it first. At replay_limit (0: never) o_retrain_req pulses and
//             the count clears; the replay itself still starts.
// Latency:    o_expire is combinational from the timer register, the tuning value, i_outstanding
//             and i_stop (the expiry enters the decision, whose replay start clears the timer:
//             the timer's next state is off the decision path). o_retrain_req one cycle after
//             the counted start.
// Handshakes: none; i_ack_fwd, i_replay_start, i_replay_count and o_retrain_req are single-cycle
//             pulses, i_outstanding and i_stop levels.
module gys_replay_timer (
    // Clock and reset (link reset)
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Tuning values (replay_cfg_t)
    input  logic [15:0] i_replay_timer,
    input  logic [ 3:0] i_replay_limit,
    // Window and link state
    input  logic        i_outstanding,   // flits sent and not acknowledged
    input  logic        i_stop,          // lanes down or retraining
    input  logic        i_ack_fwd,       // ACK progress
    // Go-back-N starts of the framer: every one, and those caused by a NACK or the timer
    input  logic        i_replay_start,
    input  logic        i_replay_count,
    // Expiry to the framer decision; retrain request to gys_train
    output logic        o_expire,
    output logic        o_retrain_req
);

  localparam int unsigned TMR_W = 16;
  localparam int unsigned RCNT_W = 4;

  typedef logic [TMR_W-1:0] tmr_t;
  typedef logic [RCNT_W-1:0] rcnt_t;

  localparam tmr_t TMR_MAX = '1;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  rcnt_t replay_cnt_r;  // replays without ACK progress
  rcnt_t replay_cnt_nxt;
  logic  retrain_req_r;
  logic  retrain_req_nxt;
  tmr_t  rtmr_r;  // replay timer
  tmr_t  rtmr_nxt;
  logic  rtmr_expire;

  // ---------------------------------------------------------------------------------------
  // Replay count, retrain request
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_replay_cnt
    rcnt_t cnt_base;
    retrain_req_nxt = 1'b0;
    // ACK progress clears the count before a replay started in the same cycle adds to it.
    cnt_base        = i_ack_fwd ? '0 : replay_cnt_r;
    replay_cnt_nxt  = cnt_base;
    if (i_replay_count) begin
      if ((i_replay_limit != '0) && (cnt_base + rcnt_t'(1) >= i_replay_limit)) begin
        retrain_req_nxt = 1'b1;
        replay_cnt_nxt  = '0;
      end else begin
        replay_cnt_nxt = cnt_base + rcnt_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Replay timer
  // ---------------------------------------------------------------------------------------
  // The expiry feeds the framer decision, whose replay start clears the timer: two blocks, so
  // that the timer's next state is not on the decision's path.
  assign rtmr_expire = i_outstanding && !i_stop && (i_replay_timer != '0) &&
      (rtmr_r >= i_replay_timer);

  always_comb begin : c_rtmr
    rtmr_nxt = rtmr_r;
    if (!i_outstanding || i_ack_fwd || i_replay_start || rtmr_expire) begin
      rtmr_nxt = '0;
    end else if (!i_stop && (rtmr_r != TMR_MAX)) begin
      rtmr_nxt = rtmr_r + tmr_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_cnt_r  <= '0;
      retrain_req_r <= 1'b0;
      rtmr_r        <= '0;
    end else begin
      replay_cnt_r  <= replay_cnt_nxt;
      retrain_req_r <= retrain_req_nxt;
      rtmr_r        <= rtmr_nxt;
    end
  end

  assign o_expire      = rtmr_expire;
  assign o_retrain_req = retrain_req_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_retrain_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retrain_req_r |=> !retrain_req_r)
  else $error("gys_replay_timer: retrain request longer than one cycle");

  // A counted go-back-N start is a go-back-N start.
  a_count_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_count |-> i_replay_start)
  else $error("gys_replay_timer: replay counted without a go-back-N start");
`endif

endmodule
