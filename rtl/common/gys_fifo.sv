// gys_fifo: synchronous FIFO, flop storage, first-word fall-through, any depth.
//
// Function:   push on i_wr_valid && o_wr_ready, pop on o_rd_valid && i_rd_ready; o_rd_data is the
//             head entry whenever o_rd_valid is high. Read and write pointers count 0..DEPTH-1
//             and wrap by compare, so DEPTH need not be a power of two. o_level is the number of
//             entries held. i_flush empties the FIFO: in the flush cycle a push or pop handshake
//             still completes at the ports but has no effect, and the FIFO is empty next cycle.
// Latency:    a push is visible at the read port the next cycle; a pop frees its entry for a
//             push the next cycle (o_wr_ready is not combinational from i_rd_ready).
// Handshakes: valid/ready on both ports. o_wr_ready is high when not full and o_rd_valid when not
//             empty, so a push into a full FIFO or a pop from an empty one cannot happen.
//             o_rd_valid and o_rd_data hold until the pop (or a flush).
module gys_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    // Clock and reset
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Control
    input  logic                       i_flush,
    // Write port
    input  logic                       i_wr_valid,
    output logic                       o_wr_ready,
    input  logic [          WIDTH-1:0] i_wr_data,
    // Read port
    output logic                       o_rd_valid,
    input  logic                       i_rd_ready,
    output logic [          WIDTH-1:0] o_rd_data,
    // Status
    output logic [$clog2(DEPTH+1)-1:0] o_level
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  localparam ptr_t PTR_LAST = ptr_t'(DEPTH - 1);
  localparam cnt_t CNT_FULL = cnt_t'(DEPTH);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(DEPTH >= 1)) begin : g_bad_param
    $error("gys_fifo: DEPTH must be at least 1");
  end
  if (!(WIDTH >= 1)) begin : g_bad_width
    $error("gys_fifo: WIDTH must be at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  ptr_t             wr_ptr_r;
  ptr_t             wr_ptr_nxt;
  ptr_t             rd_ptr_r;
  ptr_t             rd_ptr_nxt;
  cnt_t             count_r;
  cnt_t             count_nxt;
  logic             push;
  logic             pop;

  logic [WIDTH-1:0] mem_r      [DEPTH];  // flop storage

  // ---------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------
  assign o_wr_ready = (count_r != CNT_FULL);
  assign o_rd_valid = (count_r != '0);
  assign o_level    = count_r;
  assign push       = i_wr_valid && o_wr_ready;
  assign pop        = o_rd_valid && i_rd_ready;

  // ---------------------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------------------
  function automatic ptr_t ptr_inc(ptr_t p);
    return (p == PTR_LAST) ? '0 : p + ptr_t'(1);
  endfunction

  always_comb begin : c_ptr
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    if (i_flush) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
    end else begin
      if (push) wr_ptr_nxt = ptr_inc(wr_ptr_r);
      if (pop) rd_ptr_nxt = ptr_inc(rd_ptr_r);
    end
  end

  always_comb begin : c_count
    count_nxt = count_r;
    if (i_flush) begin
      count_nxt = '0;
    end else if (push && !pop) begin
      count_nxt = count_r + cnt_t'(1);
    end else if (pop && !push) begin
      count_nxt = count_r - cnt_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Storage: datapath flops, written only on a push
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_wr_data;
    end
  end

  assign o_rd_data = mem_r[rd_ptr_r];

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Range checks, only where the register can hold a value out of range (a power-of-two
  // range makes the comparison constant).
  if (((DEPTH + 1) & DEPTH) != 0) begin : g_level_chk
    a_level_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_FULL)
    else $error("gys_fifo: level above DEPTH");
  end

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_ptr_chk
    a_ptr_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (wr_ptr_r <= PTR_LAST) && (rd_ptr_r <= PTR_LAST))
    else $error("gys_fifo: pointer out of range");
  end

  // Empty and full both have equal pointers.
  a_ptr_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == '0) || (count_r == CNT_FULL) |-> (wr_ptr_r == rd_ptr_r))
  else $error("gys_fifo: pointers differ when empty or full");

  // The head entry stays valid and stable until it is popped or flushed.
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid && !i_rd_ready && !i_flush |=> o_rd_valid && $stable(
      o_rd_data
  ))
  else $error("gys_fifo: head entry dropped or changed before the pop");

  // A pushed entry is visible the next cycle.
  a_push_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push && !i_flush |=> o_rd_valid)
  else $error("gys_fifo: pushed entry not visible");

  // Reference count and one tracked entry (the argument of the formal proof). The count is
  // the pushes less the pops since the reset or the last flush. The next entry pushed while
  // none is tracked becomes the tracked one, with the entries ahead of it counted; it must be
  // at the head, unchanged, when those have left, and stay there until it is popped.
  cnt_t             chk_count_r;
  logic             chk_trk_r;
  cnt_t             chk_ahead_r;
  logic [WIDTH-1:0] chk_data_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      chk_count_r <= '0;
      chk_trk_r   <= 1'b0;
      chk_ahead_r <= '0;
    end else begin
      chk_count_r <= chk_count_r + cnt_t'(push) - cnt_t'(pop);
      if (chk_trk_r) begin
        if (pop && (chk_ahead_r == '0)) begin
          chk_trk_r <= 1'b0;
        end else if (pop) begin
          chk_ahead_r <= chk_ahead_r - cnt_t'(1);
        end
      end else if (push) begin
        chk_trk_r   <= 1'b1;
        chk_ahead_r <= chk_count_r - cnt_t'(pop);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push && !chk_trk_r) begin
      chk_data_r <= i_wr_data;
    end
  end

  a_level_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == chk_count_r)
  else $error("gys_fifo: level differs from pushes less pops");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_ready == (count_r != CNT_FULL))
  else $error("gys_fifo: write ready while full, or not ready with room");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid == (count_r != '0))
  else $error("gys_fifo: read valid while empty, or not valid with an entry");

  a_track_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_trk_r |-> (chk_ahead_r < count_r))
  else $error("gys_fifo: tracked entry lost");

  a_track_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_trk_r && (chk_ahead_r == '0) |-> o_rd_valid && (o_rd_data == chk_data_r))
  else $error("gys_fifo: entry out of order or changed");
`endif

endmodule
