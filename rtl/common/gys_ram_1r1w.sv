// gys_ram_1r1w: RAM with one write port and one synchronous read port, one clock (technology
// wrapper).
//
// Function:   a write (i_wr_en) stores i_wr_data at i_wr_addr. A read (i_rd_en) returns the word
//             at i_rd_addr on o_rd_data the next cycle; o_rd_data then holds until the next
//             read. A read and a write of the same address in one cycle is undefined for the
//             macro: users avoid it, an assertion flags it, and this model returns the old word.
//             No reset; the contents are undefined after power-up.
//             Simulation and small arrays: a behavioural array. With GYS_ASAP7_MACROS defined
//             (chip build) an array over MACRO_MIN_BITS is tiled onto the ASAP7 1R1W fake
//             register file of least total area (write mask tied on, both clocks i_clk); a
//             hold register keeps o_rd_data between reads, as the macro does not.
// Latency:    read data one cycle after i_rd_en; a written word is readable from the next cycle.
// Handshakes: none; every access is taken. Addresses must be below DEPTH.
module gys_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    // Clock
    input  logic                     i_clk,
    // Write port
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    // Read port
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef logic [ADDR_W-1:0] addr_t;

  localparam addr_t ADDR_LAST = addr_t'(DEPTH - 1);

  // ---------------------------------------------------------------------------------------
  // Macro table: the platform's 1R1W fake register files (bit write mask), words x bits
  // and area in thousandths of a square micron; the choice is gys_ram_pkg::macro_pick.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NUM_MACROS = 3;

  typedef gys_ram_pkg::macro_tab_t macro_tab_t;

  localparam macro_tab_t MACRO_D = '{128, 64, 32, 0, 0, 0, 0, 0};
  localparam macro_tab_t MACRO_W = '{64, 64, 46, 0, 0, 0, 0, 0};
  localparam macro_tab_t MACRO_AREA = '{275188, 229324, 82413, 0, 0, 0, 0, 0};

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
    $error("gys_ram_1r1w: DEPTH must be at least 2");
  end
  if (!(WIDTH >= 1)) begin : g_bad_width
    $error("gys_ram_1r1w: WIDTH must be at least 1");
  end
  if (!(MACRO < NUM_MACROS)) begin : g_bad_macro
    $error("gys_ram_1r1w: no macro found for the array");
  end

  if (USE_MACRO) begin : g_macro
    localparam int unsigned M_128X64 = 0;
    localparam int unsigned M_64X64 = 1;
    localparam int unsigned M_32X46 = 2;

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

    logic  [   MAC_AW-1:0]            wr_tile_addr;
    logic  [   MAC_AW-1:0]            rd_tile_addr;
    trow_t                            wr_row;
    trow_t                            rd_row;
    logic  [TILE_ROWS-1:0]            tile_wen;
    logic  [TILE_ROWS-1:0]            tile_ren;
    logic  [    PAD_W-1:0]            wdata_pad;
    logic  [TILE_ROWS-1:0][PAD_W-1:0] tile_rdata;
    trow_t                            rd_row_r;
    logic                             rd_vld_r;
    logic  [    WIDTH-1:0]            rd_word;
    logic  [    WIDTH-1:0]            hold_r;

    assign wr_tile_addr = MAC_AW'(i_wr_addr);
    assign rd_tile_addr = MAC_AW'(i_rd_addr);
    assign wdata_pad    = PAD_W'(i_wr_data);

    if (TILE_ROWS > 1) begin : g_trow
      assign wr_row = TROW_W'(i_wr_addr >> MAC_AW);
      assign rd_row = TROW_W'(i_rd_addr >> MAC_AW);
    end else begin : g_trow1
      assign wr_row = '0;
      assign rd_row = '0;
    end

    always_comb begin : c_tile_en
      for (int unsigned r = 0; r < TILE_ROWS; r++) begin
        tile_wen[r] = i_wr_en && (wr_row == trow_t'(r));
        tile_ren[r] = i_rd_en && (rd_row == trow_t'(r));
      end
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        if (MACRO == M_128X64) begin : g_m
          fakeregfile_128x64 u_mem (
              .wclk     (i_clk),
              .wen_in   (tile_wen[r]),
              .waddr_in (wr_tile_addr),
              .wdata_in (wdata_pad[c*MAC_W+:MAC_W]),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (tile_ren[r]),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rdata[r][c*MAC_W+:MAC_W])
          );
        end else if (MACRO == M_64X64) begin : g_m
          fakeregfile_64x64 u_mem (
              .wclk     (i_clk),
              .wen_in   (tile_wen[r]),
              .waddr_in (wr_tile_addr),
              .wdata_in (wdata_pad[c*MAC_W+:MAC_W]),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (tile_ren[r]),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rdata[r][c*MAC_W+:MAC_W])
          );
        end else if (MACRO == M_32X46) begin : g_m
          fakeregfile_32x46 u_mem (
              .wclk     (i_clk),
              .wen_in   (tile_wen[r]),
              .waddr_in (wr_tile_addr),
              .wdata_in (wdata_pad[c*MAC_W+:MAC_W]),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (tile_ren[r]),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rdata[r][c*MAC_W+:MAC_W])
          );
        end
      end
    end

    // Output hold: the macro's output is valid only the cycle after a read. rd_vld_r and
    // rd_row_r have no reset: before the first read they choose between undefined words.
    always_ff @(posedge i_clk) begin
      rd_vld_r <= i_rd_en;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    assign rd_word = tile_rdata[rd_row_r][WIDTH-1:0];

    always_ff @(posedge i_clk) begin
      if (rd_vld_r) begin
        hold_r <= rd_word;
      end
    end

    assign o_rd_data = rd_vld_r ? rd_word : hold_r;
  end else begin : g_behav
    // -------------------------------------------------------------------------------------
    // Array model: the read samples the array before this edge's write (old word on a
    // collision)
    // -------------------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The RAM has no reset: each check starts at the second clock edge, because at the first edge
  // the user's control flops still hold their power-up values.
  a_en_known :
  assert property (@(posedge i_clk) 1'b1 |=> !$isunknown({i_wr_en, i_rd_en}))
  else $error("gys_ram_1r1w: enable unknown");

  a_collision :
  assert property (@(posedge i_clk) 1'b1 |=> !(i_wr_en && i_rd_en && (i_wr_addr == i_rd_addr)))
  else $error("gys_ram_1r1w: read and write of the same address in one cycle");

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_addr_chk
    a_wr_addr_range :
    assert property (@(posedge i_clk) 1'b1 |=> (i_wr_en -> (i_wr_addr <= ADDR_LAST)))
    else $error("gys_ram_1r1w: write address out of range");

    a_rd_addr_range :
    assert property (@(posedge i_clk) 1'b1 |=> (i_rd_en -> (i_rd_addr <= ADDR_LAST)))
    else $error("gys_ram_1r1w: read address out of range");
  end
`endif

endmodule
