// gys_ram_sp: single-port synchronous RAM (technology wrapper).
//
// Function:   one access per cycle. A read (i_req && !i_we) returns the word at i_addr on
//             o_rdata the next cycle; o_rdata then holds until the next read (a write or an idle
//             cycle leaves it unchanged). A write (i_req && i_we) stores i_wdata at i_addr. No
//             reset, no byte mask; the contents are undefined after power-up.
//             Simulation and small arrays: a behavioural array. With GYS_ASAP7_MACROS defined
//             (chip build) an array over MACRO_MIN_BITS is tiled in width and depth onto the
//             ASAP7 one-port fake RAM of least total area; the macro drives its output only the
//             cycle after a read, so a hold register keeps o_rdata until the next read.
// Latency:    read data one cycle after the read request.
// Handshakes: none; every request is taken. i_addr must be below DEPTH.
module gys_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    // Clock
    input  logic                     i_clk,
    // Access port
    input  logic                     i_req,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef logic [ADDR_W-1:0] addr_t;

  localparam addr_t ADDR_LAST = addr_t'(DEPTH - 1);

  // ---------------------------------------------------------------------------------------
  // Macro table: the platform's one-port fake RAMs (no write mask), words x bits and area
  // in thousandths of a square micron; the choice is gys_ram_pkg::macro_pick.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NUM_MACROS = 5;

  typedef gys_ram_pkg::macro_tab_t macro_tab_t;

  localparam macro_tab_t MACRO_D = '{256, 2048, 256, 256, 128, 0, 0, 0};
  localparam macro_tab_t MACRO_W = '{256, 39, 128, 64, 64, 0, 0, 0};
  localparam macro_tab_t MACRO_AREA = '{2751883, 3353857, 1375941, 687971, 343985, 0, 0, 0};

`ifdef GYS_ASAP7_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;  // the flow's limit for a flop array
  localparam bit USE_MACRO = (WIDTH * DEPTH > MACRO_MIN_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif
  localparam int unsigned MACRO = gys_ram_pkg::macro_pick(
      NUM_MACROS, MACRO_D, MACRO_W, MACRO_AREA, WIDTH, DEPTH
  );

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(DEPTH >= 2)) begin : g_bad_param
    $error("gys_ram_sp: DEPTH must be at least 2");
  end
  if (!(WIDTH >= 1)) begin : g_bad_width
    $error("gys_ram_sp: WIDTH must be at least 1");
  end
  if (!(MACRO < NUM_MACROS)) begin : g_bad_macro
    $error("gys_ram_sp: no macro found for the array");
  end

  logic rd_en;

  assign rd_en = i_req && !i_we;

  if (USE_MACRO) begin : g_macro
    localparam int unsigned M_256X256 = 0;
    localparam int unsigned M_2048X39 = 1;
    localparam int unsigned M_256X128 = 2;
    localparam int unsigned M_256X64 = 3;
    localparam int unsigned M_128X64 = 4;

    // -------------------------------------------------------------------------------------
    // Macro tiling: TILE_ROWS x TILE_COLS macros; the high address bits pick the tile row
    // -------------------------------------------------------------------------------------
    localparam int unsigned MAC_W = MACRO_W[MACRO];
    localparam int unsigned MAC_D = MACRO_D[MACRO];
    localparam int unsigned MAC_AW = $clog2(MAC_D);
    localparam int unsigned TILE_COLS = (WIDTH + MAC_W - 1) / MAC_W;
    localparam int unsigned TILE_ROWS = (DEPTH + MAC_D - 1) / MAC_D;
    localparam int unsigned PAD_W = TILE_COLS * MAC_W;
    localparam int unsigned TROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

    typedef logic [TROW_W-1:0] trow_t;

    logic  [   MAC_AW-1:0]            tile_addr;
    trow_t                            tile_row;
    logic  [TILE_ROWS-1:0]            tile_ce;
    logic  [    PAD_W-1:0]            wdata_pad;
    logic  [TILE_ROWS-1:0][PAD_W-1:0] tile_rdata;
    trow_t                            rd_row_r;
    logic                             rd_vld_r;
    logic  [    WIDTH-1:0]            rd_word;
    logic  [    WIDTH-1:0]            hold_r;

    assign tile_addr = MAC_AW'(i_addr);
    assign wdata_pad = PAD_W'(i_wdata);

    if (TILE_ROWS > 1) begin : g_trow
      assign tile_row = TROW_W'(i_addr >> MAC_AW);
    end else begin : g_trow1
      assign tile_row = '0;
    end

    always_comb begin : c_tile_ce
      for (int unsigned r = 0; r < TILE_ROWS; r++) begin
        tile_ce[r] = i_req && (tile_row == trow_t'(r));
      end
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        if (MACRO == M_256X256) begin : g_m
          fakeram7_256x256 u_mem (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*MAC_W+:MAC_W]),
              .rd_out (tile_rdata[r][c*MAC_W+:MAC_W])
          );
        end else if (MACRO == M_2048X39) begin : g_m
          fakeram7_2048x39 u_mem (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*MAC_W+:MAC_W]),
              .rd_out (tile_rdata[r][c*MAC_W+:MAC_W])
          );
        end else if (MACRO == M_256X128) begin : g_m
          fakeram_256x128 u_mem (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*MAC_W+:MAC_W]),
              .rd_out (tile_rdata[r][c*MAC_W+:MAC_W])
          );
        end else if (MACRO == M_256X64) begin : g_m
          fakeram_256x64 u_mem (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*MAC_W+:MAC_W]),
              .rd_out (tile_rdata[r][c*MAC_W+:MAC_W])
          );
        end else if (MACRO == M_128X64) begin : g_m
          fakeram7_128x64 u_mem (
              .clk    (i_clk),
              .ce_in  (tile_ce[r]),
              .we_in  (i_we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*MAC_W+:MAC_W]),
              .rd_out (tile_rdata[r][c*MAC_W+:MAC_W])
          );
        end
      end
    end

    // Output hold: the macro's output is valid only the cycle after a read. rd_vld_r and
    // rd_row_r have no reset: before the first read they choose between undefined words.
    always_ff @(posedge i_clk) begin
      rd_vld_r <= rd_en;
    end

    always_ff @(posedge i_clk) begin
      if (rd_en) begin
        rd_row_r <= tile_row;
      end
    end

    assign rd_word = tile_rdata[rd_row_r][WIDTH-1:0];

    always_ff @(posedge i_clk) begin
      if (rd_vld_r) begin
        hold_r <= rd_word;
      end
    end

    assign o_rdata = rd_vld_r ? rd_word : hold_r;
  end else begin : g_behav
    // -------------------------------------------------------------------------------------
    // Array model
    // -------------------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_req && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_en) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The RAM has no reset: each check starts at the second clock edge, because at the first edge
  // the user's control flops still hold their power-up values.
  a_req_known :
  assert property (@(posedge i_clk) 1'b1 |=> !$isunknown(i_req))
  else $error("gys_ram_sp: request unknown");

  a_ctrl_known :
  assert property (@(posedge i_clk) 1'b1 |=> (i_req -> !$isunknown({i_we, i_addr})))
  else $error("gys_ram_sp: write enable or address unknown on a request");

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_addr_chk
    a_addr_range :
    assert property (@(posedge i_clk) 1'b1 |=> (i_req -> (i_addr <= ADDR_LAST)))
    else $error("gys_ram_sp: address out of range");
  end
`endif

endmodule
