// gys_mlane_deskew: receive lane map, deskew FIFOs and AM alignment.
//
// Function: logical lane l takes the kept blocks of physical lane i_rx_map[l] into its deskew
//           FIFO (gys_fifo, DESKEW_DEPTH entries: am_kind_e and block). Hunting: data at a head
//           is dropped, an AM (good or damaged) waits until every active head is an AM; then
//           all pop and, when every AM is good with its own logical lane and the width, the
//           lanes are aligned. Aligned: all pop whenever all heads are valid; all heads AMs is
//           the AM check: per lane BIP-8 compared, failed (damaged AM, or another lane or
//           width) fires AM_BAD and counts, passed clears the count, the AM_LOSS_CHECKS-th
//           failure in a row loses alignment; any other mix loses it at once. A write into a
//           full FIFO flushes the FIFOs and names the lanes too late (DESKEW_OVF, kept for the
//           watchdog while hunting); STALL_CYCLES without a pop or 2 x i_am_interval +
//           AM_MARGIN data pops without an AM lose alignment. A lane with an empty FIFO offers
//           the arriving block as its head (bypass): DESKEW_DEPTH - 1 blocks of skew absorbed.
// Latency:  a block arriving at an empty FIFO pops in the same lane cycle at the earliest; pop
//           outputs are combinational (o_pop_*). AM_BAD leaves one cycle after the AM pop, the
//           BIP result two (mismatch register, then popcount register).
// Handshakes: no backpressure: the FIFOs only absorb skew. o_pop_data/o_pop_am mark a pop of
//           all active lanes in this cycle. Events are registered single-cycle pulses;
//           o_bip_err_bits is nonzero exactly in the cycle of its lane's o_evt_bip_err.
module gys_mlane_deskew #(
    parameter int unsigned NUM_LANES    = 8,
    parameter int unsigned DESKEW_DEPTH = 16
) (
    // Clock and reset, lane clock
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    // AM interval in data blocks per lane (tuning value, stable while aligned; 0: no check)
    input  logic              [         15:0]                         i_am_interval,
    // Lane control from gys_train
    input  gys_pkg::width_e                                           i_rx_width,
    input  logic              [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] i_rx_map,
    input  logic                                                      i_rx_align_en,
    // Classified blocks per physical lane
    input  logic              [  NUM_LANES:0]                         i_keep,
    input  gys_pkg::am_kind_e [  NUM_LANES:0]                         i_am_kind,
    input  logic              [  NUM_LANES:0][                  63:0] i_blk_data,
    // Pops to the destriper
    output logic                                                      o_pop_data,
    output logic                                                      o_pop_am,
    output logic              [NUM_LANES-1:0][                  63:0] o_pop_blk,
    // Status and events
    output logic                                                      o_aligned,
    output logic                                                      o_evt_align_lost,
    output logic              [NUM_LANES-1:0]                         o_evt_bip_err,
    output logic              [NUM_LANES-1:0][                   3:0] o_bip_err_bits,
    output logic              [NUM_LANES-1:0]                         o_evt_deskew_ovf,
    output logic              [NUM_LANES-1:0]                         o_evt_am_bad,
    // Physical lanes carrying an active logical lane while aligned
    output logic              [  NUM_LANES:0]                         o_phy_aligned,
    // Physical lanes named at an alignment loss (with o_evt_align_lost), and the active
    // lanes named while hunting: no good AM at the head since hunting began, or too late
    output logic              [  NUM_LANES:0]                         o_align_bad,
    output logic              [  NUM_LANES:0]                         o_align_no_am
);

  import gys_pkg::*;

  localparam int unsigned NUM_PHY = NUM_LANES + 1;
  localparam int unsigned BLK_W = 64;
  localparam int unsigned KIND_W = $bits(am_kind_e);
  localparam int unsigned ENT_W = KIND_W + BLK_W;  // AM kind and block
  localparam int unsigned CHK_W = $clog2(AM_LOSS_CHECKS + 1);  // failed AM checks in a row
  localparam int unsigned BIP_W = 8;
  localparam int unsigned BITS_W = 4;  // errored bit count of one AM, 0 to BIP_W
  localparam int unsigned LOG_LANES = $clog2(NUM_LANES);
  localparam int unsigned LVL_W = $clog2(DESKEW_DEPTH + 1);
  localparam int unsigned WIDTH_CODES = 4;
  localparam width_e MAX_WIDTH = width_e'(LOG_LANES);
  // Alignment timeouts. A healthy aligned link pops every lane cycle but for SKIP block times
  // and elastic-buffer phase steps (a few cycles), so STALL_CYCLES without a pop means the far
  // end sends no data or AM on any lane. AMs come every am_interval data blocks rounded up to
  // a flit boundary (at most 31 more), so 2 x am_interval + AM_MARGIN data pops without an AM
  // never happen on a healthy link; both count data blocks, so no ppm offset moves them.
  localparam int unsigned STALL_CYCLES = 128;
  localparam int unsigned STALL_W = $clog2(STALL_CYCLES + 1);
  localparam int unsigned AM_MARGIN = 64;
  localparam int unsigned POPS_W = 18;  // holds 2 x 65535 + AM_MARGIN
  localparam int unsigned HUNT_W = 15;  // lane cycles of hunting, holds 65535 / 2

  typedef logic [BLK_W-1:0] blk_t;

  typedef enum logic [1:0] {
    DSK_OFF     = 2'd0,  // alignment disabled, FIFOs flushed
    DSK_HUNT    = 2'd1,  // waiting for AMs at every head
    DSK_ALIGNED = 2'd2   // lanes pop together
  } dsk_state_e;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES) &&
        ((NUM_LANES & (NUM_LANES - 1)) == 0) && (DESKEW_DEPTH >= 4) && (DESKEW_DEPTH <= 64) &&
        ((DESKEW_DEPTH & (DESKEW_DEPTH - 1)) == 0))) begin : g_bad_param
    $error("gys_mlane_deskew: NUM_LANES or DESKEW_DEPTH out of range");
  end
  if (!((AM_LOSS_CHECKS >= 1) && (AM_TOL_BITS < AM_CMP_W))) begin : g_bad_am_param
    $error("gys_mlane_deskew: AM_LOSS_CHECKS or AM_TOL_BITS out of range");
  end

  function automatic logic [BIP_W-1:0] bip_fold(blk_t b);
    logic [BIP_W-1:0] f;
    f = '0;
    for (int unsigned k = 0; k < BLK_W / BIP_W; k++) begin
      f = f ^ b[BIP_W*k+:BIP_W];
    end
    return f;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  width_e                                 rx_w;
  logic       [NUM_LANES-1:0]             act;
  logic       [NUM_LANES-1:0]             wr_valid;
  logic       [NUM_LANES-1:0]             fifo_wr;
  logic       [NUM_LANES-1:0]             wr_ready;
  logic       [NUM_LANES-1:0]             fifo_v;
  logic       [NUM_LANES-1:0][ ENT_W-1:0] fifo_d;
  logic       [NUM_LANES-1:0]             fifo_pop;
  logic       [NUM_LANES-1:0]             byp;
  logic       [NUM_LANES-1:0][ ENT_W-1:0] wr_data;
  logic       [NUM_LANES-1:0]             hv;
  logic       [NUM_LANES-1:0][ ENT_W-1:0] hd;
  am_kind_e   [NUM_LANES-1:0]             hkind;
  logic       [NUM_LANES-1:0]             ham;  // head is an AM, good or damaged
  logic       [NUM_LANES-1:0]             hgood;  // head is a good AM
  logic       [NUM_LANES-1:0]             hok;  // good AM with the lane's number and the width
  logic       [NUM_LANES-1:0]             pop;
  logic       [NUM_LANES-1:0][ LVL_W-1:0] level;
  logic       [NUM_LANES-1:0]             ovf;
  logic                                   any_ovf;
  logic                                   all_v;
  logic                                   all_am;
  logic                                   any_am;
  logic                                   all_ok;
  logic                                   flush_r;
  logic                                   flush_nxt;
  dsk_state_e                             state_r;
  dsk_state_e                             state_nxt;
  logic                                   align_lost_r;
  logic                                   align_lost_nxt;
  logic                                   bip_chk;
  logic       [NUM_LANES-1:0][ BIP_W-1:0] bip_r;
  logic       [NUM_LANES-1:0][ BIP_W-1:0] bip_nxt;
  logic       [NUM_LANES-1:0][ BIP_W-1:0] bip_mis_nxt;
  logic       [NUM_LANES-1:0][ BIP_W-1:0] bip_mis_r;
  logic       [NUM_LANES-1:0]             bip_err_nxt;
  logic       [NUM_LANES-1:0]             bip_err_r;
  logic       [NUM_LANES-1:0][BITS_W-1:0] bip_bits_nxt;
  logic       [NUM_LANES-1:0][BITS_W-1:0] bip_bits_r;
  logic       [NUM_LANES-1:0]             late;  // lanes too late at an overflow in this cycle
  logic       [NUM_LANES-1:0]             ovf_nxt;  // DESKEW_OVF: the lanes an overflow names
  logic       [NUM_LANES-1:0]             ovf_r;
  logic       [NUM_LANES-1:0]             late_nxt;  // named too late since hunting began
  logic       [NUM_LANES-1:0]             late_r;
  logic       [   HUNT_W-1:0]             hunt_cnt_nxt;  // hunting cycles since the last flush
  logic       [   HUNT_W-1:0]             hunt_cnt_r;
  logic                                   hunt_ovf_nxt;  // an overflow since hunting began
  logic                                   hunt_ovf_r;
  logic                                   timed_nxt;  // an overflow now names the late lanes
  logic                                   timed_r;
  am_blk_t    [NUM_LANES-1:0]             head_am;
  logic       [NUM_LANES-1:0]             sus_nxt;  // lanes behind an alignment loss
  logic       [NUM_LANES-1:0]             sus_r;
  logic       [NUM_LANES-1:0]             seen_am_nxt;  // AM seen at the head while hunting
  logic       [NUM_LANES-1:0]             seen_am_r;
  logic       [  LOG_LANES:0]             n_act;
  logic       [  LOG_LANES:0]             n_am;
  logic       [  STALL_W-1:0]             stall_r;  // aligned lane cycles without a pop
  logic       [  STALL_W-1:0]             stall_nxt;
  logic       [   POPS_W-1:0]             pops_r;  // data pops since the last AM pop
  logic       [   POPS_W-1:0]             pops_nxt;
  logic       [   POPS_W-1:0]             gap_r;  // data pops between the last two AMs
  logic       [   POPS_W-1:0]             gap_nxt;
  logic                                   gap_v_r;  // gap_r holds the AM position
  logic                                   gap_v_nxt;
  logic       [   POPS_W-1:0]             am_limit;
  logic       [   POPS_W-1:0]             am_first;  // AM interval up to a flit boundary
  logic       [          4:0]             flit_mask;  // block times per flit, minus one
  logic                                   am_tmo_r;  // no AM for the AM timeout
  logic                                   am_tmo_nxt;
  logic                                   stall_tmo;
  logic                                   tmo_lost;  // alignment lost by a timeout
  logic       [NUM_LANES-1:0][ CHK_W-1:0] chk_cnt_r;  // failed AM checks in a row
  logic       [NUM_LANES-1:0][ CHK_W-1:0] chk_cnt_nxt;
  logic       [NUM_LANES-1:0]             chk_last;  // one more failed check loses alignment
  logic       [NUM_LANES-1:0]             chk_fail;  // failed AM check in this cycle
  logic                                   chk_lost;  // alignment lost by the check count
  logic       [NUM_LANES-1:0]             am_bad_r;
  logic       [NUM_LANES-1:0]             am_bad_nxt;

  if (LOG_LANES < WIDTH_CODES - 1) begin : g_width_clamp
    assign rx_w = (i_rx_width > MAX_WIDTH) ? MAX_WIDTH : i_rx_width;
  end else begin : g_width_full
    assign rx_w = i_rx_width;
  end

  // Active logical lanes: 0 .. 2^width-1.
  always_comb begin : c_act
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      act[l] = (l < (1 << rx_w));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lane map and FIFO writes
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_map
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      logic     sel_keep;
      am_kind_e sel_kind;
      blk_t     sel_blk;
      sel_keep = 1'b0;
      sel_kind = AMK_DATA;
      sel_blk  = '0;
      for (int unsigned p = 0; p < NUM_PHY; p++) begin
        if (i_rx_map[l] == LANE_ID_W'(p)) begin
          sel_keep = i_keep[p];
          sel_kind = i_am_kind[p];
          sel_blk  = i_blk_data[p];
        end
      end
      wr_valid[l] = act[l] && (state_r != DSK_OFF) && !flush_r && sel_keep;
      wr_data[l]  = {sel_kind, sel_blk};
      ovf[l]      = wr_valid[l] && !wr_ready[l];
    end
    any_ovf = |ovf;
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_fifo
    gys_fifo #(
        .WIDTH(ENT_W),
        .DEPTH(DESKEW_DEPTH)
    ) u_fifo (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_flush   (flush_r),
        .i_wr_valid(fifo_wr[l]),
        .o_wr_ready(wr_ready[l]),
        .i_wr_data (wr_data[l]),
        .o_rd_valid(fifo_v[l]),
        .i_rd_ready(fifo_pop[l]),
        .o_rd_data (fifo_d[l]),
        .o_level   (level[l])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Heads with bypass. gys_fifo frees a popped entry for a push only in the next cycle, so
  // without the bypass the latest lane would spend a cycle in its FIFO and the earliest lane,
  // full, could not take its block in the cycle of the common pop: the tolerance would be one
  // block less. A bypassed block is written only when it is not popped in its cycle (an AM
  // waiting for the other lanes); the FIFO is empty then, so the write always succeeds.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_bypass
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      byp[l]      = !fifo_v[l] && wr_valid[l];
      hv[l]       = fifo_v[l] || byp[l];
      hd[l]       = fifo_v[l] ? fifo_d[l] : wr_data[l];
      fifo_pop[l] = pop[l] && fifo_v[l];
      fifo_wr[l]  = wr_valid[l] && !(byp[l] && pop[l]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Head state
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_heads
    all_v  = 1'b1;
    all_am = 1'b1;
    any_am = 1'b0;
    all_ok = 1'b1;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      head_am[l] = am_blk_t'(hd[l][BLK_W-1:0]);
      hkind[l] = am_kind_e'(hd[l][BLK_W+:KIND_W]);
      ham[l] = (hkind[l] != AMK_DATA);
      hgood[l] = (hkind[l] == AMK_GOOD);
      hok[l] = hgood[l] && (head_am[l].lane == LANE_ID_W'(l)) && (head_am[l].width == rx_w);
      if (act[l]) begin
        all_v &= hv[l];
        all_am &= hv[l] && ham[l];
        any_am |= hv[l] && ham[l];
        all_ok &= hok[l];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Alignment state machine and pops
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_align
    state_nxt      = state_r;
    pop            = '0;
    o_pop_data     = 1'b0;
    o_pop_am       = 1'b0;
    align_lost_nxt = 1'b0;
    tmo_lost       = 1'b0;
    bip_chk        = 1'b0;
    flush_nxt      = !i_rx_align_en;
    if (!i_rx_align_en) begin
      state_nxt = DSK_OFF;
    end else if (flush_r) begin
      // Flush cycle after an overflow: the heads are discarded and the overflowed lane has
      // lost a block, so nothing pops and no alignment is taken from them.
      if (state_r == DSK_OFF) begin
        state_nxt = DSK_HUNT;
      end
    end else begin
      unique case (state_r)
        DSK_OFF: begin
          state_nxt = DSK_HUNT;
        end
        DSK_HUNT: begin
          if (any_ovf) begin
            flush_nxt = 1'b1;
          end else if (all_am) begin
            pop = act;
            if (all_ok) begin
              state_nxt = DSK_ALIGNED;
              o_pop_am  = 1'b1;
            end
          end else begin
            pop = act & hv & ~ham;  // data before the first AM is dropped
          end
        end
        DSK_ALIGNED: begin
          if (any_ovf) begin
            flush_nxt = 1'b1;
            state_nxt = DSK_HUNT;
            align_lost_nxt = 1'b1;
          end else if (stall_tmo || am_tmo_r) begin
            // Hunting resumes on the heads as they are, as at any other loss.
            state_nxt = DSK_HUNT;
            align_lost_nxt = 1'b1;
            tmo_lost = 1'b1;
          end else if (all_v && !any_am) begin
            pop        = act;
            o_pop_data = 1'b1;
          end else if (all_am) begin
            // The AM check: every head is taken as its lane's AM, good or not.
            pop      = act;
            o_pop_am = 1'b1;
            bip_chk  = 1'b1;
            if (chk_lost) begin
              state_nxt = DSK_HUNT;
              align_lost_nxt = 1'b1;
            end
          end else if (all_v) begin
            state_nxt = DSK_HUNT;
            align_lost_nxt = 1'b1;
          end
        end
        default: begin
          state_nxt = DSK_OFF;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // AM check per lane. chk_last comes from the count register alone, so the loss decision adds
  // one AND-OR over the lanes beside the pop decision. The count clears whenever the deskew is
  // not aligned (and at the loss), so it never reaches AM_LOSS_CHECKS in the register.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_am_chk
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      chk_last[l] = (chk_cnt_r[l] == CHK_W'(AM_LOSS_CHECKS - 1));
      chk_fail[l] = act[l] && !hok[l];
    end
    chk_lost = ((chk_fail & chk_last) != '0);
  end

  // Apart from c_am_chk: chk_lost enters the pop decision, which gives bip_chk.
  assign am_bad_nxt = bip_chk ? chk_fail : '0;

  always_comb begin : c_am_chk_cnt
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      chk_cnt_nxt[l] = chk_cnt_r[l];
      if ((state_r != DSK_ALIGNED) || (state_nxt != DSK_ALIGNED)) begin
        chk_cnt_nxt[l] = '0;
      end else if (bip_chk) begin
        chk_cnt_nxt[l] = chk_fail[l] ? chk_cnt_r[l] + CHK_W'(1) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Alignment timeouts and AM spacing, from registers only: the timeout flags enter the pop
  // decision as registers. pops_r counts the data pops since the last AM pop; at each AM check
  // gap_r takes it, so gap_r is the position at which the next AMs are due (at the acquisition
  // this end's AM interval stands in).
  // ---------------------------------------------------------------------------------------
  assign am_limit  = {1'b0, i_am_interval, 1'b0} + POPS_W'(AM_MARGIN);
  assign flit_mask = 5'h1F >> rx_w;
  assign am_first  = (POPS_W'(i_am_interval) + POPS_W'(flit_mask)) & ~POPS_W'(flit_mask);
  assign stall_tmo = (stall_r == STALL_W'(STALL_CYCLES));

  always_comb begin : c_timeout
    stall_nxt  = '0;
    pops_nxt   = '0;
    gap_nxt    = gap_r;
    gap_v_nxt  = 1'b0;
    am_tmo_nxt = 1'b0;
    if ((state_r == DSK_ALIGNED) && (state_nxt == DSK_ALIGNED)) begin
      stall_nxt  = (o_pop_data || o_pop_am) ? '0 : stall_r + STALL_W'(1);
      pops_nxt   = pops_r;
      gap_v_nxt  = gap_v_r;
      am_tmo_nxt = (i_am_interval != '0) && (pops_r >= am_limit);
      if (o_pop_am) begin
        pops_nxt  = '0;
        gap_nxt   = pops_r;
        gap_v_nxt = 1'b1;
      end else if (o_pop_data && (pops_r != '1)) begin
        pops_nxt = pops_r + POPS_W'(1);
      end
    end else if ((state_r == DSK_HUNT) && (state_nxt == DSK_ALIGNED)) begin
      // Until the first AM check the next AMs are due after this end's AM interval, rounded
      // up to a flit boundary as the far end's transmitter does.
      gap_nxt   = am_first;
      gap_v_nxt = (i_am_interval != '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lanes behind an alignment loss (none at an overflow or a timeout). At the check count's
  // loss the lanes whose count ran out. Every head valid, AMs and data mixed, with the AM
  // position known (gap_v_r): at it, the lanes without an AM are named (late, or an AM beyond
  // the tolerance); before it, the lanes showing an AM (early: a block lost). This works at
  // two lanes and one. Past it, or with am_interval 0, the minority: the lanes without an AM
  // when most heads are AMs, else the lanes with an AM; none on a tie.
  // While hunting, the lanes that have shown an AM at the head are kept, so a watchdog expiry
  // can name the others (only while some lane has shown one). Registered, off the pop path.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_suspect
    n_act = '0;
    n_am  = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      n_act += (LOG_LANES + 1)'(act[l]);
      n_am += (LOG_LANES + 1)'(act[l] && ham[l]);
    end
    sus_nxt = '0;
    if ((state_r == DSK_ALIGNED) && align_lost_nxt && !any_ovf && !flush_r && !tmo_lost) begin
      if (bip_chk) begin
        sus_nxt = chk_fail & chk_last;
      end else if (gap_v_r && (pops_r == gap_r)) begin
        sus_nxt = act & ~ham;
      end else if (gap_v_r && (pops_r < gap_r)) begin
        sus_nxt = act & ham;
      end else if ({n_am, 1'b0} > {1'b0, n_act}) begin
        sus_nxt = act & ~ham;
      end else if ({n_am, 1'b0} < {1'b0, n_act}) begin
        sus_nxt = act & ham;
      end
    end
    // A lane whose AMs all arrive damaged shows no good AM: the watchdog names it.
    seen_am_nxt = '0;
    if (state_r == DSK_HUNT) begin
      seen_am_nxt = seen_am_r | (act & hv & hgood);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lanes too late at an overflow. While hunting the lanes that wait hold their AM in the
  // FIFO; a FIFO fills DESKEW_DEPTH blocks after its AM arrived, and the active lanes with no
  // AM held in their FIFO then (data at the head, an empty head, or an AM arriving in this
  // very cycle through the bypass: skew exactly DESKEW_DEPTH) are too late. After the flush
  // the late lane's own AM arrives first and fills its FIFO in turn, while the early lanes
  // wait for their next AM: seen alone, that overflow would name the early lanes. The two
  // overflows of an AM period are the skew apart one way and the period less the skew the
  // other, so only an overflow at least half the far end's AM interval after the last flush
  // or the start of hunting names lanes (with am_interval 0, one AM only: the first overflow
  // since hunting began). While aligned a FIFO fills when a lane stops delivering: the
  // lanes with an empty FIFO are named. The named lanes pulse DESKEW_OVF and, while hunting,
  // stay named until hunting ends, so the watchdog can fail them. The interval compare is
  // registered (timed_r, from the count one cycle old); the names add an AND-OR beside the
  // overflow, into registers.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_late
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      late[l] = act[l] && !(fifo_v[l] && (ham[l] || (state_r == DSK_ALIGNED)));
    end
    ovf_nxt  = '0;
    late_nxt = '0;
    if (any_ovf && ((state_r == DSK_ALIGNED) || timed_r)) begin
      ovf_nxt = late;
    end
    if (state_r == DSK_HUNT) begin
      late_nxt = late_r | ((any_ovf && timed_r) ? late : '0);
    end
  end

  always_comb begin : c_hunt_cnt
    hunt_cnt_nxt = '0;
    hunt_ovf_nxt = 1'b0;
    timed_nxt    = 1'b0;
    if ((state_r == DSK_HUNT) && !flush_r) begin
      hunt_cnt_nxt = (hunt_cnt_r == '1) ? hunt_cnt_r : hunt_cnt_r + HUNT_W'(1);
      timed_nxt = (i_am_interval[15:1] != '0) ? (hunt_cnt_r >= i_am_interval[15:1]) : !hunt_ovf_r;
    end
    if (state_r == DSK_HUNT) begin
      hunt_ovf_nxt = hunt_ovf_r || any_ovf;
    end
  end

  always_comb begin : c_pop_blk
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      o_pop_blk[l] = hd[l][BLK_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // BIP-8 per logical lane over the data blocks kept since the last AM
  // ---------------------------------------------------------------------------------------
  // A bit position is errored when either copy in the AM (BIP-8 or its inverse) disagrees
  // with the computed value; the mismatch is registered before the popcount, so the count
  // and its event leave one cycle after the mismatch register (two after the AM pop).
  always_comb begin : c_bip
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      bip_mis_nxt[l] = '0;
      if (bip_chk && act[l]) begin
        bip_mis_nxt[l] = (head_am[l].bip ^ bip_r[l]) | (head_am[l].bip_inv ^ ~bip_r[l]);
      end
      if (o_pop_am) begin
        bip_nxt[l] = '0;
      end else if (o_pop_data) begin
        bip_nxt[l] = bip_r[l] ^ bip_fold(hd[l][BLK_W-1:0]);
      end else begin
        bip_nxt[l] = bip_r[l];
      end
    end
  end

  always_comb begin : c_bip_count
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      bip_err_nxt[l]  = (bip_mis_r[l] != '0);
      bip_bits_nxt[l] = '0;
      for (int unsigned k = 0; k < BIP_W; k++) begin
        bip_bits_nxt[l] = bip_bits_nxt[l] + BITS_W'(bip_mis_r[l][k]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= DSK_OFF;
      flush_r      <= 1'b1;
      bip_r        <= '0;
      align_lost_r <= 1'b0;
      bip_mis_r    <= '0;
      bip_err_r    <= '0;
      bip_bits_r   <= '0;
      ovf_r        <= '0;
      late_r       <= '0;
      hunt_cnt_r   <= '0;
      hunt_ovf_r   <= 1'b0;
      timed_r      <= 1'b0;
      sus_r        <= '0;
      seen_am_r    <= '0;
      stall_r      <= '0;
      pops_r       <= '0;
      gap_v_r      <= 1'b0;
      am_tmo_r     <= 1'b0;
      chk_cnt_r    <= '0;
      am_bad_r     <= '0;
    end else begin
      state_r      <= state_nxt;
      flush_r      <= flush_nxt;
      bip_r        <= bip_nxt;
      align_lost_r <= align_lost_nxt;
      bip_mis_r    <= bip_mis_nxt;
      bip_err_r    <= bip_err_nxt;
      bip_bits_r   <= bip_bits_nxt;
      ovf_r        <= ovf_nxt;
      late_r       <= late_nxt;
      hunt_cnt_r   <= hunt_cnt_nxt;
      hunt_ovf_r   <= hunt_ovf_nxt;
      timed_r      <= timed_nxt;
      sus_r        <= sus_nxt;
      seen_am_r    <= seen_am_nxt;
      stall_r      <= stall_nxt;
      pops_r       <= pops_nxt;
      gap_v_r      <= gap_v_nxt;
      am_tmo_r     <= am_tmo_nxt;
      chk_cnt_r    <= chk_cnt_nxt;
      am_bad_r     <= am_bad_nxt;
    end
  end

  // AM spacing, a datapath register: taken at each AM check, read only with gap_v_r.
  always_ff @(posedge i_clk) begin
    if (o_pop_am) begin
      gap_r <= gap_nxt;
    end
  end

  assign o_aligned = (state_r == DSK_ALIGNED);

  always_comb begin : c_align_name
    for (int unsigned p = 0; p < NUM_PHY; p++) begin
      o_align_bad[p]   = 1'b0;
      o_align_no_am[p] = 1'b0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        o_align_bad[p] |= sus_r[l] && (i_rx_map[l] == LANE_ID_W'(p));
        o_align_no_am[p] |= act[l] && (late_r[l] || (!seen_am_r[l] && ((seen_am_r & act) != '0)))
            && (state_r == DSK_HUNT) && (i_rx_map[l] == LANE_ID_W'(p));
      end
    end
  end

  always_comb begin : c_phy_aligned
    for (int unsigned p = 0; p < NUM_PHY; p++) begin
      o_phy_aligned[p] = 1'b0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        o_phy_aligned[p] |= act[l] && (i_rx_map[l] == LANE_ID_W'(p));
      end
      o_phy_aligned[p] &= (state_r == DSK_ALIGNED);
    end
  end

  assign o_evt_align_lost = align_lost_r;
  assign o_evt_bip_err    = bip_err_r;
  assign o_bip_err_bits   = bip_bits_r;
  assign o_evt_deskew_ovf = ovf_r;
  assign o_evt_am_bad     = am_bad_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {DSK_OFF, DSK_HUNT, DSK_ALIGNED})
  else $error("gys_mlane_deskew: illegal state");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop & ~hv) == '0)
  else $error("gys_mlane_deskew: pop from an empty FIFO");

  a_pop_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_data || o_pop_am |-> (pop == act))
  else $error("gys_mlane_deskew: active lanes did not pop together");

  // A bypassed block that waits is written into an empty FIFO, never dropped.
  a_byp_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (byp & fifo_wr & ~wr_ready) == '0)
  else $error("gys_mlane_deskew: bypassed block not written");
  // Nothing pops in a flush cycle.
  a_flush_no_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> (pop == '0))
  else $error("gys_mlane_deskew: pop in a flush cycle");
  a_pop_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pop_data && o_pop_am))
  else $error("gys_mlane_deskew: data and AM pop in one cycle");

  // A timeout loses alignment only while aligned, and the stall count never passes its bound.
  a_tmo_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tmo_lost |-> (state_r == DSK_ALIGNED))
  else $error("gys_mlane_deskew: alignment timeout while not aligned");
  a_stall_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r <= STALL_W'(STALL_CYCLES))
  else $error("gys_mlane_deskew: stall count past its bound");
  a_tmo_no_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tmo_lost |-> (pop == '0))
  else $error("gys_mlane_deskew: pop in the cycle of an alignment timeout");

  // AM checks: only while aligned; AM_BAD only for a failed check; the count stays below
  // AM_LOSS_CHECKS in the register and a lane reaching it loses the alignment at that check.
  a_chk_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bip_chk |-> (state_r == DSK_ALIGNED))
  else $error("gys_mlane_deskew: AM check while not aligned");
  a_am_bad_at_chk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (am_bad_nxt != '0) |-> bip_chk && (state_r == DSK_ALIGNED))
  else $error("gys_mlane_deskew: AM_BAD outside an AM check while aligned");
  a_chk_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bip_chk && chk_lost |-> align_lost_nxt && (state_nxt == DSK_HUNT))
  else $error("gys_mlane_deskew: check count reached without an alignment loss");
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_chk_cnt
    a_chk_cnt_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) chk_cnt_r[l] < CHK_W'(AM_LOSS_CHECKS))
    else $error("gys_mlane_deskew: failed AM check count past its bound");
    a_chk_cnt_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r != DSK_ALIGNED) || !act[l] |-> (chk_cnt_r[l] == '0))
    else $error("gys_mlane_deskew: failed AM check count held while not aligned");
  end

  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_ovf |=> flush_r)
  else $error("gys_mlane_deskew: overflow without flush");

  // DESKEW_OVF only at an overflow, never while hunting before the interval has passed; the
  // lanes named too late are active and kept only while hunting; the hunting count restarts
  // at every flush.
  a_ovf_evt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ovf_nxt != '0) |-> any_ovf && ((state_r == DSK_ALIGNED) || timed_r))
  else $error("gys_mlane_deskew: DESKEW_OVF without an overflow that names lanes");
  a_late_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == DSK_HUNT) |-> ((late_r & ~act) == '0))
  else $error("gys_mlane_deskew: inactive lane named too late");
  a_late_hunt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != DSK_HUNT) |=> (late_r == '0))
  else $error("gys_mlane_deskew: lanes named too late kept outside hunting");
  a_hunt_cnt_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r |=> (hunt_cnt_r == '0) && !timed_r)
  else $error("gys_mlane_deskew: hunting count not restarted by a flush");

  // The errored bit count is 0 to 8 and nonzero exactly with its lane's BIP event.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_bip_chk
    a_bip_bits_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bip_bits_r[l] <= BITS_W'(BIP_W))
    else $error("gys_mlane_deskew: BIP errored bit count above 8");
    a_bip_bits_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (bip_bits_r[l] != '0) == bip_err_r[l])
    else $error("gys_mlane_deskew: BIP errored bit count without its event");
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_level_chk
    a_level_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) level[l] <= LVL_W'(DESKEW_DEPTH))
    else $error("gys_mlane_deskew: FIFO level above its depth");
  end

  a_inactive_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_valid & ~act) == '0)
  else $error("gys_mlane_deskew: write into an inactive lane");

  if (LOG_LANES < WIDTH_CODES - 1) begin : g_width_chk
    a_width_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rx_align_en |-> (i_rx_width <= MAX_WIDTH))
    else $error("gys_mlane_deskew: receive width wider than the configuration");
  end

  // Active logical lanes take distinct physical lanes.
  for (genvar a = 0; a < NUM_LANES; a++) begin : g_map_chk
    a_map_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rx_align_en && act[a] |-> (i_rx_map[a] < LANE_ID_W'(NUM_PHY)))
    else $error("gys_mlane_deskew: active logical lane mapped to no physical lane");
    for (genvar b = a + 1; b < NUM_LANES; b++) begin : g_pair
      a_map_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rx_align_en && act[a] && act[b] |-> (i_rx_map[a] != i_rx_map[b]))
      else $error("gys_mlane_deskew: two logical lanes take one physical lane");
    end
  end
`endif

endmodule
