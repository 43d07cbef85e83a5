// gys_regs_lsnap: lane-domain status of gys_regs: PRBS error counts, lane-status snapshot.
//
// Function:   the PRBS error count of each physical lane is kept by its gys_pcs (wrong bits
//             counted in the receive clock, 16 bits, saturating) and read here as a value. A
//             clear set from the core domain (a write to PRBS_ERR_CNT) crosses through a
//             gys_bus_sync and pulses the clear of those lanes' gys_pcs; the set is done once
//             each of them shows a count taken after its clear reached the receive clock. The
//             lane status and the counts cross together through a gys_bus_sync offered every
//             cycle, with a flag on the first snapshot taken after a set was done; o_prbs_clr_busy
//             is high from the write until that snapshot has arrived, and the lanes of the set
//             read zero meanwhile, so no read after the write returns a count from before it.
//             One clear set is in flight at a time; sets written meanwhile merge and wait. Every
//             counter reads zero until the first snapshot arrives.
// Latency:    snapshot age at most one round trip (about 2 * (STAGES+1) cycles of each clock);
//             a clear: the set's crossing, the clear's round trip through gys_pcs (its unit
//             page) and up to two snapshot round trips.
// Handshakes: i_prbs_clr is a single-cycle core pulse per lane, at least two cycles before the
//             next read of the counters (gys_regs_stat serves one request at a time);
//             o_prbs_clr_lane is a single-cycle lane pulse per lane; i_prbs_busy rises the
//             cycle after it.
module gys_regs_lsnap #(
    parameter int unsigned NUM_PHY = 9
) (
    // Lane domain: clock, reset, status and events
    input  logic                                                       i_clk_lane,
    input  logic                                                       i_rst_lane_n,
    input  gys_reg_pkg::lane_status_t                                  i_lane_status,
    input  logic                      [             NUM_PHY-1:0][15:0] i_prbs_cnt,
    input  logic                      [             NUM_PHY-1:0]       i_prbs_busy,
    output logic                      [             NUM_PHY-1:0]       o_prbs_clr_lane,
    // Core domain: clock, reset, snapshot and clear
    input  logic                                                       i_clk_core,
    input  logic                                                       i_rst_core_n,
    output gys_reg_pkg::lane_status_t                                  o_lane_status,
    output logic                      [gys_reg_pkg::MAX_PHY-1:0][15:0] o_prbs_cnt,
    input  logic                      [             NUM_PHY-1:0]       i_prbs_clr,
    output logic                                                       o_prbs_clr_busy
);

  import gys_reg_pkg::*;

  if ((NUM_PHY < 2) || (NUM_PHY > MAX_PHY)) begin : g_bad_params
    $error("gys_regs_lsnap: NUM_PHY out of range");
  end

  typedef logic [MAX_PHY-1:0][15:0] cnt_vec_t;
  localparam int unsigned SNAP_W = $bits(lane_status_t) + $bits(cnt_vec_t) + 1;

  cnt_vec_t                   cnt_r;  // lane domain: the counts of gys_pcs, registered
  cnt_vec_t                   cnt_nxt;
  logic         [NUM_PHY-1:0] wait_r;  // lane domain: lanes cleared, count not yet shown
  logic         [NUM_PHY-1:0] wait_nxt;
  logic                       set_done;  // lane domain: every lane of the set shows its clear
  logic         [NUM_PHY-1:0] clr_pend_r;  // core domain: lanes written, not yet handed over
  logic         [NUM_PHY-1:0] clr_pend_nxt;
  logic         [NUM_PHY-1:0] clr_fly_r;  // core domain: handed over, not yet seen cleared
  logic         [NUM_PHY-1:0] clr_fly_nxt;
  logic                       clr_offer;
  logic                       clr_ready;
  logic                       clr_xfer;
  logic                       clr_valid;
  logic         [NUM_PHY-1:0] clr_data;
  logic         [NUM_PHY-1:0] clr;
  logic                       done_r;  // lane domain: a set done, no snapshot taken since
  logic                       done_nxt;
  logic                       snap_ready;
  logic                       snap_valid;
  lane_status_t               snap_status;
  cnt_vec_t                   snap_cnt;
  logic                       snap_done;  // the snapshot was taken after the set in flight
  logic                       snap_ok_r;  // a snapshot has arrived since the core reset
  logic         [NUM_PHY-1:0] stale;  // lanes whose snapshot count predates their clear

  // ---------------------------------------------------------------------------------------
  // Clear sets, core to lane. Hazard: the snapshot crossing runs on its own, so a snapshot
  // arriving after the clear's acknowledge may still have been taken before the clear, and
  // the clear itself acts later still, in the receive clock of each lane. Only a snapshot
  // flagged done, taken after every lane of the set showed its cleared count, shows it; until
  // then the lanes of the set read zero and the write waits. A set is handed over only when
  // the previous one has been seen done, so the one flag always belongs to the set in flight.
  // ---------------------------------------------------------------------------------------
  assign clr_offer = (clr_pend_r != '0) && (clr_fly_r == '0);
  assign clr_xfer  = clr_offer && clr_ready;

  always_comb begin : c_clr_pend
    clr_pend_nxt = i_prbs_clr | (clr_xfer ? '0 : clr_pend_r);
  end

  always_comb begin : c_clr_fly
    clr_fly_nxt = clr_fly_r;
    if (snap_valid && snap_done) clr_fly_nxt = '0;
    if (clr_xfer) clr_fly_nxt = clr_pend_r;
  end

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      clr_pend_r <= '0;
      clr_fly_r  <= '0;
    end else begin
      clr_pend_r <= clr_pend_nxt;
      clr_fly_r  <= clr_fly_nxt;
    end
  end

  gys_bus_sync #(
      .WIDTH(NUM_PHY)
  ) u_clr_sync (
      .i_src_clk  (i_clk_core),
      .i_src_rst_n(i_rst_core_n),
      .i_src_valid(clr_offer),
      .o_src_ready(clr_ready),
      .i_src_data (clr_pend_r),
      .i_dst_clk  (i_clk_lane),
      .i_dst_rst_n(i_rst_lane_n),
      .o_dst_valid(clr_valid),
      .o_dst_data (clr_data)
  );

  assign clr = clr_valid ? clr_data : '0;

  assign o_prbs_clr_lane = clr;

  // A clear written waits until the snapshot that shows it has arrived: the write is done
  // when the counts are cleared where they are counted, and a read after it sees that.
  assign o_prbs_clr_busy = (clr_pend_r != '0) || (clr_fly_r != '0);

  // ---------------------------------------------------------------------------------------
  // PRBS error counts (lane domain): the counts of gys_pcs, and the set's progress
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_cnt
    cnt_nxt = '0;
    for (int p = 0; p < NUM_PHY; p++) cnt_nxt[p] = i_prbs_cnt[p];
  end

  // A lane of the set waits from its clear pulse until its gys_pcs is no longer busy (busy
  // from the cycle after the pulse): its count is then one taken after the clear.
  always_comb begin : c_wait
    wait_nxt = clr | (wait_r & i_prbs_busy);
    set_done = (wait_r != '0) && ((wait_r & i_prbs_busy) == '0);
  end

  // The flag rises with the first registered counts that show every clear of the set (same
  // edge) and leaves in the next snapshot taken.
  always_comb begin : c_done
    done_nxt = set_done || (done_r && !snap_ready);
  end

  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
      cnt_r  <= '0;
      wait_r <= '0;
      done_r <= 1'b0;
    end else begin
      cnt_r  <= cnt_nxt;
      wait_r <= wait_nxt;
      done_r <= done_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Snapshot, lane to core
  // ---------------------------------------------------------------------------------------
  gys_bus_sync #(
      .WIDTH(SNAP_W)
  ) u_snap_sync (
      .i_src_clk  (i_clk_lane),
      .i_src_rst_n(i_rst_lane_n),
      .i_src_valid(1'b1),
      .o_src_ready(snap_ready),
      .i_src_data ({i_lane_status, cnt_r, done_r}),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_rst_core_n),
      .o_dst_valid(snap_valid),
      .o_dst_data ({snap_status, snap_cnt, snap_done})
  );

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      snap_ok_r <= 1'b0;
    end else if (snap_valid) begin
      snap_ok_r <= 1'b1;
    end
  end

  assign stale = clr_pend_r | clr_fly_r;

  always_comb begin : c_prbs_cnt
    o_prbs_cnt = '0;
    for (int p = 0; p < NUM_PHY; p++) begin
      o_prbs_cnt[p] = (snap_ok_r && !stale[p]) ? snap_cnt[p] : '0;
    end
  end

  assign o_lane_status = snap_ok_r ? snap_status : '0;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Counters of absent lanes stay zero.
  for (genvar p = NUM_PHY; p < MAX_PHY; p++) begin : g_a_absent
    a_absent_zero :
    assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n) cnt_r[p] == '0);
  end

  // A clear set is delivered as a single-cycle pulse, never while a set is still waiting.
  a_clr_alone :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n) (clr != '0) |-> (wait_r == '0))
  else $error("gys_regs_lsnap: clear set while the previous one waits");

  // A clear set is delivered as a single-cycle pulse.
  a_clr_pulse :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n) (clr != '0) |=> (clr == '0));

  // One set in flight: a set is handed over only after the previous one was seen done.
  a_one_set :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      clr_xfer |-> (clr_fly_r == '0));

  // A written lane reads zero from the next cycle until its clear is seen in a snapshot.
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_a_stale
    a_stale_zero :
    assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n) i_prbs_clr[p] |=> stale[p]);
  end
`endif

endmodule
