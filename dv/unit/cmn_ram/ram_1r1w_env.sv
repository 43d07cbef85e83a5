// ram_1r1w_env: one gys_ram_1r1w against ram_model. Every address is written first, then
// random reads and writes in the same cycle at different addresses (a read right after a
// write of the same address must see the new word); o_rd_data is checked the cycle after each
// read and checked to hold otherwise. A directed read and write of one address in one cycle,
// with the cell's collision assertion turned off, checks that the model returns the old word
// (OLD_ON_COLLISION) or, for the macro form where that read is undefined, that the write took.
module ram_1r1w_env #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit OLD_ON_COLLISION = 1'b1
) (
    input logic i_clk,
    input bit   i_run
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  gys_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  ram_model m;
  int unsigned fill_addr;
  bit exp_known;
  logic [WIDTH-1:0] exp_data;
  logic [WIDTH-1:0] hold_data;
  bit read_prev;
  bit have_read;
  int unsigned n_reads;
  int unsigned n_checks;
  int unsigned n_after_write;  // reads of the address written the cycle before
  int unsigned n_collisions;
  bit directed;  // the collision task drives the ports

  // A random word of WIDTH bits, every bit random.
  function automatic logic [WIDTH-1:0] rand_word();
    logic [WIDTH-1:0] w = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      w = (w << 32) | WIDTH'($urandom());
    end
    return w;
  endfunction

  initial begin
    m = new();
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    fill_addr = 0;
    exp_known = 1'b0;
    read_prev = 1'b0;
    have_read = 1'b0;
    n_reads = 0;
    n_checks = 0;
    n_after_write = 0;
    n_collisions = 0;
    directed = 1'b0;
  end

  always @(posedge i_clk) begin
    bit nxt_wr_en;
    bit nxt_rd_en;
    logic [ADDR_W-1:0] nxt_wr_addr;
    logic [ADDR_W-1:0] nxt_rd_addr;
    if (read_prev) begin
      if (exp_known) begin
        if (rd_data !== exp_data) begin
          $fatal(1, "ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, exp_data);
        end
        n_checks++;
      end
      hold_data = rd_data;
      have_read = 1'b1;
    end else if (have_read && (rd_data !== hold_data)) begin
      $fatal(1, "ram_1r1w %0dx%0d: read data did not hold", DEPTH, WIDTH);
    end
    // Read before write: the read of this edge sees the array before this edge's write.
    read_prev = rd_en;
    if (rd_en) begin
      exp_known = m.defined(rd_addr) && (OLD_ON_COLLISION || !(wr_en && (wr_addr == rd_addr)));
      if (exp_known) exp_data = WIDTH'(m.read(rd_addr));
      n_reads++;
    end
    if (wr_en) m.write(wr_addr, ram_model::word_t'(wr_data));
    // Next cycle (the directed collision drives the ports itself).
    if (directed) begin
      // ports driven by collision_check
    end else if (!i_run) begin
      wr_en <= 1'b0;
      rd_en <= 1'b0;
    end else if (fill_addr < DEPTH) begin
      wr_en   <= 1'b1;
      wr_addr <= ADDR_W'(fill_addr);
      wr_data <= rand_word();
      rd_en   <= 1'b0;
      fill_addr++;
    end else begin
      nxt_wr_en = $urandom_range(9, 0) < 6;
      nxt_wr_addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      nxt_rd_en = $urandom_range(9, 0) < 7;
      // Often read the address written at this edge: the new word must come out.
      nxt_rd_addr = (wr_en && ($urandom_range(3, 0) == 0)) ? wr_addr :
          ADDR_W'($urandom_range(DEPTH - 1, 0));
      // Never a read and a write of one address in one cycle.
      if (nxt_wr_en && nxt_rd_en && (nxt_wr_addr == nxt_rd_addr)) begin
        nxt_wr_addr = (32'(nxt_wr_addr) == DEPTH - 1) ? '0 : nxt_wr_addr + 1'b1;
      end
      if (nxt_rd_en && wr_en && (nxt_rd_addr == wr_addr)) n_after_write++;
      wr_en   <= nxt_wr_en;
      wr_addr <= nxt_wr_addr;
      wr_data <= rand_word();
      rd_en   <= nxt_rd_en;
      rd_addr <= nxt_rd_addr;
    end
  end

  // Directed collision with the cell's collision assertion off: the behavioural model returns
  // the old word, which the checks above compare with the reference (it reads before it
  // writes); in the macro form that read is undefined and unchecked (OLD_ON_COLLISION low).
  // The read of the next cycle checks that the colliding write took.
  task automatic collision_check();
    directed = 1'b1;
    @(negedge i_clk);
    wr_en   = 1'b1;
    wr_addr = '0;
    wr_data = rand_word();
    rd_en   = 1'b0;
    @(negedge i_clk);
    $assertoff(0, u_dut);
    wr_data = ~wr_data;
    rd_en   = 1'b1;
    rd_addr = '0;
    @(negedge i_clk);
    $asserton(0, u_dut);
    wr_en = 1'b0;
    rd_en = 1'b1;
    n_collisions++;
    @(negedge i_clk);
    rd_en = 1'b0;
    @(negedge i_clk);
    directed = 1'b0;
  endtask

  function automatic void final_check(int unsigned min_checks);
    $display("MEASURED tb_cmn_ram tp_%0dx%0d_reads_checked %0d", DEPTH, WIDTH, n_checks);
    $display("MEASURED tb_cmn_ram tp_%0dx%0d_reads_after_write %0d", DEPTH, WIDTH, n_after_write);
    if (n_checks < min_checks) $fatal(1, "ram_1r1w %0dx%0d: too few checked reads", DEPTH, WIDTH);
    if (n_after_write < min_checks / 20) $fatal(1, "ram_1r1w: too few reads after a write");
    if (n_collisions == 0) $fatal(1, "ram_1r1w: collision case not run");
  endfunction

endmodule
