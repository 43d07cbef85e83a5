// tb_cmn_ram_macro: gys_ram_sp and gys_ram_1r1w in their macro form (GYS_ASAP7_MACROS, the
// chip build) against a reference array, on the models of the ASAP7 fake RAMs in
// rtl/common/tech. The sizes are the design's users (replay buffer 256 x 512, receive-buffer
// bank 128 x 528, trace RAM 2048 x 128, page links 512 x 9) and sizes that tile in width and
// depth, a depth that is not a power of two, a depth below the macro's, each macro of the
// tables once, and one array under the macro threshold that stays behavioural.
// The macro's read during a same-address write is undefined: that read is not checked here.
module tb_cmn_ram_macro #(
    parameter int unsigned CONFIG = 0
);

  localparam int unsigned HALF = 1000;  // ps
  localparam int unsigned RUN_CYCLES = 30000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  int unsigned seed;
  logic clk;
  bit run;
  int unsigned cyc;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_cmn_ram_macro: CONFIG %0d seed %0d", CONFIG, seed);
    clk = 1'b0;
    forever #(HALF) clk = ~clk;
  end

  always @(posedge clk) begin
    cyc++;
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "tb_cmn_ram_macro: watchdog expired");
  end

  ram_sp_env #(
      .WIDTH(512),
      .DEPTH(256)
  ) u_sp_256x512 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_sp_env #(
      .WIDTH(528),
      .DEPTH(128)
  ) u_sp_128x528 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_sp_env #(
      .WIDTH(128),
      .DEPTH(2048)
  ) u_sp_2048x128 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_sp_env #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_sp_300x100 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_sp_env #(
      .WIDTH(32),
      .DEPTH(4096)
  ) u_sp_4096x32 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_sp_env #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_sp_256x64 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_sp_env #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_sp_64x32 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_1r1w_env #(
      .WIDTH(9),
      .DEPTH(512),
      .OLD_ON_COLLISION(1'b0)
  ) u_tp_512x9 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_1r1w_env #(
      .WIDTH(72),
      .DEPTH(64),
      .OLD_ON_COLLISION(1'b0)
  ) u_tp_64x72 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_1r1w_env #(
      .WIDTH(64),
      .DEPTH(100),
      .OLD_ON_COLLISION(1'b0)
  ) u_tp_100x64 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_1r1w_env #(
      .WIDTH(128),
      .DEPTH(64),
      .OLD_ON_COLLISION(1'b0)
  ) u_tp_64x128 (
      .i_clk(clk),
      .i_run(run)
  );

  ram_1r1w_env #(
      .WIDTH(72),
      .DEPTH(24),
      .OLD_ON_COLLISION(1'b1)
  ) u_tp_24x72 (
      .i_clk(clk),
      .i_run(run)
  );

  initial begin
    cyc = 0;
    run = 1'b0;
    repeat (3) @(posedge clk);
    run = 1'b1;
    repeat (RUN_CYCLES / 2) @(posedge clk);
    fork
      u_tp_512x9.collision_check();
      u_tp_64x72.collision_check();
      u_tp_100x64.collision_check();
      u_tp_64x128.collision_check();
      u_tp_24x72.collision_check();
    join
    repeat (RUN_CYCLES / 2) @(posedge clk);
    run = 1'b0;
    repeat (3) @(posedge clk);
    u_sp_256x512.final_check(5000);
    u_sp_128x528.final_check(5000);
    u_sp_2048x128.final_check(5000);
    u_sp_300x100.final_check(5000);
    u_sp_4096x32.final_check(5000);
    u_sp_256x64.final_check(5000);
    u_sp_64x32.final_check(5000);
    u_tp_512x9.final_check(5000);
    u_tp_64x72.final_check(5000);
    u_tp_100x64.final_check(5000);
    u_tp_64x128.final_check(5000);
    u_tp_24x72.final_check(5000);
    $display("TEST PASSED");
    $finish;
  end

  // The macro form must be the one built, with the tiling of least area (worked out by hand
  // from the macro tables): the names below exist only in the wrappers' macro branch, so a
  // build without it fails to compile. Macro indices: one-port 0 256x256, 1 2048x39,
  // 2 256x128, 3 256x64, 4 128x64; 1R1W 0 128x64, 1 64x64, 2 32x46.
  typedef struct {
    string name;
    int unsigned macro, exp_macro;
    int unsigned cols, exp_cols;
    int unsigned rows, exp_rows;
  } tiling_t;

  initial begin
    tiling_t t[$];
    t.push_back('{"sp_256x512", u_sp_256x512.u_dut.MACRO, 0, u_sp_256x512.u_dut.g_macro.TILE_COLS,
                2, u_sp_256x512.u_dut.g_macro.TILE_ROWS, 1});
    t.push_back('{"sp_128x528", u_sp_128x528.u_dut.MACRO, 4, u_sp_128x528.u_dut.g_macro.TILE_COLS,
                9, u_sp_128x528.u_dut.g_macro.TILE_ROWS, 1});
    t.push_back('{"sp_2048x128", u_sp_2048x128.u_dut.MACRO, 2,
                u_sp_2048x128.u_dut.g_macro.TILE_COLS, 1, u_sp_2048x128.u_dut.g_macro.TILE_ROWS, 8
                });
    t.push_back('{"sp_300x100", u_sp_300x100.u_dut.MACRO, 4, u_sp_300x100.u_dut.g_macro.TILE_COLS,
                2, u_sp_300x100.u_dut.g_macro.TILE_ROWS, 3});
    t.push_back('{"sp_4096x32", u_sp_4096x32.u_dut.MACRO, 1, u_sp_4096x32.u_dut.g_macro.TILE_COLS,
                1, u_sp_4096x32.u_dut.g_macro.TILE_ROWS, 2});
    t.push_back('{"sp_256x64", u_sp_256x64.u_dut.MACRO, 3, u_sp_256x64.u_dut.g_macro.TILE_COLS, 1,
                u_sp_256x64.u_dut.g_macro.TILE_ROWS, 1});
    t.push_back('{"tp_512x9", u_tp_512x9.u_dut.MACRO, 0, u_tp_512x9.u_dut.g_macro.TILE_COLS, 1,
                u_tp_512x9.u_dut.g_macro.TILE_ROWS, 4});
    t.push_back('{"tp_64x72", u_tp_64x72.u_dut.MACRO, 2, u_tp_64x72.u_dut.g_macro.TILE_COLS, 2,
                u_tp_64x72.u_dut.g_macro.TILE_ROWS, 2});
    t.push_back('{"tp_100x64", u_tp_100x64.u_dut.MACRO, 0, u_tp_100x64.u_dut.g_macro.TILE_COLS, 1,
                u_tp_100x64.u_dut.g_macro.TILE_ROWS, 1});
    t.push_back('{"tp_64x128", u_tp_64x128.u_dut.MACRO, 1, u_tp_64x128.u_dut.g_macro.TILE_COLS, 2,
                u_tp_64x128.u_dut.g_macro.TILE_ROWS, 1});
    foreach (t[i]) begin
      if ((t[i].macro != t[i].exp_macro) || (t[i].cols != t[i].exp_cols) ||
          (t[i].rows != t[i].exp_rows)) begin
        $fatal(1, "tb_cmn_ram_macro: %s tiled as macro %0d, %0d x %0d; expected %0d, %0d x %0d",
               t[i].name, t[i].macro, t[i].cols, t[i].rows, t[i].exp_macro, t[i].exp_cols,
               t[i].exp_rows);
      end
    end
    $display("MEASURED tb_cmn_ram_macro tilings_checked %0d", t.size());
  end

  // The two small arrays stay behavioural (the generate branch exists only then).
  initial begin
    if ($bits(u_sp_64x32.u_dut.g_behav.rdata_r) != 32) $fatal(1, "sp_64x32 not behavioural");
    if ($bits(u_tp_24x72.u_dut.g_behav.rd_data_r) != 72) $fatal(1, "tp_24x72 not behavioural");
  end

endmodule
