// fv_fifo: formal harness of gys_fifo (SymbiYosys, fifo.sby).
//
// Properties: no push into a full FIFO and no pop from an empty one (the ready and valid
// flags follow the level), the level equals pushes less pops since the last reset or flush
// (a harness count) and never exceeds DEPTH, and one tracked entry, pushed at a free choice
// of the solver, reaches the head after exactly the entries pushed before it have left and
// is read there unchanged until it is popped (the one-tracked-entry argument: since the entry
// is arbitrary, every entry leaves in order and unchanged).
// Assumptions: the reset is asserted in the first cycle; every other input is free (the
// handshakes of the ports need no rule from the user: a push into a full FIFO is not taken).
module fv_fifo #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 5
) (
    // Clock and reset
    input logic             i_clk,
    input logic             i_rst_n,
    // Free inputs of the FIFO
    input logic             i_flush,
    input logic             i_wr_valid,
    input logic [WIDTH-1:0] i_wr_data,
    input logic             i_rd_ready,
    // Choice of the tracked entry
    input logic             i_track
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [CNT_W-1:0] cnt_t;

  logic             wr_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  cnt_t             level;
  logic             init_r = 1'b1;  // first cycle of the proof (formal initial value)
  logic             push;
  logic             pop;
  cnt_t             count_r;  // pushes less pops since the reset or the last flush
  logic             trk_r;  // the tracked entry is in the FIFO
  cnt_t             trk_ahead_r;  // entries ahead of the tracked one
  logic [WIDTH-1:0] trk_data_r;  // datapath register, written at the tracked push

  gys_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (i_wr_data),
      .o_rd_valid(rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (rd_data),
      .o_level   (level)
  );

  assign push = i_wr_valid && wr_ready;
  assign pop  = rd_valid && i_rd_ready;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Reference count and tracked entry. In the flush cycle the handshakes have no effect.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      count_r     <= '0;
      trk_r       <= 1'b0;
      trk_ahead_r <= '0;
    end else begin
      count_r <= count_r + cnt_t'(push) - cnt_t'(pop);
      if (trk_r) begin
        if (pop && (trk_ahead_r == '0)) begin
          trk_r <= 1'b0;
        end else if (pop) begin
          trk_ahead_r <= trk_ahead_r - cnt_t'(1);
        end
      end else if (push && i_track) begin
        trk_r       <= 1'b1;
        trk_ahead_r <= count_r - cnt_t'(pop);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push && i_track && !trk_r) begin
      trk_data_r <= i_wr_data;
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
  a_level :
  assert property (@(posedge i_clk) !i_rst_n || (level == count_r));

  a_level_max :
  assert property (@(posedge i_clk) !i_rst_n || (level <= cnt_t'(DEPTH)));

  a_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || (wr_ready == (level != cnt_t'(DEPTH))));

  a_no_underflow :
  assert property (@(posedge i_clk) !i_rst_n || (rd_valid == (level != '0)));

  a_track_held :
  assert property (@(posedge i_clk) !i_rst_n || !trk_r || (trk_ahead_r < level));

  a_track_order :
  assert property (@(posedge i_clk) !i_rst_n || !trk_r || (trk_ahead_r != '0) ||
                   (rd_valid && (rd_data == trk_data_r)));

  // ---------------------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------------------
  c_full :
  cover property (@(posedge i_clk) i_rst_n && !wr_ready && i_wr_valid);

  c_full_pop_push :
  cover property (@(posedge i_clk) i_rst_n && !i_flush && !wr_ready && pop && i_wr_valid);

  c_track_deep :
  cover property (@(posedge i_clk) i_rst_n && !i_flush && trk_r && (trk_ahead_r == '0) && pop &&
                  (count_r == cnt_t'(DEPTH)));

  c_track_last :
  cover property (@(posedge i_clk) i_rst_n && trk_r && (trk_ahead_r == cnt_t'(DEPTH - 1)));

  c_flush_full :
  cover property (@(posedge i_clk) i_rst_n && i_flush && !wr_ready);

endmodule
