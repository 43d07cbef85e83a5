// regs_test_wr_rd: read after write for every register whose value comes from another clock
// domain while its write goes the other way: PRBS_ERR_CNT[p] (counted in the lane domain,
// read through the core domain's snapshot, cleared by a write that crosses to the lane
// domain; every other writable register is stored in the domain that serves its reads). Per
// word, on the APB and on the remote port: errors counted, then a clearing write and a read in
// the next transfer; then the same with an error in every lane cycle across the write.
// Expected values: the register model (access type WC, field bits of the configuration) and the
// bench's own count of the errors it drove; a read after the write may only hold errors driven
// since the write started, and once they settle every error driven after the write completed.
class regs_test_wr_rd extends regs_test_base;
  localparam int unsigned SLOP = 2;  // lane cycles between driving an error and its count
  // APB wait states at most, the figures of the README's measured results (APB at 100 MHz):
  // a clearing write waits for the clear's round trip through the lane's receive clock.
  localparam int unsigned WR_WAITS_MAX = 12;
  localparam int unsigned RD_WAITS_MAX = 6;

  longint unsigned driven[9];  // errors the bench has driven per lane
  bit stream[9];  // lane has an error in every lane cycle
  int unsigned wr_waits_max;  // APB wait states of the clearing writes and of the reads
  int unsigned rd_waits_max;

  function new(regs_env env_);
    super.new(env_);
  endfunction

  // Background driver: one error per lane cycle on the streaming lanes, counted when driven.
  task drive();
    forever begin
      @(posedge vif.clk_lane);
      #1;
      vif.evt_lane.prbs_err = '0;
      for (int p = 0; p < 9; p++) begin
        if (stream[p]) begin
          vif.evt_lane.prbs_err[p] = 1'b1;
          driven[p]++;
        end
      end
    end
  endtask

  // The value the model expects of a word holding count n.
  function bit [31:0] expect_of(bit [15:0] addr, longint unsigned n);
    regs_reg r;
    r = m.by_addr[addr];
    return 32'((n > 65535) ? 65535 : n) & r.mask;
  endfunction

  task burst(int unsigned p, int unsigned n);
    stream[p] = 1'b1;
    repeat (n) @(posedge vif.clk_lane);
    stream[p] = 1'b0;
    env.core_cycles(60);
  endtask

  // One access on the APB or the remote port.
  task xfer(bit remote, bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
            output bit [31:0] rdata);
    bit err;
    if (remote) env.rmt(write, addr, wdata, strb, rdata, err);
    else env.apb(write, addr, wdata, strb, 3'd0, rdata, err);
    regs_log::check(!err, $sformatf(
                    "%s %s of 0x%04h answered an error",
                    remote ? "remote" : "APB",
                    write ? "write" : "read",
                    addr
                    ));
  endtask

  // Counted errors, then a clearing write with the read in the next transfer.
  task quiet_case(bit remote, int unsigned p);
    bit              [15:0] addr;
    bit              [31:0] d;
    bit              [ 3:0] strb;
    longint unsigned        e0;
    string                  what;
    addr = 16'(gys_reg_pkg::R_PRBS_ERR_CNT0 + 4 * p);
    what = $sformatf("%s PRBS_ERR_CNT[%0d]", remote ? "remote" : "APB", p);
    regs_log::check(m.by_addr[addr].acc == AT_WC, $sformatf("%s is not WC in the model", what));
    e0 = driven[p];
    burst(p, 1 + urand(40));
    xfer(remote, 1'b0, addr, '0, '0, d);
    regs_log::check(d == expect_of(addr, driven[p] - e0), $sformatf(
                    "%s: read 0x%08h before the write, expected 0x%08h",
                    what,
                    d,
                    expect_of(
                        addr, driven[p] - e0
                    )
                    ));
    strb = 4'(1 + urand(15));
    xfer(remote, 1'b1, addr, rand32(), strb, d);
    if (!remote && (env.last_waits > wr_waits_max)) wr_waits_max = env.last_waits;
    xfer(remote, 1'b0, addr, '0, '0, d);
    if (!remote && (env.last_waits > rd_waits_max)) rd_waits_max = env.last_waits;
    regs_log::check(
        d == 0, $sformatf(
        "%s: read 0x%08h right after its clearing write (PSTRB 0x%h), expected 0", what, d, strb));
  endtask

  // An error in every lane cycle across the write: the read right after may hold only errors
  // driven since the write started; after they stop, the count holds every error driven after
  // the write completed and none from before it started.
  task stream_case(bit remote, int unsigned p);
    bit [15:0] addr;
    bit [31:0] d;
    longint unsigned e_start, e_done, e_read, e_end;
    string what;
    addr = 16'(gys_reg_pkg::R_PRBS_ERR_CNT0 + 4 * p);
    what = $sformatf("%s PRBS_ERR_CNT[%0d] under errors", remote ? "remote" : "APB", p);
    stream[p] = 1'b1;
    env.lane_cycles(200 + urand(200));
    e_start = driven[p];
    xfer(remote, 1'b1, addr, rand32(), 4'hF, d);
    e_done = driven[p];
    xfer(remote, 1'b0, addr, '0, '0, d);
    e_read = driven[p];
    regs_log::check(d <= expect_of(addr, e_read - e_start + SLOP), $sformatf(
                    "%s: read %0d right after the write, only %0d errors driven since it began",
                    what,
                    d,
                    e_read - e_start
                    ));
    stream[p] = 1'b0;
    e_end = driven[p];
    env.core_cycles(60);
    xfer(remote, 1'b0, addr, '0, '0, d);
    regs_log::check(d <= expect_of(addr, e_end - e_start + SLOP), $sformatf(
                    "%s: settled count %0d, only %0d errors driven since the write began",
                    what,
                    d,
                    e_end - e_start
                    ));
    regs_log::check(d + SLOP >= expect_of(addr, e_end - e_done), $sformatf(
                    "%s: settled count %0d, %0d errors driven after the write completed",
                    what,
                    d,
                    e_end - e_done
                    ));
  endtask

  virtual task run();
    for (int p = 0; p < 9; p++) begin
      driven[p] = 0;
      stream[p] = 1'b0;
    end
    wr_waits_max = 0;
    rd_waits_max = 0;
    fork
      drive();
    join_none
    for (int p = 0; p < 9; p++) begin
      quiet_case(1'b0, p);
      quiet_case(1'b1, p);
      stream_case(1'b0, p);
      stream_case(1'b1, p);
    end
    $display("MEASURED regs_prbs_clear_waits write %0d read %0d APB wait states at most",
             wr_waits_max, rd_waits_max);
    regs_log::check(wr_waits_max <= WR_WAITS_MAX, $sformatf(
                    "clearing write: %0d APB wait states, at most %0d", wr_waits_max, WR_WAITS_MAX
                    ));
    regs_log::check(
        rd_waits_max <= RD_WAITS_MAX, $sformatf(
        "PRBS_ERR_CNT read: %0d APB wait states, at most %0d", rd_waits_max, RD_WAITS_MAX));
  endtask
endclass
