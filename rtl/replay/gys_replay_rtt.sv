// gys_replay_rtt: ACK round-trip samples of gys_replay.
//
// Function:   a free-running lane-cycle count is stored per replay-buffer entry when a new flit
//             is first sent there (i_start_new at i_start_entry; replays keep the first time);
//             each ACK that moves the window forward (i_ack_fwd) gives one sample, the lane
//             cycles from the first sending of the flit it acknowledges (i_ack_entry) to the
//             ACK. The count and the samples wrap at 16 bits.
// Latency:    o_rtt_valid and o_rtt one cycle after i_ack_fwd; o_rtt holds until the next.
// Handshakes: none; i_start_new, i_ack_fwd and o_rtt_valid are single-cycle pulses.
module gys_replay_rtt #(
    parameter int unsigned REPLAY_DEPTH = 64
) (
    // Clock and reset (link reset)
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // First sending of a new flit and its replay-buffer entry (SEQ mod REPLAY_DEPTH)
    input  logic                            i_start_new,
    input  logic [$clog2(REPLAY_DEPTH)-1:0] i_start_entry,
    // ACK progress and the entry of the flit it acknowledges
    input  logic                            i_ack_fwd,
    input  logic [$clog2(REPLAY_DEPTH)-1:0] i_ack_entry,
    // Round-trip sample, lane cycles
    output logic                            o_rtt_valid,
    output logic [                    15:0] o_rtt
);

  localparam int unsigned RTT_W = 16;

  typedef logic [RTT_W-1:0] rtt_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(gys_cfg_pkg::is_pow2(REPLAY_DEPTH) && (REPLAY_DEPTH >= 2))) begin : g_bad_depth
    $error("gys_replay_rtt: REPLAY_DEPTH must be a power of two, 2 or more");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  rtt_t now_r;
  rtt_t ts_r[REPLAY_DEPTH];  // first-send time per entry
  logic rtt_valid_r;
  rtt_t rtt_r;

  // ---------------------------------------------------------------------------------------
  // Round-trip samples: first-send time per entry, read at the ACK that releases it
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r       <= '0;
      rtt_valid_r <= 1'b0;
    end else begin
      now_r       <= now_r + rtt_t'(1);
      rtt_valid_r <= i_ack_fwd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_new) begin
      ts_r[i_start_entry] <= now_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ack_fwd) begin
      rtt_r <= now_r - ts_r[i_ack_entry];
    end
  end

  assign o_rtt_valid = rtt_valid_r;
  assign o_rtt       = rtt_r;

endmodule
