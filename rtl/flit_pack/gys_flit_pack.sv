// gys_flit_pack: packs messages (two per cycle) into data-flit bodies, double-buffered, and
// sends them as rows.
//
// Function:   stage 2 (gys_flit_pack_place) places a message pair's slots into the building
//             flit buffer, a message continuing into the next flit when it does not fit; a
//             pair taken while stage 2 loads goes straight to stage 2, otherwise it waits in
//             stage 1, the skid register behind the registered ready. Stage 3 is the flit
//             buffer (slots, slot codes, TYPE, POISON). Two buffers alternate, one built while
//             the other is sent; while both are busy the first PRE_SLOTS slots of the next
//             flit collect in a prefix register. A closed flit leaves as ROWS_PER_FLIT rows
//             with slots at or above TYPE and their codes zero, and SEQ, ACK, CREDIT and the
//             CRC field zero. A flit closes when full, right after a poisoned message, or when
//             no message was taken for flush_timeout cycles and nothing is pending. FEC mode
//             (i_fec_mode, static while the packer holds anything): full at 14 slots, slot 14
//             and its code always zero.
// Latency:    pair taken in cycle t while stage 2 loads: placed and (flush_timeout 0) closed
//             in t+1, first row offered in t+2; one cycle more per cycle it waits in stage 1.
// Handshakes: o_msg_ready is a register: high when stage 1 is empty, so that a pair taken in
//             any cycle has a place; low in reset and the cycle after. Rows: o_row_valid
//             holds, with the row, until i_row_ready; rows in order, flits in closing order.
module gys_flit_pack #(
    parameter int unsigned ROW_W   = 512,
    parameter int unsigned NUM_VCS = 8
) (
    // Clock and reset (link reset)
    input logic i_clk,
    input logic i_rst_n,
    // Tuning values
    input gys_pkg::pack_cfg_t i_cfg,
    // Link mode: FEC on (level, from a synchronizer; changes only while the packer is empty)
    input logic i_fec_mode,
    // Messages from gys_tx_qos
    input logic [1:0] i_msg_valid,
    output logic o_msg_ready,
    input gys_pkg::vc_t [1:0] i_msg_vc,
    input logic [1:0][gys_pkg::MSG_SLOTS_W-1:0] i_msg_slots,
    input logic [1:0] i_msg_poison,
    input logic [1:0][gys_pkg::MSG_MAX_SLOTS*gys_pkg::SLOT_W-1:0] i_msg_data,
    // Flit-body rows to the core-to-lane FIFO
    output logic o_row_valid,
    input logic i_row_ready,
    output logic [ROW_W-1:0] o_row_data,
    output logic o_row_last,
    // Events
    output logic o_evt_flit,
    output logic o_evt_flit_timeout
);

  import gys_pkg::*;

  localparam int unsigned NMSG = 2;
  localparam int unsigned NBUF = 2;
  localparam int unsigned ROWS = FLIT_W / ROW_W;
  localparam int unsigned ROW_IDX_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  // Prefix: the first slots of the next flit, built while both buffers are busy, so a
  // message straddling a flit boundary costs no cycle when the sent buffer frees.
  localparam int unsigned PRE_SLOTS = 8;
  localparam int unsigned NPOS = SLOTS_PER_FLIT + PRE_SLOTS;

  typedef logic [MSG_SLOTS_W-1:0] mslots_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [15:0] idle_t;
  typedef logic [SLOT_W-1:0] slot_t;

  localparam row_idx_t ROW_LAST = row_idx_t'(ROWS - 1);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((ROW_W == 128) || (ROW_W == 256) || (ROW_W == 512))) begin : g_bad_param
    $error("gys_flit_pack: ROW_W must be 128, 256 or 512");
  end
  if (!(gys_cfg_pkg::is_pow2(NUM_VCS) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS))) begin : g_bad_vcs
    $error("gys_flit_pack: NUM_VCS must be a power of two from 1 to 8");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  // FEC mode, registered at the input: the placement arithmetic sees a local flop
  logic fec_r;
  // Stage 1 (skid register) and the pair offered to stage 2
  logic ready_r;  // stage 1 empty, out of reset for a cycle
  logic ready_nxt;
  logic [NMSG-1:0] s1_v_r;
  logic [NMSG-1:0] s1_v_nxt;
  vc_t [NMSG-1:0] s1_vc_r;
  mslots_t [NMSG-1:0] s1_slots_r;
  logic [NMSG-1:0] s1_pois_r;
  logic [NMSG-1:0][MSG_MAX_SLOTS-1:0][SLOT_W-1:0] s1_data_r;
  logic take;  // a pair is taken at the message port
  logic [NMSG-1:0] nx_v;  // next pair for stage 2: stage 1's, else the one taken now
  vc_t [NMSG-1:0] nx_vc;
  mslots_t [NMSG-1:0] nx_slots;
  logic [NMSG-1:0] nx_pois;
  logic [NMSG-1:0][MSG_MAX_SLOTS-1:0][SLOT_W-1:0] nx_data;
  // Stage 2
  logic [NMSG-1:0][MSG_MAX_SLOTS-1:0][SLOT_W-1:0] s2_data_r;
  logic load;  // stage 2 takes the next pair (nx_*)
  logic can_write;
  logic flush_ok;
  logic [NPOS-1:0] wen;  // positions 0..14 building flit, then the next flit's prefix
  logic [NPOS-1:0] src1;
  logic [NPOS-1:0][2:0] srcj;
  slot_code_t [NPOS-1:0] wcode;
  slot_t [NPOS-1:0] wdata;
  logic close;
  logic [5:0] fill;  // slots of the building flit before this cycle's writes
  slot_t [PRE_SLOTS-1:0] pre_r;  // prefix slots (datapath)
  slot_code_t [PRE_SLOTS-1:0] pre_code_r;
  logic pre_v_r;  // the building flit's slots are in the prefix
  logic pre_v_nxt;
  logic [PRE_SLOTS-1:0] copy;  // prefix slot copied into the building buffer
  logic close_pois;
  logic close_to;
  ftype_t close_type;
  idle_t idle_r;  // cycles since a message was taken
  idle_t idle_nxt;
  // Stage 3: flit buffers
  slot_t [NBUF-1:0][SLOTS_PER_FLIT-1:0] buf_r;
  slot_code_t [NBUF-1:0][SLOTS_PER_FLIT-1:0] code_r;
  ftype_t [NBUF-1:0] type_r;
  logic [NBUF-1:0] pois_r;
  logic [NBUF-1:0] closed_r;  // buffer holds a closed, unsent flit
  logic [NBUF-1:0] closed_nxt;
  logic wr_b_r;  // buffer being built
  logic wr_b_nxt;
  logic rd_b_r;  // buffer being sent
  logic rd_b_nxt;
  row_idx_t row_r;
  row_idx_t row_nxt;
  logic row_take;
  logic flit_done;  // last row taken this cycle
  dhdr_t hdr;
  logic [FLIT_W-1:0] flit;
  logic evt_flit_r;
  logic evt_to_r;

  // ---------------------------------------------------------------------------------------
  // FEC mode. A static select of the flit size; the copy keeps the input port out of the
  // placement paths. The mode changes only while the lanes are down after a link reset, before
  // any credit lets a message in, so the one-cycle delay meets no message.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fec_r <= 1'b0;
    end else begin
      fec_r <= i_fec_mode;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: skid register. o_msg_ready is stage 1 empty, from a register, so the source's
  // hand-over, grant-stage and pick enables see no logic of this unit. A pair taken while
  // stage 2 loads (o_load: the current pair is done or there is none) goes straight to
  // stage 2, otherwise into stage 1; stage 2 loads stage 1's pair first. Stage 1 is the
  // margin of the registered ready: it is empty whenever the ready is high, so a pair taken
  // in any cycle has a place, and the cycle stage 2 takes a waiting pair the ready is still
  // low. The bypass keeps stage 2 loading one pair per cycle while the flow runs.
  // ---------------------------------------------------------------------------------------
  assign o_msg_ready = ready_r;
  assign take        = ready_r && i_msg_valid[0];

  always_comb begin : c_s1
    if (take) begin
      s1_v_nxt = load ? '0 : i_msg_valid;
    end else if (load) begin
      s1_v_nxt = '0;
    end else begin
      s1_v_nxt = s1_v_r;
    end
  end

  assign ready_nxt = !s1_v_nxt[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      s1_v_r  <= '0;
    end else begin
      ready_r <= ready_nxt;
      s1_v_r  <= s1_v_nxt;
    end
  end

  // Loaded at every take; the contents matter only when the pair waits (s1_v_r).
  always_ff @(posedge i_clk) begin
    if (take) begin
      s1_vc_r    <= i_msg_vc;
      s1_slots_r <= i_msg_slots;
      s1_pois_r  <= i_msg_poison;
      s1_data_r  <= i_msg_data;
    end
  end

  // The pair stage 2 loads next: stage 1's when one waits, else the port's when it is taken.
  always_comb begin : c_nx
    if (s1_v_r[0]) begin
      nx_v     = s1_v_r;
      nx_vc    = s1_vc_r;
      nx_slots = s1_slots_r;
      nx_pois  = s1_pois_r;
      nx_data  = s1_data_r;
    end else begin
      nx_v     = take ? i_msg_valid : '0;
      nx_vc    = i_msg_vc;
      nx_slots = i_msg_slots;
      nx_pois  = i_msg_poison;
      nx_data  = i_msg_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: placement
  // ---------------------------------------------------------------------------------------
  assign can_write = !closed_r[wr_b_r];
  assign flush_ok  = idle_r >= i_cfg.flush_timeout;

  always_comb begin : c_idle
    if (take) begin
      idle_nxt = '0;
    end else if (idle_r != '1) begin
      idle_nxt = idle_r + idle_t'(1);
    end else begin
      idle_nxt = idle_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
    end else begin
      idle_r <= idle_nxt;
    end
  end

  gys_flit_pack_place #(
      .PRE_SLOTS(PRE_SLOTS)
  ) u_place (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_nx_valid     (nx_v),
      .i_nx_vc        (nx_vc),
      .i_nx_slots     (nx_slots),
      .i_nx_poison    (nx_pois),
      .o_load         (load),
      .i_can_write    (can_write),
      .i_flush_ok     (flush_ok),
      .i_fec_mode     (fec_r),
      .o_fill         (fill),
      .o_wen          (wen),
      .o_src1         (src1),
      .o_srcj         (srcj),
      .o_code         (wcode),
      .o_close        (close),
      .o_close_poison (close_pois),
      .o_close_timeout(close_to),
      .o_type         (close_type)
  );

  always_ff @(posedge i_clk) begin
    if (load) begin
      s2_data_r <= nx_data;
    end
  end

  // Slot data for each flit slot: slot srcj of message src1 of the pair.
  always_comb begin : c_wdata
    for (int k = 0; k < NPOS; k++) begin
      wdata[k] = s2_data_r[src1[k]][srcj[k]];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: flit buffers (datapath, written with enables)
  // ---------------------------------------------------------------------------------------
  // Prefix: the first slots of the next flit, written when a full flit runs over or while
  // the building buffer is still being sent; copied into the buffer in the first cycle it is
  // writable, together with that cycle's new slots (at or above the fill, so the two never
  // meet). A copy reads the old prefix while a run-over writes the new one in that cycle.
  for (genvar k = 0; k < PRE_SLOTS; k++) begin : g_pre
    always_ff @(posedge i_clk) begin
      if (can_write ? wen[SLOTS_PER_FLIT+k] : wen[k]) begin
        pre_r[k]      <= can_write ? wdata[SLOTS_PER_FLIT+k] : wdata[k];
        pre_code_r[k] <= can_write ? wcode[SLOTS_PER_FLIT+k] : wcode[k];
      end
    end
  end

  always_comb begin : c_copy
    copy = '0;
    for (int k = 0; k < PRE_SLOTS; k++) begin
      copy[k] = can_write && pre_v_r && (6'(k) < fill);
    end
  end

  always_comb begin : c_pre_v
    if (can_write) begin
      pre_v_nxt = (wen[NPOS-1:SLOTS_PER_FLIT] != '0);
    end else begin
      pre_v_nxt = pre_v_r || (wen != '0);
    end
  end

  for (genvar b = 0; b < NBUF; b++) begin : g_buf
    for (genvar k = 0; k < SLOTS_PER_FLIT; k++) begin : g_slot
      if (k < PRE_SLOTS) begin : g_pre_in
        always_ff @(posedge i_clk) begin
          if (can_write && (wen[k] || copy[k]) && (wr_b_r == 1'(b))) begin
            buf_r[b][k]  <= copy[k] ? pre_r[k] : wdata[k];
            code_r[b][k] <= copy[k] ? pre_code_r[k] : wcode[k];
          end
        end
      end else begin : g_new_in
        always_ff @(posedge i_clk) begin
          if (can_write && wen[k] && (wr_b_r == 1'(b))) begin
            buf_r[b][k]  <= wdata[k];
            code_r[b][k] <= wcode[k];
          end
        end
      end
    end
    always_ff @(posedge i_clk) begin
      if (close && (wr_b_r == 1'(b))) begin
        type_r[b] <= close_type;
        pois_r[b] <= close_pois;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Buffer states. The building buffer closes and the other one becomes the building buffer;
  // the sent buffer frees after its last row. Close and free never hit one buffer in one
  // cycle: the building buffer is writable (not closed) whenever it closes.
  // ---------------------------------------------------------------------------------------
  assign row_take  = o_row_valid && i_row_ready;
  assign flit_done = row_take && (row_r == ROW_LAST);

  always_comb begin : c_bufstate
    closed_nxt = closed_r;
    wr_b_nxt   = wr_b_r;
    rd_b_nxt   = rd_b_r;
    row_nxt    = row_r;
    if (close) begin
      closed_nxt[wr_b_r] = 1'b1;
      wr_b_nxt           = !wr_b_r;
    end
    if (row_take) begin
      row_nxt = row_r + row_idx_t'(1);
      if (flit_done) begin
        closed_nxt[rd_b_r] = 1'b0;
        rd_b_nxt           = !rd_b_r;
        row_nxt            = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r   <= '0;
      pre_v_r    <= 1'b0;
      wr_b_r     <= 1'b0;
      rd_b_r     <= 1'b0;
      row_r      <= '0;
      evt_flit_r <= 1'b0;
      evt_to_r   <= 1'b0;
    end else begin
      closed_r   <= closed_nxt;
      pre_v_r    <= pre_v_nxt;
      wr_b_r     <= wr_b_nxt;
      rd_b_r     <= rd_b_nxt;
      row_r      <= row_nxt;
      evt_flit_r <= close;
      evt_to_r   <= close_to;
    end
  end

  assign o_evt_flit         = evt_flit_r;
  assign o_evt_flit_timeout = evt_to_r;

  // ---------------------------------------------------------------------------------------
  // Row output: the flit image of the buffer being sent, slots at or above TYPE zero.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_hdr
    hdr        = '0;
    hdr.ftype  = type_r[rd_b_r];
    hdr.poison = pois_r[rd_b_r];
    for (int k = 0; k < SLOTS_PER_FLIT; k++) begin
      if (ftype_t'(k) < type_r[rd_b_r]) hdr.slot_code[k] = code_r[rd_b_r][k];
    end
  end

  always_comb begin : c_flit
    flit            = '0;
    flit[HDR_W-1:0] = hdr;
    for (int k = 0; k < SLOTS_PER_FLIT; k++) begin
      if (ftype_t'(k) < type_r[rd_b_r]) flit[slot_lsb(k)+:SLOT_W] = buf_r[rd_b_r][k];
    end
  end

  assign o_row_valid = closed_r[rd_b_r];
  assign o_row_data  = flit[ROW_W*row_r+:ROW_W];
  assign o_row_last  = row_r == ROW_LAST;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Message port: port 1 only with port 0, legal slot counts, VCs in range.
  a_msg_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_valid[1] |-> i_msg_valid[0])
  else $error("gys_flit_pack: message port 1 valid without port 0");

  for (genvar m = 0; m < NMSG; m++) begin : g_chk_msg
    a_msg_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_msg_valid[m] |-> (i_msg_slots[m] >= mslots_t'(MSG_MIN_SLOTS)) &&
        (i_msg_slots[m] <= mslots_t'(MSG_MAX_SLOTS)) && (32'(i_msg_vc[m]) < NUM_VCS))
    else $error("gys_flit_pack: message %0d with a bad slot count or VC", m);
  end

  a_msg_vc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_msg_valid[1] |-> (i_msg_vc[0] != i_msg_vc[1]))
  else $error("gys_flit_pack: both message ports carry one VC");

  // The message source holds an offered pair until it is taken (checked once the packer
  // has left reset and is taking messages).
  a_msg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_msg_valid[0] && !o_msg_ready |=> (i_msg_valid == $past(
      i_msg_valid
  )) && $stable(
      i_msg_vc
  ) && $stable(
      i_msg_slots
  ) && $stable(
      i_msg_poison
  ))
  else $error("gys_flit_pack: message withdrawn or changed before it was taken");

  // A timeout close only after flush_timeout cycles without a message, and only with stage 1
  // empty and no pair taken in the cycle.
  a_flush_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_to |-> (idle_r >= i_cfg.flush_timeout) && (s1_v_r == '0) && !take)
  else $error("gys_flit_pack: flit closed by the timeout too early");

  // The registered ready is the room of stage 1: high only while stage 1 is empty, so a pair
  // taken is never lost, and high again the cycle after stage 1 empties.
  a_s1_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_msg_ready |-> (s1_v_r == '0))
  else $error("gys_flit_pack: message ready with stage 1 full");

  a_ready_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (s1_v_r == '0) |-> o_msg_ready)
  else $error("gys_flit_pack: message ready low with stage 1 empty");

  // A pair waits in stage 1 only behind a pair that stage 2 is still placing.
  a_s1_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !load |=> s1_v_r[0] && !o_msg_ready)
  else $error("gys_flit_pack: a taken pair neither placed nor held in stage 1");

  a_s1_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_v_r[1] |-> s1_v_r[0])
  else $error("gys_flit_pack: stage 1 holds message 1 without message 0");

  // Row port holds its row until it is taken.
  a_row_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid && !i_row_ready |=> o_row_valid && $stable(
      o_row_data
  ) && $stable(
      o_row_last
  ))
  else $error("gys_flit_pack: row changed before it was taken");

  // Close and free never on the same buffer.
  a_close_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(close && flit_done && (wr_b_r == rd_b_r)))
  else $error("gys_flit_pack: one buffer closed and freed in one cycle");

  // A closed flit is never written or closed again; prefix writes stay in the prefix.
  a_closed_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close |-> !closed_r[wr_b_r])
  else $error("gys_flit_pack: close of a flit already closed");

  a_pre_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !can_write |-> ((wen >> PRE_SLOTS) == '0))
  else $error("gys_flit_pack: write beyond the prefix while the buffer is busy");

  // The prefix holds exactly the building flit's slots while it is in use.
  a_pre_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!pre_v_r || ((fill != '0) && (fill <= 6'(PRE_SLOTS)))) &&
      (pre_v_r || can_write || (fill == '0)))
  else $error("gys_flit_pack: prefix state and fill disagree");

  // Buffers alternate: the building buffer follows the sent one.
  a_buf_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (closed_r == 2'b11) |-> (wr_b_r == rd_b_r))
  else $error("gys_flit_pack: buffer order lost");

  a_buf_order2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (closed_r != '0) |-> closed_r[rd_b_r])
  else $error("gys_flit_pack: a closed flit is not the next to send");

  // A closed flit has a legal TYPE; POISON only with EOM in its last slot.
  a_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid |-> (hdr.ftype != FTYPE_CTRL))
  else $error("gys_flit_pack: closed flit with a bad TYPE");

  a_poison_eom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid && hdr.poison |-> code_r[rd_b_r][hdr.ftype-ftype_t'(1)].eom)
  else $error("gys_flit_pack: POISON without EOM in the last slot");

  // FEC mode: at most 14 slots, so slot 14 and its code are zero; the mode changes only
  // while no pair is held and no flit is open.
  a_fec_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid && fec_r |-> (hdr.ftype <= ftype_t'(SLOTS_PER_FLIT_FEC)))
  else $error("gys_flit_pack: flit of more than 14 slots in FEC mode");

  a_fec_static :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      fec_r
  ) |-> (s1_v_r == '0) && !pre_v_r && (fill == '0))
  else $error("gys_flit_pack: FEC mode changed while the packer held a message");

  a_reset_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(i_rst_n) |-> !o_msg_ready)
  else $error("gys_flit_pack: ready right after reset");
`endif

endmodule
