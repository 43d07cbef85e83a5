// fv_rr_arb: formal harness of gys_rr_arb (SymbiYosys, rr_arb.sby).
//
// Properties: the grant is one-hot or zero, only to a requester, present whenever a request is
// (work conserving), its index matches it, and a requester that holds its request is granted
// and taken after at most N-1 takes of grants to others (the bound of the module header).
// Assumptions: the reset is asserted in the first cycle; requests, takes and later resets are
// free (the module has no other interface rule: a take without a request is legal).
module fv_rr_arb #(
    parameter int unsigned N = 3
) (
    // Clock and reset
    input logic         i_clk,
    input logic         i_rst_n,
    // Free inputs of the arbiter
    input logic [N-1:0] i_req,
    input logic         i_take
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WAIT_W = $clog2(N + 1);

  typedef logic [WAIT_W-1:0] wait_t;

  logic  [    N-1:0] gnt;
  logic  [IDX_W-1:0] gnt_idx;
  logic              gnt_valid;
  logic              init_r = 1'b1;  // first cycle of the proof (formal initial value)
  wait_t [    N-1:0] wait_r;  // takes of grants to others while the request is held
  wait_t [    N-1:0] wait_nxt;

  gys_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_take     (i_take),
      .o_gnt      (gnt),
      .o_gnt_idx  (gnt_idx),
      .o_gnt_valid(gnt_valid)
  );

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Wait count of each requester: cleared when it does not request or its grant is taken,
  // counted up on a take of a grant to another requester (saturating above the bound).
  always_comb begin : c_wait
    for (int unsigned i = 0; i < N; i++) begin
      wait_nxt[i] = wait_r[i];
      if (!i_req[i] || (i_take && gnt[i])) begin
        wait_nxt[i] = '0;
      end else if (i_take && gnt_valid && (wait_r[i] != wait_t'(N))) begin
        wait_nxt[i] = wait_r[i] + wait_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      wait_r <= wait_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------------------
  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // ---------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------
  a_gnt_onehot :
  assert property (@(posedge i_clk) !i_rst_n || ((gnt & (gnt - 1'b1)) == '0));

  a_gnt_to_req :
  assert property (@(posedge i_clk) !i_rst_n || ((gnt & ~i_req) == '0));

  a_gnt_valid :
  assert property (@(posedge i_clk) !i_rst_n || (gnt_valid == (i_req != '0)));

  a_gnt_present :
  assert property (@(posedge i_clk) !i_rst_n || (gnt_valid == (gnt != '0)));

  a_gnt_idx :
  assert property (@(posedge i_clk) !i_rst_n || !gnt_valid || gnt[gnt_idx]);

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_wait_bound :
    assert property (@(posedge i_clk) !i_rst_n || (wait_r[i] <= wait_t'(N - 1)));

    c_gnt_taken :
    cover property (@(posedge i_clk) i_rst_n && gnt[i] && i_take);

    // The bound is reached: the requester waits for exactly N-1 grants to others.
    c_wait_worst :
    cover property (@(posedge i_clk) i_rst_n && (wait_r[i] == wait_t'(N - 1)) && gnt[i] && i_take);
  end

  c_all_req :
  cover property (@(posedge i_clk) i_rst_n && (i_req == '1) && i_take);

endmodule
