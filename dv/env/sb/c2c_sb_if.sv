// c2c_sb_if: controls of the sideband channel model for one direction, set by the tests.
`timescale 1ps / 1fs
interface c2c_sb_if;
  int unsigned ber_ppm;  // random data bit errors per million forwarded-clock edges
  int unsigned flip_req;  // one-shot: invert the data for the next N bit periods
  int unsigned stuck;  // 0 none, 1 data stuck at 0, 2 data stuck at 1, 3 clock and data at 0
  longint unsigned bits_flipped;
  longint unsigned clk_edges;  // rising edges of the forwarded clock that reached the far end
  // The wires as sent (tx) and as the far end receives them (rx), for the packet monitors.
  logic tx_clk;
  logic tx_data;
  logic rx_clk;
  logic rx_data;

  initial begin
    ber_ppm = 0;
    flip_req = 0;
    stuck = 0;
    bits_flipped = 0;
    clk_edges = 0;
  end
endinterface
