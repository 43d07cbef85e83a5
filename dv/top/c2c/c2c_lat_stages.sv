// c2c_lat_stages: latency of one message from end A to end B split into the stages of its
// path, for the latency test (+lat_stages; one message in flight at a time). Per message it
// takes the first cycle of each stage after the first beat accepted at A's slaves: the first
// row out of A's packer, the first row at the lane side of A's core-to-lane FIFO, the first
// row of the data flit taken by A's striper, that row at B's receive check, B's first slot
// entry into and out of the lane-to-core FIFO, and the first beat valid at B's masters; it
// prints the stage times in core cycles and, at the end, each stage's minimum and maximum
// as MEASURED lines.
`timescale 1ps / 1fs
module c2c_lat_stages (
    // End A, core clock: first beat accepted, packer row out
    input logic i_clk_core_a,
    input logic i_accept,
    input logic i_pack_row,
    // End A, lane clock: core-to-lane FIFO read side, data flit row 0 taken by the striper
    input logic i_clk_lane_a,
    input logic i_body_valid,
    input logic i_tx_row0,
    // End B, lane clock: data flit row 0 at the receive check, slot entry out of it
    input logic i_clk_lane_b,
    input logic i_rx_row0,
    input logic i_slot_lane,
    // End B, core clock: slot entry at the core side, first beat valid at the masters
    input logic i_clk_core_b,
    input logic i_slot_core,
    input logic i_m_valid
);
  localparam real CORE_PERIOD_PS = 2000.0;
  localparam int unsigned NUM_ST = 7;
  localparam string ST_NAME[NUM_ST] = '{
      "core_tx",
      "c2l_fifo",
      "lane_tx",
      "lanes_rx_front",
      "rx_check",
      "l2c_fifo",
      "rx_buf"
  };

  bit on;
  bit busy;  // a message accepted and not yet valid at the far end
  realtime t_mark[NUM_ST+1];  // accept, then the end of each stage
  bit seen[NUM_ST+1];
  real st_min[NUM_ST];
  real st_max[NUM_ST];
  int unsigned n_msgs;
  logic m_valid_q;

  initial begin
    on = $test$plusargs("lat_stages");
    busy = 0;
    n_msgs = 0;
    m_valid_q = 1'b0;
    for (int s = 0; s < NUM_ST; s++) begin
      st_min[s] = 1.0e30;
      st_max[s] = 0.0;
    end
  end

  // The first occurrence of stage mark k of the message in flight.
  function automatic void mark(int k);
    if (on && busy && !seen[k]) begin
      seen[k]   = 1;
      t_mark[k] = $realtime;
    end
  endfunction

  always @(posedge i_clk_core_a) begin
    if (on && !busy && i_accept) begin
      busy = 1;
      foreach (seen[k]) seen[k] = 0;
      seen[0]   = 1;
      t_mark[0] = $realtime;
    end else if (i_pack_row) begin
      mark(1);
    end
  end

  always @(posedge i_clk_lane_a) begin
    if (i_body_valid) mark(2);
    if (i_tx_row0) mark(3);
  end

  always @(posedge i_clk_lane_b) begin
    if (i_rx_row0) mark(4);
    if (i_slot_lane) mark(5);
  end

  always @(posedge i_clk_core_b) begin
    if (i_slot_core) mark(6);
    if (on && busy && i_m_valid && !m_valid_q) begin
      string line;
      t_mark[NUM_ST] = $realtime;
      for (int k = 1; k < NUM_ST; k++) begin
        if (!seen[k]) $fatal(1, "c2c_lat_stages: stage %s not seen", ST_NAME[k-1]);
      end
      line = "";
      for (int s = 0; s < NUM_ST; s++) begin
        real c;
        c = (t_mark[s+1] - t_mark[s]) / CORE_PERIOD_PS;
        if (c < st_min[s]) st_min[s] = c;
        if (c > st_max[s]) st_max[s] = c;
        line = {line, $sformatf(" %s %0.2f", ST_NAME[s], c)};
      end
      $display("latency stages (core cycles):%s", line);
      n_msgs++;
      busy = 0;
    end
    m_valid_q <= i_m_valid;
  end

  final begin
    if (on && (n_msgs != 0)) begin
      for (int s = 0; s < NUM_ST; s++) begin
        $display("MEASURED c2c_latency stage_%s_core_cycles %0.2f to %0.2f", ST_NAME[s], st_min[s],
                 st_max[s]);
      end
    end
  end
endmodule
