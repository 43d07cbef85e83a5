// gys_async_fifo: dual-clock FIFO, gray-code pointers, flop storage, first-word fall-through.
//
// Function:   push on i_wr_valid && o_wr_ready; pop on o_rd_valid && i_rd_ready, o_rd_data is
//             the head entry whenever o_rd_valid is high. Binary and gray pointers one bit wider
//             than the address; each side's gray pointer crosses to the other through gys_sync.
//             Levels are each side's conservative view: o_wr_level never below and o_rd_level
//             never above the true occupancy.
// Latency:    o_rd_valid shows a push STAGES read edges after the push edge, and o_wr_ready a
//             freed entry STAGES write edges after the pop edge, plus one edge of sampling each.
// Handshakes: valid/ready on each side. Both resets come from the same block reset through one
//             gys_rst_sync per clock, and one side may leave reset a few cycles before the other.
//             Neither side moves while its own reset is held: o_wr_ready is low, and o_rd_valid
//             is low because the read side's pointer and its copy of the write pointer are zero.
//             Pushes made before the read side leaves reset stay in the storage and appear when
//             it does. While a reset is entered, the side still running may see the other
//             pointer return to zero for a few cycles; users are under the same block reset.
// Timing:     the storage to o_rd_data path crosses clock domains; the entry read has been
//             stable for STAGES read cycles: constrain it with a maximum delay of one read period.
module gys_async_fifo #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned STAGES = 2
) (
    // Write side, i_wr_clk domain
    input  logic                   i_wr_clk,
    input  logic                   i_wr_rst_n,
    input  logic                   i_wr_valid,
    output logic                   o_wr_ready,
    input  logic [      WIDTH-1:0] i_wr_data,
    output logic [$clog2(DEPTH):0] o_wr_level,
    // Read side, i_rd_clk domain
    input  logic                   i_rd_clk,
    input  logic                   i_rd_rst_n,
    output logic                   o_rd_valid,
    input  logic                   i_rd_ready,
    output logic [      WIDTH-1:0] o_rd_data,
    output logic [$clog2(DEPTH):0] o_rd_level
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;  // one wrap bit above the address

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((DEPTH >= 4) && ((DEPTH & (DEPTH - 1)) == 0))) begin : g_bad_param
    $error("gys_async_fifo: DEPTH must be a power of two, at least 4");
  end
  if (!(PTR_W <= gys_pkg::GRAY_MAX_W)) begin : g_bad_gray
    $error("gys_async_fifo: DEPTH beyond the package's gray-code width");
  end
  if (!(STAGES >= 2)) begin : g_bad_stages
    $error("gys_async_fifo: STAGES must be at least 2");
  end
  if (!(WIDTH >= 1)) begin : g_bad_width
    $error("gys_async_fifo: WIDTH must be at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // Gray code conversions
  // ---------------------------------------------------------------------------------------
  // Gray code of the package, at this pointer width.
  function automatic ptr_t bin2gray(ptr_t b);
    return ptr_t'(gys_pkg::bin2gray(gys_pkg::gray_t'(b)));
  endfunction

  function automatic ptr_t gray2bin(ptr_t g);
    return ptr_t'(gys_pkg::gray2bin(gys_pkg::gray_t'(g)));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic wr_run_r;  // write side out of reset
  ptr_t wr_bin_r;
  ptr_t wr_bin_nxt;
  ptr_t wr_gray_r;  // registered: the synchronizer input must not glitch
  ptr_t wr_gray_nxt;
  ptr_t wr_rd_gray;  // read pointer, synchronized to i_wr_clk
  ptr_t wr_level;
  logic wr_full;
  logic wr_push;

  ptr_t rd_bin_r;
  ptr_t rd_bin_nxt;
  ptr_t rd_gray_r;
  ptr_t rd_gray_nxt;
  ptr_t rd_wr_gray;  // write pointer, synchronized to i_rd_clk
  ptr_t rd_level;
  logic rd_empty;
  logic rd_pop;

  // Flop storage, written in the i_wr_clk domain and read through a multiplexer in the
  // i_rd_clk domain: the read is first-word fall-through across the crossing, so the array stays
  // in flops whatever its size (a RAM's synchronous read would add a cycle to every crossing;
  // the chip build's flop-array limit is raised for the two row FIFOs of the top level).
  logic [WIDTH-1:0] mem_r[DEPTH];

  // ---------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------
  gys_sync #(
      .WIDTH    (PTR_W),
      .STAGES   (STAGES),
      .RESET_VAL('0)
  ) u_rd_ptr_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_gray_r),
      .o_q    (wr_rd_gray)
  );

  always_comb begin : c_wr_level
    wr_level = wr_bin_r - gray2bin(wr_rd_gray);
    wr_full  = (wr_level == ptr_t'(DEPTH));
  end

  assign o_wr_ready = wr_run_r && !wr_full;
  assign o_wr_level = wr_level;
  assign wr_push    = i_wr_valid && o_wr_ready;

  always_comb begin : c_wr_ptr
    wr_bin_nxt  = wr_bin_r + ptr_t'(wr_push);
    wr_gray_nxt = bin2gray(wr_bin_nxt);
  end

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_run_r  <= 1'b0;
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else begin
      wr_run_r  <= 1'b1;
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= wr_gray_nxt;
    end
  end

  // Storage: datapath flops, written only on a push.
  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      mem_r[addr_t'(wr_bin_r)] <= i_wr_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------------------
  gys_sync #(
      .WIDTH    (PTR_W),
      .STAGES   (STAGES),
      .RESET_VAL('0)
  ) u_wr_ptr_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_gray_r),
      .o_q    (rd_wr_gray)
  );

  always_comb begin : c_rd_level
    rd_level = gray2bin(rd_wr_gray) - rd_bin_r;
    rd_empty = (rd_level == '0);
  end

  // In reset the read pointer and the copy of the write pointer are zero, so o_rd_valid is low
  // from the first cycle after the reset is sampled until the first cycle after its release.
  assign o_rd_valid = !rd_empty;
  assign o_rd_level = rd_level;
  assign o_rd_data  = mem_r[addr_t'(rd_bin_r)];
  assign rd_pop     = o_rd_valid && i_rd_ready;

  always_comb begin : c_rd_ptr
    rd_bin_nxt  = rd_bin_r + ptr_t'(rd_pop);
    rd_gray_nxt = bin2gray(rd_bin_nxt);
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= rd_gray_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Checks that compare the two sides are disabled while either side is in reset: while a reset
  // is entered, the side still running sees the other pointer return to zero.
  logic both_run;

  assign both_run = i_wr_rst_n && i_rd_rst_n;

  // Each side's view of the occupancy stays within the FIFO.
  a_wr_level_range :
  assert property (@(posedge i_wr_clk) disable iff (!both_run) wr_level <= ptr_t'(DEPTH))
  else $error("gys_async_fifo: write-side level above DEPTH");

  a_rd_level_range :
  assert property (@(posedge i_rd_clk) disable iff (!both_run) rd_level <= ptr_t'(DEPTH))
  else $error("gys_async_fifo: read-side level above DEPTH");

  // The gray pointers move by at most one bit per cycle (the synchronizers rely on it).
  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) $past(
      i_wr_rst_n
  ) |-> $onehot0(
      wr_gray_r ^ $past(wr_gray_r)
  ))
  else $error("gys_async_fifo: write gray pointer changed in more than one bit");

  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) $past(
      i_rd_rst_n
  ) |-> $onehot0(
      rd_gray_r ^ $past(rd_gray_r)
  ))
  else $error("gys_async_fifo: read gray pointer changed in more than one bit");

  // Gray and binary pointers agree.
  a_wr_gray_match :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_gray_r == bin2gray(wr_bin_r))
  else $error("gys_async_fifo: write gray and binary pointers differ");

  a_rd_gray_match :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_gray_r == bin2gray(rd_bin_r))
  else $error("gys_async_fifo: read gray and binary pointers differ");

  // The head entry stays valid and stable until it is popped (the write side cannot reach it).
  a_rd_hold :
  assert property (@(posedge i_rd_clk) disable iff (!both_run)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ))
  else $error("gys_async_fifo: head entry dropped or changed before the pop");
`endif

endmodule
