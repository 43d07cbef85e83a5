// gys_flit_pack_place: stage 2 of the packer: the pair being placed, the fill, the placement.
//
// Function:   holds the control part of the pair (valid, VC, slot count, poison, slots still
//             to place and already placed) and the fill f of the building flit. Each cycle it
//             places the rest of message 0, then of message 1, into slots f..14 of a writable
//             buffer, running on into positions 15.. (the first PRE_SLOTS slots of the next
//             flit) when the flit fills; message 1 waits for the next flit when message 0 ends
//             poisoned. While the building buffer is still being sent only prefix slots are
//             placed (into the owner's prefix register); poisoned messages only into a
//             writable buffer. It gives per position the write enable, the source (message and
//             slot) and the slot code, and closes the flit when full, right after a poisoned
//             message, or (i_flush_ok) when nothing is pending and no next pair is offered.
//             FEC mode (i_fec_mode, static): a flit holds 14 slots; placement counts logical
//             positions 0..13 for the flit and 14.. for the prefix, mapped to the physical
//             positions 0..13 and 15.., so position 14 (slot 14) is never written.
// Latency:    a pair loaded in cycle t is placed from cycle t+1; a flit closes in the cycle of
//             the write that fills it.
// Handshakes: o_load: stage 2 takes the next pair (i_nx_*, stage 1's or the one taken at the
//             message port) in this cycle (it is done or empty). i_can_write low: only
//             prefix slots are placed, nothing closes.
module gys_flit_pack_place #(
    parameter int unsigned PRE_SLOTS = 8
) (
    // Clock and reset
    input logic i_clk,
    input logic i_rst_n,
    // Next pair: stage 1's, else the one taken at the message port in this cycle
    input logic [1:0] i_nx_valid,
    input gys_pkg::vc_t [1:0] i_nx_vc,
    input logic [1:0][gys_pkg::MSG_SLOTS_W-1:0] i_nx_slots,
    input logic [1:0] i_nx_poison,
    output logic o_load,
    // Building-buffer state and flush condition
    input logic i_can_write,
    input logic i_flush_ok,
    input logic i_fec_mode,
    output logic [5:0] o_fill,
    // Slot writes into the building buffer
    output logic [gys_pkg::SLOTS_PER_FLIT+PRE_SLOTS-1:0] o_wen,
    output logic [gys_pkg::SLOTS_PER_FLIT+PRE_SLOTS-1:0] o_src1,
    output logic [gys_pkg::SLOTS_PER_FLIT+PRE_SLOTS-1:0][2:0] o_srcj,
    output gys_pkg::slot_code_t [gys_pkg::SLOTS_PER_FLIT+PRE_SLOTS-1:0] o_code,
    // Flit close
    output logic o_close,
    output logic o_close_poison,
    output logic o_close_timeout,
    output gys_pkg::ftype_t o_type
);

  import gys_pkg::*;

  localparam int unsigned NMSG = 2;
  localparam int unsigned NPOS = SLOTS_PER_FLIT + PRE_SLOTS;  // flit slots, then prefix
  localparam int unsigned POS_W = 6;  // slot arithmetic up to NPOS plus a sign margin

  typedef logic [MSG_SLOTS_W-1:0] mslots_t;
  typedef logic [POS_W-1:0] pos_t;

  localparam pos_t FLIT_SLOTS = pos_t'(SLOTS_PER_FLIT);
  localparam pos_t FLIT_SLOTS_FEC = pos_t'(SLOTS_PER_FLIT_FEC);
  localparam pos_t PRE = pos_t'(PRE_SLOTS);
  localparam int unsigned HOLE = SLOTS_PER_FLIT_FEC;  // physical position left out in FEC mode

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((PRE_SLOTS >= 1) && (PRE_SLOTS < SLOTS_PER_FLIT_FEC))) begin : g_bad_param
    $error("gys_flit_pack_place: PRE_SLOTS must be 1 to 13");
  end
  if (SLOTS_PER_FLIT_FEC + 1 != SLOTS_PER_FLIT) begin : g_bad_fec
    $error("gys_flit_pack_place: the FEC flit must leave out exactly the last slot");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic    [NMSG-1:0] v_r;
  logic    [NMSG-1:0] v_nxt;
  vc_t     [NMSG-1:0] vc_r;
  mslots_t [NMSG-1:0] slots_r;
  logic    [NMSG-1:0] pois_r;
  mslots_t [NMSG-1:0] rem_r;  // slots still to place, zero when done or not valid
  mslots_t [NMSG-1:0] rem_nxt;
  mslots_t [NMSG-1:0] off_r;  // slots already placed
  mslots_t [NMSG-1:0] off_nxt;
  pos_t               f_r;  // slots used in the building flit, 0..14 (0..PRE in the prefix)
  pos_t               f_nxt;

  pos_t               flit_slots;  // slots of a full flit in the current mode
  pos_t               space_a;  // free slots in region A
  pos_t               space_t;  // free slots in all
  pos_t               lim0;  // slots message 0 may take
  pos_t               lim1;
  pos_t               left_a;  // region A slots left after message 0
  pos_t               n0;  // slots of message 0 placed this cycle
  pos_t               n1;
  logic               end0;  // message 0 places its EOM slot this cycle
  logic               end1;
  logic               pend0;  // message 0 ends poisoned this cycle
  logic               pend1;
  logic               blk1;  // message 1 cannot be placed this cycle
  pos_t               fnew;  // fill after this cycle's writes
  logic               done;  // nothing of the pair left after this cycle
  logic               close_full;
  logic               close_pois;
  logic               close_to;

  // ---------------------------------------------------------------------------------------
  // Placement of this cycle
  // ---------------------------------------------------------------------------------------
  function automatic pos_t min_pos(pos_t a, pos_t b);
    return (a < b) ? a : b;
  endfunction

  // The mode is a static select (it changes only while the packer is empty), so the two
  // constants only move the placement arithmetic's operand, not its depth.
  assign flit_slots = i_fec_mode ? FLIT_SLOTS_FEC : FLIT_SLOTS;

  always_comb begin : c_place
    // Region A is the building flit: slots f..flit_slots-1 when its buffer is writable, else
    // only the prefix slots f..PRE_SLOTS-1 (the buffer is still being sent). With the buffer
    // writable the placement may run past the flit's last slot into the prefix slots of the
    // next flit, so a message straddling the boundary costs no extra cycle. A poisoned message
    // is placed in region A of a writable buffer only: the flit it ends can always close at
    // once.
    if (i_can_write) begin
      space_a = flit_slots - f_r;
      space_t = flit_slots - f_r + PRE;
    end else begin
      space_a = (f_r < PRE) ? PRE - f_r : '0;
      space_t = space_a;
    end
    lim0   = !pois_r[0] ? space_t : (i_can_write ? space_a : '0);
    n0     = min_pos(pos_t'(rem_r[0]), lim0);
    end0   = (rem_r[0] != '0) && (n0 == pos_t'(rem_r[0]));
    pend0  = end0 && pois_r[0];
    // Message 1 follows only when message 0 is complete and did not end the flit poisoned.
    blk1   = pend0 || (n0 != pos_t'(rem_r[0]));
    left_a = (space_a > n0) ? space_a - n0 : '0;
    lim1   = !pois_r[1] ? space_t - n0 : (i_can_write ? left_a : '0);
    n1     = blk1 ? '0 : min_pos(pos_t'(rem_r[1]), lim1);
    end1   = (rem_r[1] != '0) && (n1 == pos_t'(rem_r[1]));
    pend1  = end1 && pois_r[1];
    fnew   = f_r + n0 + n1;
    done   = (n0 == pos_t'(rem_r[0])) && (n1 == pos_t'(rem_r[1]));
  end

  // ---------------------------------------------------------------------------------------
  // Close decision. A flush closes only a non-empty flit with nothing pending in stage 2
  // after this cycle's writes and no next pair (none in stage 1, none taken in this cycle).
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_close
    close_full = i_can_write && (fnew >= flit_slots);
    close_pois = pend0 || pend1;
    close_to   = i_can_write && i_flush_ok && (fnew != '0) && done && (i_nx_valid == '0);
  end

  assign o_close         = close_full || close_pois || close_to;
  assign o_close_poison  = close_pois;
  assign o_close_timeout = close_to && !close_full && !close_pois;
  assign o_type          = close_full ? ftype_t'(flit_slots) : ftype_t'(fnew);
  assign o_load          = done;
  assign o_fill          = f_r;

  // ---------------------------------------------------------------------------------------
  // Per-slot write enable, source and slot code, first per logical position p, with p a
  // constant. They are formed from registers alone, not from the placed counts n0 and n1:
  // message 0 covers the positions from the fill f up to f + rem0 that lie in its region,
  // message 1 (when not blocked) those from f + rem0 up to f + rem0 + rem1 in its region. A
  // region ends at a constant: 15 + PRE (14 + PRE in FEC mode) with the buffer writable, 15
  // (14) for a poisoned message there, PRE for a busy buffer, none for a poisoned message
  // there; so the min of the count and the free space, and the sum of the fill and the count
  // placed, become per-position compares with constants and with the two register sums. This
  // is the same placement as n0, n1 and fnew above (asserted below).
  // ---------------------------------------------------------------------------------------
  pos_t                       s0;  // f + rem0: end of message 0, start of message 1
  pos_t                       s1;  // f + rem0 + rem1: end of message 1
  logic                       hold1;  // message 1 blocked: blk1, formed from registers
  logic       [NPOS-1:0]      l_wen;
  logic       [NPOS-1:0]      l_src1;
  logic       [NPOS-1:0][2:0] l_srcj;
  slot_code_t [NPOS-1:0]      l_code;

  assign s0 = f_r + pos_t'(rem_r[0]);
  assign s1 = s0 + pos_t'(rem_r[1]);

  // Message 0 does not complete (its end lies past its region) or ends poisoned.
  always_comb begin : c_blk1
    logic over0;
    if (i_can_write) begin
      over0 = s0 > (pois_r[0] ? flit_slots : flit_slots + PRE);
    end else begin
      over0 = pois_r[0] || (s0 > PRE);
    end
    hold1 = (rem_r[0] != '0) && (pois_r[0] || over0);
  end

  always_comb begin : c_lslots
    for (int p = 0; p < NPOS; p++) begin
      pos_t pp;
      logic lt_fs;  // p below the end of the flit
      logic lt_fsp;  // p below the end of the prefix after the flit
      logic rg0;  // p in message 0's region
      logic rg1;
      pos_t j0;
      pos_t j1;
      logic in0;
      logic in1;
      pp = pos_t'(p);
      lt_fs = i_fec_mode ? (pp < FLIT_SLOTS_FEC) : (pp < FLIT_SLOTS);
      lt_fsp = i_fec_mode ? (pp < FLIT_SLOTS_FEC + PRE) : (pp < FLIT_SLOTS + PRE);
      rg0 = i_can_write ? (pois_r[0] ? lt_fs : lt_fsp) : (!pois_r[0] && (pp < PRE));
      rg1 = i_can_write ? (pois_r[1] ? lt_fs : lt_fsp) : (!pois_r[1] && (pp < PRE));
      in0 = rg0 && (pp >= f_r) && (pp < s0);
      in1 = rg1 && !hold1 && (pp >= s0) && (pp < s1);
      j0 = pp - f_r + pos_t'(off_r[0]);
      j1 = pp - s0 + pos_t'(off_r[1]);
      l_wen[p] = in0 || in1;
      l_src1[p] = in1;
      l_srcj[p] = in1 ? j1[2:0] : j0[2:0];
      l_code[p].vc = in1 ? vc_r[1] : vc_r[0];
      l_code[p].eom = in1 ? (j1 == pos_t'(slots_r[1]) - pos_t'(1))
                          : (j0 == pos_t'(slots_r[0]) - pos_t'(1));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Physical position k holds logical position k in normal mode. In FEC mode the positions
  // from 15 on hold logical k-1 and position 14 none, so the prefix stays at physical 15.. in
  // both modes and the buffer's slot 14 is never written. The mode selects after the compares:
  // one 2:1 multiplexer per output of positions 15.., an AND on the write enable of 14.
  // ---------------------------------------------------------------------------------------
  for (genvar k = 0; k < NPOS; k++) begin : g_map
    if (k < HOLE) begin : g_same
      assign o_wen[k]  = l_wen[k];
      assign o_src1[k] = l_src1[k];
      assign o_srcj[k] = l_srcj[k];
      assign o_code[k] = l_code[k];
    end else if (k == HOLE) begin : g_hole
      assign o_wen[k]  = l_wen[k] && !i_fec_mode;
      assign o_src1[k] = l_src1[k];
      assign o_srcj[k] = l_srcj[k];
      assign o_code[k] = l_code[k];
    end else begin : g_shift
      assign o_wen[k]  = i_fec_mode ? l_wen[k-1] : l_wen[k];
      assign o_src1[k] = i_fec_mode ? l_src1[k-1] : l_src1[k];
      assign o_srcj[k] = i_fec_mode ? l_srcj[k-1] : l_srcj[k];
      assign o_code[k] = i_fec_mode ? l_code[k-1] : l_code[k];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pair and fill registers
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_next
    v_nxt   = v_r;
    rem_nxt = rem_r;
    off_nxt = off_r;
    if (done) begin
      v_nxt = i_nx_valid;
      for (int m = 0; m < NMSG; m++) begin
        rem_nxt[m] = i_nx_valid[m] ? i_nx_slots[m] : '0;
        off_nxt[m] = '0;
      end
    end else begin
      rem_nxt[0] = rem_r[0] - mslots_t'(n0);
      rem_nxt[1] = rem_r[1] - mslots_t'(n1);
      off_nxt[0] = off_r[0] + mslots_t'(n0);
      off_nxt[1] = off_r[1] + mslots_t'(n1);
    end
    // After a close the fill is the number of slots that ran into the next flit's prefix.
    if (close_full) begin
      f_nxt = fnew - flit_slots;
    end else if (o_close) begin
      f_nxt = '0;
    end else begin
      f_nxt = fnew;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_r   <= '0;
      rem_r <= '0;
      off_r <= '0;
      f_r   <= '0;
    end else begin
      v_r   <= v_nxt;
      rem_r <= rem_nxt;
      off_r <= off_nxt;
      f_r   <= f_nxt;
    end
  end

  // Descriptor fields of the pair: loaded with the pair, no reset needed.
  always_ff @(posedge i_clk) begin
    if (done) begin
      vc_r    <= i_nx_vc;
      slots_r <= i_nx_slots;
      pois_r  <= i_nx_poison;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_r < flit_slots)
  else $error("gys_flit_pack_place: fill out of range");

  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fnew <= flit_slots + PRE)
  else $error("gys_flit_pack_place: more slots placed than the flit and prefix have");

  // FEC mode: slot 14 is never written.
  a_fec_hole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fec_mode |-> !o_wen[HOLE])
  else $error("gys_flit_pack_place: slot 14 written in FEC mode");

  // The mode changes only while nothing is placed or pending.
  a_fec_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      i_fec_mode
  ) |-> (v_r == '0) && (f_r == '0))
  else $error("gys_flit_pack_place: FEC mode changed while a pair or a flit was open");

  a_no_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_can_write |-> ((o_wen >> PRE_SLOTS) == '0) && !o_close)
  else $error("gys_flit_pack_place: write beyond the prefix while the buffer is busy");

  a_rem_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((rem_r[0] == '0) || v_r[0]) && ((rem_r[1] == '0) || v_r[1]))
  else $error("gys_flit_pack_place: slots pending for an empty message");

  a_rem_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!v_r[0] || (rem_r[0] + off_r[0] == slots_r[0])) &&
      (!v_r[1] || (rem_r[1] + off_r[1] == slots_r[1])))
  else $error("gys_flit_pack_place: placed and pending slots do not add up");

  // A poisoned message ends its flit: its EOM goes into the last slot written.
  a_pois_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_pois |-> o_close && (!pend0 || (n1 == '0)))
  else $error("gys_flit_pack_place: poisoned message not at the end of its flit");

  // Writes are contiguous from the fill (in FEC mode around the left-out position 14).
  logic [NPOS-1:0] wen_lin;
  logic [NPOS-1:0] wen_exp;
  assign wen_lin = ((NPOS'(1) << fnew) - NPOS'(1)) & ~((NPOS'(1) << f_r) - NPOS'(1));
  assign wen_exp = i_fec_mode ? {wen_lin[NPOS-2:HOLE], 1'b0, wen_lin[HOLE-1:0]} : wen_lin;

  a_contig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wen == wen_exp)
  else $error("gys_flit_pack_place: slot writes not contiguous");

  // The per-position writes from the register sums are the placement of n0 and n1: message
  // 0 at f..f+n0-1, message 1 at f+n0..fnew-1 (logical positions).
  logic [NPOS-1:0] lwen_exp;
  logic [NPOS-1:0] lsrc1_exp;
  assign lwen_exp  = ((NPOS'(1) << fnew) - NPOS'(1)) & ~((NPOS'(1) << f_r) - NPOS'(1));
  assign lsrc1_exp = ((NPOS'(1) << fnew) - NPOS'(1)) & ~((NPOS'(1) << (f_r + n0)) - NPOS'(1));

  a_place_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (l_wen == lwen_exp) && (l_src1 == lsrc1_exp) && (hold1 == blk1))
  else $error("gys_flit_pack_place: per-position writes disagree with the placed counts");

  // Only a full flit runs into the next one's prefix.
  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fnew > flit_slots) |-> close_full && !close_pois)
  else $error("gys_flit_pack_place: prefix written without the flit closing full");

  a_close_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close |-> (fnew != '0))
  else $error("gys_flit_pack_place: empty flit closed");
`endif

endmodule
