// fv_credit_tx: formal harness of gys_credit_tx, the sender's credit counts (SymbiYosys,
// credit_tx.sby).
//
// Reference counts from the unit page, per VC, cleared at block or link reset: R takes a far-end
// cumulative grant only when it is a forward move of 1 to CREDIT_WINDOW (1023) slots from R;
// any other value (stale, repeated, or beyond the window) is ignored; C adds each
// consumption. Properties: o_avail, the unit's available-credit register (advanced by the
// forward move and the consumption, no C kept), equals R - C modulo 2048 in every cycle, a
// consumption or far-end value of cycle t counted from t+1 (every accepted value is a forward
// move inside the window, and nothing else moves R); o_avail never exceeds CREDIT_WINDOW.
// Assumptions (interface rules): the reset is asserted in the first cycle; the arbiter consumes
// 1 to 5 slots, within o_avail; the far end grants at most CREDIT_WINDOW slots beyond what this
// end has sent (its cap keeps granted less received within 1023, and it has received at most
// what was sent): a value that is a forward move from R is at most CREDIT_WINDOW ahead of C.
// Stale and out-of-window values are otherwise free.
module fv_credit_tx #(
    parameter int unsigned NUM_VCS = 2
) (
    // Clock and resets
    input logic                                                     i_clk,
    input logic                                                     i_rst_n,
    input logic                                                     i_link_rst_n,
    // Free inputs of the sender side
    input logic                                                     i_fe_credit_valid,
    input gys_pkg::credit_t [NUM_VCS-1:0]                           i_fe_credit,
    input logic             [NUM_VCS-1:0]                           i_consume,
    input logic             [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0] i_consume_slots
);

  import gys_pkg::*;

  credit_t [NUM_VCS-1:0] avail;
  logic                  init_r = 1'b1;  // first cycle of the proof (formal initial value)
  credit_t [NUM_VCS-1:0] r_r;  // reference R
  credit_t [NUM_VCS-1:0] c_r;  // reference C
  logic    [NUM_VCS-1:0] fwd;  // the far-end value is a forward move inside the window

  gys_credit_tx #(
      .NUM_VCS(NUM_VCS)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_rst_n     (i_link_rst_n),
      .i_fe_credit_valid(i_fe_credit_valid),
      .i_fe_credit      (i_fe_credit),
      .i_consume        (i_consume),
      .i_consume_slots  (i_consume_slots),
      .o_avail          (avail)
  );

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Forward move written out: 1 to CREDIT_WINDOW slots ahead, modulo 2048.
  always_comb begin : c_fwd
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      fwd[v] = i_fe_credit_valid && (credit_t'(i_fe_credit[v] - r_r[v]) >= credit_t'(1)) &&
          (credit_t'(i_fe_credit[v] - r_r[v]) <= credit_t'(1023));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      r_r <= '0;
      c_r <= '0;
    end else begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (fwd[v]) r_r[v] <= i_fe_credit[v];
        if (i_consume[v]) c_r[v] <= c_r[v] + credit_t'(i_consume_slots[v]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------------------
  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    m_consume_len :
    assume property (@(posedge i_clk) !i_consume[v] ||
                     ((i_consume_slots[v] != '0) && (int'(i_consume_slots[v]) <= MSG_MAX_SLOTS)));

    m_consume_avail :
    assume property (@(posedge i_clk) !i_rst_n || !i_link_rst_n || !i_consume[v] ||
                     (credit_t'(i_consume_slots[v]) <= avail[v]));

    m_fe_cap :
    assume property (@(posedge i_clk) !fwd[v] ||
                     (credit_t'(i_fe_credit[v] - c_r[v]) <= CREDIT_WINDOW));

    // -------------------------------------------------------------------------------------
    // Properties
    // -------------------------------------------------------------------------------------
    a_avail :
    assert property (@(posedge i_clk) !i_rst_n || !i_link_rst_n ||
                     (avail[v] == credit_t'(r_r[v] - c_r[v])));

    a_avail_cap :
    assert property (@(posedge i_clk) !i_rst_n || !i_link_rst_n || (avail[v] <= CREDIT_WINDOW));

    // Invariants over the internal state, for the induction step (proved as well).
    a_h_counts :
    assert property (@(posedge i_clk) !i_rst_n || ((u_dut.r_r[v] == r_r[v]) &&
                     (u_dut.avail_r[v] == credit_t'(r_r[v] - c_r[v]))));

    a_h_order :
    assert property (@(posedge i_clk) !i_rst_n || (credit_t'(r_r[v] - c_r[v]) <= CREDIT_WINDOW));

    // -------------------------------------------------------------------------------------
    // Covers
    // -------------------------------------------------------------------------------------
    c_avail_full :
    cover property (@(posedge i_clk) i_rst_n && i_link_rst_n && (avail[v] == CREDIT_WINDOW));

    c_stale_ignored :
    cover property (@(posedge i_clk) i_rst_n && i_link_rst_n && i_fe_credit_valid && !fwd[v] &&
                    (i_fe_credit[v] != r_r[v]) && (avail[v] != '0));

    c_consume_all :
    cover property (@(posedge i_clk) i_rst_n && i_link_rst_n && i_consume[v] &&
                    (credit_t'(i_consume_slots[v]) == avail[v]));

    // A far-end value beyond the window (1024 or more ahead) is ignored.
    c_beyond_ignored :
    cover property (@(posedge i_clk) i_rst_n && i_link_rst_n && i_fe_credit_valid &&
                    (credit_t'(i_fe_credit[v] - r_r[v]) == credit_t'(1024)));
  end

endmodule
