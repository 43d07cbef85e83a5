// ram_sp_env: one gys_ram_sp against ram_model. Every address is written first, then random
// reads, writes and idle cycles; o_rdata is checked the cycle after each read and checked to
// hold through writes and idle cycles.
module ram_sp_env #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic i_clk,
    input bit   i_run
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  gys_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_req  (req),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  ram_model m;
  int unsigned fill_addr;
  bit exp_known;  // the last read returned a defined word
  logic [WIDTH-1:0] exp_data;
  logic [WIDTH-1:0] hold_data;
  bit read_prev;
  bit have_read;
  int unsigned n_reads;
  int unsigned n_writes;
  int unsigned n_checks;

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
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    fill_addr = 0;
    exp_known = 1'b0;
    read_prev = 1'b0;
    have_read = 1'b0;
    n_reads = 0;
    n_writes = 0;
    n_checks = 0;
  end

  always @(posedge i_clk) begin
    // Output of the previous cycle's request.
    if (read_prev) begin
      if (exp_known) begin
        if (rdata !== exp_data) begin
          $fatal(1, "ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, exp_data);
        end
        n_checks++;
      end
      hold_data = rdata;
      have_read = 1'b1;
    end else if (have_read && (rdata !== hold_data)) begin
      $fatal(1, "ram_sp %0dx%0d: read data did not hold", DEPTH, WIDTH);
    end
    // This edge's request against the model (the read sees the array before this edge).
    read_prev = req && !we;
    if (req && !we) begin
      exp_known = m.defined(addr);
      if (exp_known) exp_data = WIDTH'(m.read(addr));
      n_reads++;
    end
    if (req && we) begin
      m.write(addr, ram_model::word_t'(wdata));
      n_writes++;
    end
    // Next request.
    if (!i_run) begin
      req <= 1'b0;
    end else if (fill_addr < DEPTH) begin
      req <= 1'b1;
      we <= 1'b1;
      addr <= ADDR_W'(fill_addr);
      wdata <= rand_word();
      fill_addr++;
    end else begin
      req <= $urandom_range(9, 0) < 8;
      we <= $urandom_range(1, 0) == 1;
      addr <= ADDR_W'($urandom_range(DEPTH - 1, 0));
      wdata <= rand_word();
    end
  end

  function automatic void final_check(int unsigned min_checks);
    $display("MEASURED tb_cmn_ram sp_%0dx%0d_reads_checked %0d", DEPTH, WIDTH, n_checks);
    if (n_checks < min_checks) $fatal(1, "ram_sp %0dx%0d: too few checked reads", DEPTH, WIDTH);
    if (n_writes < DEPTH) $fatal(1, "ram_sp %0dx%0d: too few writes", DEPTH, WIDTH);
  endfunction

endmodule
