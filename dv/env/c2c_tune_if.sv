// c2c_tune_if: lane tuning values other than the reset values, for the tests that need them
// before the register unit can write them. While en is set the bench forces them onto both
// ends' lane tuning values; set them before the block reset.
`timescale 1ps / 1fs
interface c2c_tune_if;
  logic        en;
  logic [15:0] am_interval;
  logic [15:0] skip_interval;
  logic [15:0] join_hold;
  logic [19:0] watchdog;

  initial begin
    en = 1'b0;
    am_interval = 16'd1024;
    skip_interval = 16'd1024;
    join_hold = 16'd4096;
    watchdog = 20'd65536;
  end
endinterface
