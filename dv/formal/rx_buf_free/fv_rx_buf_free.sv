// fv_rx_buf_free: formal harness of gys_rx_buf_free with its gys_fifo queues (SymbiYosys,
// rx_buf_free.sby).
//
// Properties, per bank, against a harness map of the pages in use (allocated, not yet freed):
// a page offered for allocation is never in use (no page handed out twice); a free page is
// offered exactly while some page of the bank is not in use (no page lost, none invented);
// the never-used pages, the queued pages and the pages in use add up to the bank depth.
// Assumptions (the interface rules of the unit): the reset is asserted in the first cycle; a
// bank is allocated from only while it offers a page; only a page in use is freed, at most
// one per bank per cycle (one free port per bank).
module fv_rx_buf_free #(
    parameter int unsigned NUM_BANKS = 2,
    parameter int unsigned BANK_DEPTH = 4,
    localparam int unsigned IDX_W = $clog2(BANK_DEPTH)
) (
    // Clock and reset
    input logic                            i_clk,
    input logic                            i_rst_n,
    // Free inputs of the free list
    input logic [NUM_BANKS-1:0]            i_alloc,
    input logic [NUM_BANKS-1:0]            i_free,
    input logic [NUM_BANKS-1:0][IDX_W-1:0] i_free_idx
);

  localparam int unsigned CNT_W = $clog2(BANK_DEPTH + 1);

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [BANK_DEPTH-1:0] map_t;

  logic [NUM_BANKS-1:0]            has_free;
  logic [NUM_BANKS-1:0][IDX_W-1:0] page_idx;
  logic                            init_r = 1'b1;  // first cycle (formal initial value)
  map_t [NUM_BANKS-1:0]            in_use_r;  // pages allocated and not yet freed
  map_t [NUM_BANKS-1:0]            in_use_nxt;

  gys_rx_buf_free #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_has_free(has_free),
      .o_page_idx(page_idx),
      .i_alloc   (i_alloc),
      .i_free    (i_free),
      .i_free_idx(i_free_idx)
  );

  function automatic cnt_t ones(map_t m);
    cnt_t n;
    n = '0;
    for (int unsigned i = 0; i < BANK_DEPTH; i++) n = n + cnt_t'(m[i]);
    return n;
  endfunction

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin : c_in_use
    in_use_nxt = in_use_r;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (i_free[b]) in_use_nxt[b][i_free_idx[b]] = 1'b0;
      if (i_alloc[b]) in_use_nxt[b][page_idx[b]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
    end else begin
      in_use_r <= in_use_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------------------
  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    m_alloc_offered :
    assume property (@(posedge i_clk) !i_rst_n || !i_alloc[b] || has_free[b]);

    m_free_in_use :
    assume property (@(posedge i_clk) !i_rst_n || !i_free[b] || in_use_r[b][i_free_idx[b]]);

    // -------------------------------------------------------------------------------------
    // Properties
    // -------------------------------------------------------------------------------------
    a_alloc_unused :
    assert property (@(posedge i_clk) !i_rst_n || !has_free[b] || !in_use_r[b][page_idx[b]]);

    a_offer_free :
    assert property (@(posedge i_clk) !i_rst_n || (has_free[b] == (ones(
        in_use_r[b]
    ) != cnt_t'(BANK_DEPTH))));

    a_conserved :
    assert property (@(posedge i_clk) !i_rst_n || ((cnt_t'(BANK_DEPTH) - u_dut.g_bank[b].fresh_r) +
                     u_dut.g_bank[b].q_level + ones(
        in_use_r[b]
    ) == cnt_t'(BANK_DEPTH)));

    // -------------------------------------------------------------------------------------
    // Invariants over the internal state (proved as well): the queue's pointers agree with
    // its level; every page in use is below the fresh counter.
    // -------------------------------------------------------------------------------------
    a_h_ptr :
    assert property (@(posedge i_clk) !i_rst_n || (u_dut.g_bank[b].u_q.wr_ptr_r == IDX_W'(
        u_dut.g_bank[b].u_q.rd_ptr_r + u_dut.g_bank[b].u_q.count_r)));

    a_h_level :
    assert property (@(posedge i_clk) !i_rst_n || (u_dut.g_bank[b].q_level <= BANK_DEPTH));

    for (genvar p = 0; p < BANK_DEPTH; p++) begin : g_page
      a_h_in_use_fresh :
      assert property (@(posedge i_clk) !i_rst_n || !in_use_r[b][p] ||
                       (p < u_dut.g_bank[b].fresh_r));
    end

    // -------------------------------------------------------------------------------------
    // Covers
    // -------------------------------------------------------------------------------------
    c_all_in_use :
    cover property (@(posedge i_clk) i_rst_n && (in_use_r[b] == '1));

    // A freed page allocated again: the fresh pages used up, an allocation from the queue in
    // the cycle of a free.
    c_reuse :
    cover property (@(posedge i_clk) i_rst_n && i_alloc[b] && i_free[b] &&
                    (u_dut.g_bank[b].fresh_r == BANK_DEPTH));

    c_queue_full :
    cover property (@(posedge i_clk) i_rst_n && (u_dut.g_bank[b].q_level == BANK_DEPTH));
  end

endmodule
