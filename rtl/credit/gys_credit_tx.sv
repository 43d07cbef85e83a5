// gys_credit_tx: sender-side credit counts of gys_credit.
//
// Function:   per VC, R (the far end's last accepted cumulative grant, modulo 2048) and the
//             available credit A = (R - C) mod 2048, C being the slots consumed by the arbiter
//             since the link reset. A far-end value x is taken when it is a forward move from R
//             (gys_pkg::credit_fwd); other values are ignored. A is a register: its next state
//             adds the forward move x - R and subtracts the consumption of the cycle, so
//             o_avail leaves a flop and no subtract lies between it and its loads. R and A
//             clear at block or link reset.
// Latency:    a consumption or a far-end value in cycle t is in o_avail from cycle t+1.
// Handshakes: none; i_fe_credit is sampled while i_fe_credit_valid is high.
module gys_credit_tx #(
    parameter int unsigned NUM_VCS = 8
) (
    // Clock, block reset and link reset
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_link_rst_n,
    // Far-end grants and consumption by the arbiter
    input  logic                                                     i_fe_credit_valid,
    input  gys_pkg::credit_t [NUM_VCS-1:0]                           i_fe_credit,
    input  logic             [NUM_VCS-1:0]                           i_consume,
    input  logic             [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0] i_consume_slots,
    // Available credit (registered)
    output gys_pkg::credit_t [NUM_VCS-1:0]                           o_avail
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_VCS >= 1) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS))) begin : g_bad_param
    $error("gys_credit_tx: NUM_VCS out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  localparam int unsigned CONS_W = gys_pkg::MSG_SLOTS_W;  // a consumption: 1 to 5 slots
  localparam int unsigned HI_W = gys_pkg::CREDIT_W - CONS_W;  // bits above the consumption's

  typedef logic [HI_W-1:0] hi_t;
  typedef logic [CONS_W:0] lo_t;  // low bits less the consumption, the top bit the borrow

  gys_pkg::credit_t [NUM_VCS-1:0] r_r;  // R
  gys_pkg::credit_t [NUM_VCS-1:0] r_nxt;
  gys_pkg::credit_t [NUM_VCS-1:0] avail_r;  // A = R - C
  gys_pkg::credit_t [NUM_VCS-1:0] avail_nxt;
  gys_pkg::credit_t [NUM_VCS-1:0] fe_step;  // forward move of R this cycle, zero when none
  gys_pkg::credit_t [NUM_VCS-1:0] base;  // A plus the forward move
  hi_t              [NUM_VCS-1:0] base_hi_dec;  // upper bits of base, less one
  lo_t              [NUM_VCS-1:0] lo_dif;  // low bits of base less the consumption

  // ---------------------------------------------------------------------------------------
  // Next state: A + (x - R on a forward move) - consumption. The far-end value is early (a
  // register of the credit crossing), the consumption late (the hand-over of gys_tx_qos
  // follows the packer's ready). So the sum of A and the forward move, and its upper bits less
  // one, are formed first; the consumption, at most five slots, is subtracted from the low
  // CONS_W bits alone and its borrow selects the upper bits (carry select): its path is a
  // 4-bit subtract and a multiplexer, not an 11-bit carry chain.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_r_upd
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      r_nxt[v]   = r_r[v];
      fe_step[v] = '0;
      if (i_fe_credit_valid && gys_pkg::credit_fwd(r_r[v], i_fe_credit[v])) begin
        r_nxt[v]   = i_fe_credit[v];
        fe_step[v] = i_fe_credit[v] - r_r[v];
      end
    end
  end

  always_comb begin : c_base
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      base[v]        = avail_r[v] + fe_step[v];
      base_hi_dec[v] = base[v][gys_pkg::CREDIT_W-1:CONS_W] - hi_t'(1);
    end
  end

  always_comb begin : c_avail_upd
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      lo_dif[v] = lo_t'(base[v][CONS_W-1:0]) - (i_consume[v] ? lo_t'(i_consume_slots[v]) : '0);
      avail_nxt[v] = {
        lo_dif[v][CONS_W] ? base_hi_dec[v] : base[v][gys_pkg::CREDIT_W-1:CONS_W],
        lo_dif[v][CONS_W-1:0]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_rst_n) begin
      r_r     <= '0;
      avail_r <= '0;
    end else begin
      r_r     <= r_nxt;
      avail_r <= avail_nxt;
    end
  end

  assign o_avail = avail_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk
    // The arbiter grants a message only within the available credit.
    a_consume_avail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_rst_n)
        i_consume[v] |-> (gys_pkg::credit_t'(i_consume_slots[v]) <= o_avail[v]))
    else $error("gys_credit_tx: VC %0d consumed more than its available credit", v);

    a_consume_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_rst_n)
        i_consume[v] |-> (i_consume_slots[v] != '0) &&
        (int'(i_consume_slots[v]) <= gys_pkg::MSG_MAX_SLOTS))
    else $error("gys_credit_tx: VC %0d consumption outside 1..5 slots", v);

    // Available credit never exceeds the largest cap a receiver may keep outstanding.
    a_avail_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_rst_n)
        o_avail[v] <= gys_pkg::CREDIT_WINDOW)
    else $error("gys_credit_tx: VC %0d available credit above the cap", v);

    // Reference counts: R moves only to a far-end value 1 to 1023 slots ahead (modulo 2048),
    // every other value is ignored; C adds each consumption; A is R - C.
    gys_pkg::credit_t chk_r_r;
    gys_pkg::credit_t chk_c_r;
    gys_pkg::credit_t chk_d;
    assign chk_d = i_fe_credit[v] - chk_r_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_link_rst_n) begin
        chk_r_r <= '0;
        chk_c_r <= '0;
      end else begin
        if (i_fe_credit_valid && (chk_d >= 11'd1) && (chk_d <= 11'd1023)) begin
          chk_r_r <= i_fe_credit[v];
        end
        if (i_consume[v]) chk_c_r <= chk_c_r + gys_pkg::credit_t'(i_consume_slots[v]);
      end
    end

    a_avail_ref :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_rst_n)
        (o_avail[v] == chk_r_r - chk_c_r) && (r_r[v] == chk_r_r))
    else $error("gys_credit_tx: VC %0d available credit differs from the forward-only counts", v);
  end
`endif

endmodule
