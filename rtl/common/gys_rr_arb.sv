// gys_rr_arb: round-robin arbiter over N requesters.
//
// Function:   o_gnt is one-hot (zero when no request): the first requester at or above the
//             priority pointer, wrapping to the lowest requester. The pointer is a thermometer
//             mask of the positions at or above it. When i_take is high with a grant, the pointer
//             moves to the requester after the granted one, so a requester that keeps requesting
//             waits for at most N-1 grants to others.
// Latency:    o_gnt, o_gnt_idx and o_gnt_valid are combinational from i_req and the pointer; the
//             pointer moves at the clock edge of the take.
// Handshakes: i_take accepts the current grant; a take without a request leaves the pointer.
module gys_rr_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Requests and accept of the grant
    input  logic [    N-1:0] i_req,
    input  logic             i_take,
    // Grant
    output logic [    N-1:0] o_gnt,
    output logic [IDX_W-1:0] o_gnt_idx,
    output logic             o_gnt_valid
);

  typedef logic [N-1:0] vec_t;
  typedef logic [IDX_W-1:0] idx_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(N >= 1)) begin : g_bad_param
    $error("gys_rr_arb: N must be at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  vec_t mask_r;  // positions at or above the priority pointer
  vec_t mask_nxt;
  vec_t req_hi;  // requests at or above the pointer
  vec_t gnt;
  vec_t gnt_above;  // positions above the granted one
  idx_t gnt_idx;

  // Lowest set bit of a vector (two's complement isolate).
  function automatic vec_t lowest(vec_t v);
    return v & (~v + vec_t'(1));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Grant: lowest request at or above the pointer, else lowest request overall
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_grant
    req_hi = i_req & mask_r;
    gnt    = (req_hi != '0) ? lowest(req_hi) : lowest(i_req);
  end

  always_comb begin : c_encode
    gnt_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx |= gnt[i] ? idx_t'(i) : '0;
    end
  end

  assign o_gnt       = gnt;
  assign o_gnt_idx   = gnt_idx;
  assign o_gnt_valid = (i_req != '0);

  // ---------------------------------------------------------------------------------------
  // Pointer: after a take, the positions above the granted one
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_above
    logic seen;  // a position below i is granted
    seen = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_above[i] = seen;
      seen         = seen || gnt[i];
    end
  end

  always_comb begin : c_mask
    mask_nxt = (i_take && o_gnt_valid) ? gnt_above : mask_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt))
  else $error("gys_rr_arb: grant not one-hot");

  a_gnt_to_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0)
  else $error("gys_rr_arb: grant to a requester that does not request");

  a_gnt_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gnt_valid == (o_gnt != '0))
  else $error("gys_rr_arb: grant valid does not match the grant");

  a_gnt_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gnt_valid |-> o_gnt[o_gnt_idx])
  else $error("gys_rr_arb: grant index does not match the grant");

  a_gnt_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_gnt != '0))
  else $error("gys_rr_arb: requests left without a grant");

  // Fairness bound: a requester that holds its request sees at most N-1 takes of grants to
  // others before its own grant is taken. The wait count of each requester clears when it
  // does not request or its grant is taken, and saturates above the bound.
  localparam int unsigned WAIT_W = $clog2(N + 1);
  logic [N-1:0][WAIT_W-1:0] wait_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!i_req[i] || (i_take && gnt[i])) begin
          wait_r[i] <= '0;
        end else if (i_take && o_gnt_valid && (wait_r[i] != WAIT_W'(N))) begin
          wait_r[i] <= wait_r[i] + WAIT_W'(1);
        end
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair_chk
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wait_r[i]) <= N - 1)
    else $error("gys_rr_arb: requester %0d passed over more than N-1 times", i);
  end
`endif

endmodule
