// c2c_sb_channel: the sideband wires of one direction between the two dies: a board delay on
// the forwarded clock and the data alike, random or one-shot data bit errors (the data
// inverted for one bit period, between two falling edges of the forwarded clock), and a stuck
// line. The wires before and after the channel are copied to the control interface for the
// packet monitors. The two ends' core clocks differ (the bench's clocks), so the forwarded
// clock is asynchronous to the receiver.
`timescale 1ps / 1fs
module c2c_sb_channel #(
    parameter int unsigned DELAY_PS = 1500
) (
    input  logic     i_clk,
    input  logic     i_data,
           c2c_sb_if ctl,
    output logic     o_clk,
    output logic     o_data
);
  logic clk_d;
  logic data_d;
  logic flip;

  initial begin
    clk_d  = 1'b0;
    data_d = 1'b0;
    flip   = 1'b0;
  end

  always @(i_clk) clk_d <= #(DELAY_PS) i_clk;
  always @(i_data) data_d <= #(DELAY_PS) i_data;

  // A bit error lasts one bit: from the falling edge of the forwarded clock, where the sender
  // changes its data, to the next one; the receiver takes the bit at the rising edge between.
  always @(negedge i_clk) begin
    if (ctl.flip_req != 0) begin
      flip <= 1'b1;
      ctl.flip_req--;
      ctl.bits_flipped++;
    end else if ((ctl.ber_ppm != 0) && (($urandom() % 1_000_000) < ctl.ber_ppm)) begin
      flip <= 1'b1;
      ctl.bits_flipped++;
    end else begin
      flip <= 1'b0;
    end
  end

  logic flip_d;
  initial flip_d = 1'b0;
  always @(flip) flip_d <= #(DELAY_PS) flip;

  always @(posedge clk_d) ctl.clk_edges++;

  assign ctl.tx_clk  = i_clk;
  assign ctl.tx_data = i_data;
  assign ctl.rx_clk  = o_clk;
  assign ctl.rx_data = o_data;

  always_comb begin
    case (ctl.stuck)
      1: begin
        o_clk  = clk_d;
        o_data = 1'b0;
      end
      2: begin
        o_clk  = clk_d;
        o_data = 1'b1;
      end
      3: begin
        o_clk  = 1'b0;
        o_data = 1'b0;
      end
      default: begin
        o_clk  = clk_d;
        o_data = data_d ^ flip_d;
      end
    endcase
  end
endmodule
