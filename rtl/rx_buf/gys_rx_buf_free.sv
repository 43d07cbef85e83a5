// gys_rx_buf_free: free list of receive-buffer pages, kept as one queue per RAM bank.
//
// Function:   holds the indices of the free pages of each bank. A page never used since reset
//             comes from a per-bank counter (so no reset walk is needed); a freed page goes into
//             its bank's queue (flops, first-word fall-through). Each bank offers its next free
//             page on o_page_idx while o_has_free is high; i_alloc takes it. Splitting the list
//             by bank lets the writer pick a bank no reader wants in that cycle, and lets every
//             bank return the page it read in the same cycle (one read per bank per cycle).
// Latency:    a freed page can be allocated from the next cycle.
// Handshakes: i_alloc[b] only while o_has_free[b]; i_free[b] at most once per bank per cycle.
module gys_rx_buf_free #(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned BANK_DEPTH = 128,
    localparam int unsigned IDX_W = $clog2(BANK_DEPTH)
) (
    // Clock and reset
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Allocation
    output logic [NUM_BANKS-1:0]            o_has_free,
    output logic [NUM_BANKS-1:0][IDX_W-1:0] o_page_idx,
    input  logic [NUM_BANKS-1:0]            i_alloc,
    // Frees
    input  logic [NUM_BANKS-1:0]            i_free,
    input  logic [NUM_BANKS-1:0][IDX_W-1:0] i_free_idx
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FRESH_W = $clog2(BANK_DEPTH + 1);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [FRESH_W-1:0] fresh_t;

  localparam fresh_t FRESH_END = fresh_t'(BANK_DEPTH);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  localparam bit DEPTH_POW2 = gys_cfg_pkg::is_pow2(BANK_DEPTH);
  localparam bit PARAMS_OK = (NUM_BANKS >= 2) && DEPTH_POW2 && (BANK_DEPTH >= 2);

  if (!PARAMS_OK) begin : g_bad_param
    $error("gys_rx_buf_free: need two or more banks of a power-of-two depth");
  end

  // ---------------------------------------------------------------------------------------
  // Per-bank queues
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    fresh_t fresh_r;  // pages 0..fresh_r-1 of this bank have been handed out since reset
    fresh_t fresh_nxt;
    logic q_valid;
    logic q_ready;
    idx_t q_idx;
    logic use_fresh;
    logic [$clog2(BANK_DEPTH+1)-1:0] q_level;

    assign use_fresh = (fresh_r != FRESH_END);

    always_comb begin : c_fresh
      fresh_nxt = fresh_r;
      if (i_alloc[b] && use_fresh) begin
        fresh_nxt = fresh_r + fresh_t'(1);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fresh_r <= '0;
      end else begin
        fresh_r <= fresh_nxt;
      end
    end

    gys_fifo #(
        .WIDTH(IDX_W),
        .DEPTH(BANK_DEPTH)
    ) u_q (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_flush   (1'b0),
        .i_wr_valid(i_free[b]),
        .o_wr_ready(q_ready),
        .i_wr_data (i_free_idx[b]),
        .o_rd_valid(q_valid),
        .i_rd_ready(i_alloc[b] && !use_fresh),
        .o_rd_data (q_idx),
        .o_level   (q_level)
    );

    assign o_has_free[b] = use_fresh || q_valid;
    assign o_page_idx[b] = use_fresh ? idx_t'(fresh_r) : q_idx;

`ifndef SYNTHESIS
    a_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc[b] |-> o_has_free[b])
    else $error("gys_rx_buf_free: allocation from an empty bank");

    a_free_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free[b] |-> q_ready)
    else $error("gys_rx_buf_free: free into a full queue");

    // Pages of the bank are either never used, queued or in use.
    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (int'(q_level) + BANK_DEPTH - int'(fresh_r)) <= BANK_DEPTH)
    else $error("gys_rx_buf_free: more free pages than the bank holds");

    // Shadow map of the free pages: a page is allocated only when free and freed only when
    // in use (no double free, no double allocation).
    logic [BANK_DEPTH-1:0] in_use_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_use_r <= '0;
      end else begin
        if (i_alloc[b]) in_use_r[o_page_idx[b]] <= 1'b1;
        if (i_free[b]) in_use_r[i_free_idx[b]] <= 1'b0;
      end
    end

    a_alloc_unused :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc[b] |-> !in_use_r[o_page_idx[b]])
    else $error("gys_rx_buf_free: page allocated twice");

    a_free_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free[b] |-> in_use_r[i_free_idx[b]])
    else $error("gys_rx_buf_free: page freed twice");

    // Pages conserved: never used, queued or in use, each page in exactly one of them; so a
    // page is offered exactly while some page of the bank is not in use.
    fresh_t in_use_n;
    always_comb begin : c_in_use_n
      in_use_n = '0;
      for (int unsigned i = 0; i < BANK_DEPTH; i++) begin
        in_use_n = in_use_n + fresh_t'(in_use_r[i]);
      end
    end

    a_conserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (FRESH_END - fresh_r) + fresh_t'(q_level) + in_use_n == FRESH_END)
    else $error("gys_rx_buf_free: pages lost or duplicated");

    a_offer_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_has_free[b] == (in_use_n != FRESH_END))
    else $error("gys_rx_buf_free: free page not offered, or offered with every page in use");
`endif
  end

endmodule
