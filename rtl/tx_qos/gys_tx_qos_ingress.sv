// gys_tx_qos_ingress: one VC's AXI4-Stream slave, framing check and whole-message queue.
//
// Function:   checks each message against the framing rules (TKEEP all ones on every beat but
//             the last, the last beat a contiguous run of whole 16-byte groups from byte 0,
//             1 to 5 slots in all); assembles a good message into one queue entry (up to five
//             slots, zero above the message, its slot count and its poison bit, the TUSER of
//             the TLAST beat) and pushes it into a queue of QDEPTH whole messages. A bad
//             message is dropped whole: nothing of it is queued, one o_evt_frame_err pulse is
//             given and the sticky flag is set at its TLAST beat. Poison injection: a pulse
//             on i_inj_poison arms a one-shot; the next good message queued is queued poisoned
//             and o_evt_inj_poison pulses (a pulse while armed, or with that push, merges).
// Latency:    a message is pushed in the cycle its TLAST beat is taken and is at the queue
//             head (o_q_valid) the next cycle; o_push reports it to the arbiter that cycle.
// Handshakes: o_s_tready is the queue's write ready: it falls only when QDEPTH messages are
//             queued and not yet committed. The read port is first-word fall-through: the
//             owner reads a message with i_q_ready, commits the oldest read one with
//             i_q_commit (its entry is free the next cycle) and with i_q_rewind returns every
//             message read and not committed to the head, in order.
module gys_tx_qos_ingress #(
    parameter int unsigned ROW_W  = 512,
    parameter int unsigned QDEPTH = 4
) (
    // Clock and reset
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Fabric ingress: AXI4-Stream slave
    input  logic                                              i_s_tvalid,
    output logic                                              o_s_tready,
    input  logic [                                 ROW_W-1:0] i_s_tdata,
    input  logic [                               ROW_W/8-1:0] i_s_tkeep,
    input  logic                                              i_s_tlast,
    input  logic                                              i_s_tuser,
    // Queue read port (first-word fall-through)
    output logic                                              o_q_valid,
    input  logic                                              i_q_ready,
    input  logic                                              i_q_commit,
    input  logic                                              i_q_rewind,
    output logic [gys_pkg::MSG_MAX_SLOTS*gys_pkg::SLOT_W-1:0] o_q_data,
    output logic [                  gys_pkg::MSG_SLOTS_W-1:0] o_q_slots,
    output logic                                              o_q_poison,
    // Push report to the arbiter
    output logic                                              o_push,
    output logic [                  gys_pkg::MSG_SLOTS_W-1:0] o_push_slots,
    // Error injection
    input  logic                                              i_inj_poison,
    output logic                                              o_evt_inj_poison,
    // Status and events
    input  logic                                              i_frame_err_clr,
    output logic                                              o_frame_err_sticky,
    output logic                                              o_evt_frame_err
);

  import gys_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------------------
  localparam int unsigned GRP_BYTES = SLOT_BYTES;  // one TKEEP group is one slot
  localparam int unsigned BEAT_SLOTS = ROW_W / SLOT_W;
  localparam int unsigned MAX_BEATS = (MSG_MAX_SLOTS + BEAT_SLOTS - 1) / BEAT_SLOTS;
  localparam int unsigned STORE_SLOTS = MSG_MAX_SLOTS - 1;  // slots held before the last beat
  localparam int unsigned BIDX_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned CNT_W = $clog2(MSG_MAX_SLOTS * BEAT_SLOTS + 1) + 1;
  localparam int unsigned MSG_W = MSG_MAX_SLOTS * SLOT_W;

  typedef logic [BIDX_W-1:0] bidx_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [MSG_SLOTS_W-1:0] mslots_t;

  localparam cnt_t CNT_MAX = cnt_t'(MSG_MAX_SLOTS);
  localparam cnt_t CNT_BEAT = cnt_t'(BEAT_SLOTS);

  // Queue entry layout.
  typedef struct packed {
    logic             poison;
    mslots_t          slots;
    logic [MSG_W-1:0] data;
  } qent_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((ROW_W == 128) || (ROW_W == 256) || (ROW_W == 512))) begin : g_bad_param
    $error("gys_tx_qos_ingress: ROW_W must be 128, 256 or 512");
  end
  if (!((QDEPTH >= 2) && (QDEPTH <= 8))) begin : g_bad_qdepth
    $error("gys_tx_qos_ingress: QDEPTH must lie in 2..8");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  bidx_t bidx_r;  // beat index inside the current message
  bidx_t bidx_nxt;
  logic bad_r;  // the current message already failed a check
  logic bad_nxt;
  logic sticky_r;
  logic sticky_nxt;
  logic evt_r;
  logic evt_nxt;
  logic [STORE_SLOTS-1:0][SLOT_W-1:0] hold_r;  // slots of the earlier beats (datapath)

  logic beat;  // a beat is taken
  logic [BEAT_SLOTS-1:0] grp_all;  // TKEEP group fully kept
  logic [BEAT_SLOTS-1:0] grp_none;  // TKEEP group fully dropped
  logic keep_mixed;  // a group partly kept
  logic keep_gap;  // a kept group above a dropped one
  cnt_t kept;  // kept groups on this beat
  cnt_t total;  // slots of the message up to and including this beat
  logic beat_err;  // this beat breaks a framing rule
  logic msg_err;  // the message is bad
  localparam int unsigned QPTR_W = $clog2(QDEPTH);
  localparam int unsigned QCNT_W = $clog2(QDEPTH + 1);
  typedef logic [QPTR_W-1:0] qptr_t;
  typedef logic [QCNT_W-1:0] qcnt_t;
  localparam qptr_t QPTR_LAST = qptr_t'(QDEPTH - 1);

  logic q_wr_valid;
  logic q_wr_ready;
  logic q_push;
  logic q_pop;
  qent_t q_wr;
  qent_t q_rd;
  qent_t q_mem_r[QDEPTH];  // flop storage (datapath)
  qptr_t q_wp_r;  // next entry written
  qptr_t q_wp_nxt;
  qptr_t q_rp_r;  // next entry read
  qptr_t q_rp_nxt;
  qptr_t q_cp_r;  // oldest entry not committed
  qptr_t q_cp_nxt;
  qcnt_t q_level;  // entries not committed
  qcnt_t q_level_nxt;
  qcnt_t q_rdy_r;  // entries written and not read
  qcnt_t q_rdy_nxt;
  logic [MSG_MAX_SLOTS-1:0][SLOT_W-1:0] msg_slots;
  logic inj_armed_r;
  logic inj_armed_nxt;
  logic inj_evt_r;
  logic inj_done;

  // ---------------------------------------------------------------------------------------
  // Framing check of the offered beat
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_keep
    for (int g = 0; g < BEAT_SLOTS; g++) begin
      grp_all[g]  = &i_s_tkeep[GRP_BYTES*g+:GRP_BYTES];
      grp_none[g] = ~|i_s_tkeep[GRP_BYTES*g+:GRP_BYTES];
    end
    keep_mixed = ~&(grp_all | grp_none);
    keep_gap   = 1'b0;
    for (int g = 1; g < BEAT_SLOTS; g++) begin
      keep_gap |= grp_all[g] && !grp_all[g-1];
    end
    kept = '0;
    for (int g = 0; g < BEAT_SLOTS; g++) begin
      kept += cnt_t'(grp_all[g]);
    end
  end

  always_comb begin : c_check
    if (i_s_tlast) begin
      total    = cnt_t'(bidx_r) * CNT_BEAT + kept;
      beat_err = keep_mixed || keep_gap || !grp_all[0] || (total > CNT_MAX);
    end else begin
      total    = cnt_t'(bidx_r) * CNT_BEAT + CNT_BEAT;
      beat_err = !(&grp_all) || (total > CNT_MAX);
    end
    msg_err = bad_r || beat_err;
  end

  // ---------------------------------------------------------------------------------------
  // Message state: beat index, drop flag, error event and sticky flag
  // ---------------------------------------------------------------------------------------
  assign beat = i_s_tvalid && o_s_tready;

  always_comb begin : c_state
    bidx_nxt = bidx_r;
    bad_nxt  = bad_r;
    if (beat) begin
      if (i_s_tlast) begin
        bidx_nxt = '0;
        bad_nxt  = 1'b0;
      end else begin
        bad_nxt = msg_err;
        // The index stops once the message is bad; the rest of it is dropped.
        if (!msg_err) bidx_nxt = bidx_r + bidx_t'(1);
      end
    end
  end

  always_comb begin : c_err
    evt_nxt    = beat && i_s_tlast && msg_err;
    // A set in the clear cycle wins, so no error is lost.
    sticky_nxt = evt_nxt || (sticky_r && !i_frame_err_clr);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bidx_r   <= '0;
      bad_r    <= 1'b0;
      sticky_r <= 1'b0;
      evt_r    <= 1'b0;
    end else begin
      bidx_r   <= bidx_nxt;
      bad_r    <= bad_nxt;
      sticky_r <= sticky_nxt;
      evt_r    <= evt_nxt;
    end
  end

  assign o_frame_err_sticky = sticky_r;
  assign o_evt_frame_err    = evt_r;

  // ---------------------------------------------------------------------------------------
  // Assembly: the slots of the earlier beats are held; the TLAST beat completes the entry
  // in the cycle it is taken.
  // ---------------------------------------------------------------------------------------
  for (genvar k = 0; k < STORE_SLOTS; k++) begin : g_hold
    localparam int unsigned KB = k / BEAT_SLOTS;  // beat that carries slot k
    localparam int unsigned KG = k % BEAT_SLOTS;  // group of slot k in that beat
    always_ff @(posedge i_clk) begin
      if (beat && !i_s_tlast && (bidx_r == bidx_t'(KB))) begin
        hold_r[k] <= i_s_tdata[SLOT_W*KG+:SLOT_W];
      end
    end
  end

  for (genvar k = 0; k < MSG_MAX_SLOTS; k++) begin : g_msg
    localparam int unsigned KB = k / BEAT_SLOTS;
    localparam int unsigned KG = k % BEAT_SLOTS;
    if (k < STORE_SLOTS) begin : g_held
      always_comb begin
        if (bidx_r > bidx_t'(KB)) begin
          msg_slots[k] = hold_r[k];
        end else if ((bidx_r == bidx_t'(KB)) && grp_all[KG]) begin
          msg_slots[k] = i_s_tdata[SLOT_W*KG+:SLOT_W];
        end else begin
          msg_slots[k] = '0;
        end
      end
    end else begin : g_last
      // The last slot position is only ever carried by the TLAST beat itself.
      always_comb begin
        if ((bidx_r == bidx_t'(KB)) && grp_all[KG]) begin
          msg_slots[k] = i_s_tdata[SLOT_W*KG+:SLOT_W];
        end else begin
          msg_slots[k] = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Queue of whole messages. An entry stays held from its push until its commit (the
  // hand-over), so that a rewind (link reset with the credit gone) can return every message
  // read and not handed over to the head. Pointers wrap by compare.
  // ---------------------------------------------------------------------------------------
  assign q_wr_valid  = i_s_tvalid && i_s_tlast && !msg_err;
  assign q_wr.poison = i_s_tuser || inj_armed_r;
  assign q_wr.slots  = mslots_t'(total);
  assign q_wr.data   = msg_slots;
  assign o_s_tready  = q_wr_ready;

  function automatic qptr_t qptr_inc(qptr_t p);
    return (p == QPTR_LAST) ? '0 : p + qptr_t'(1);
  endfunction

  assign q_wr_ready = (q_level != qcnt_t'(QDEPTH));
  assign o_q_valid  = (q_rdy_r != '0);
  assign q_push     = q_wr_valid && q_wr_ready;
  assign q_pop      = o_q_valid && i_q_ready && !i_q_rewind;
  assign q_rd       = q_mem_r[q_rp_r];

  always_comb begin : c_queue
    q_wp_nxt    = q_push ? qptr_inc(q_wp_r) : q_wp_r;
    q_cp_nxt    = i_q_commit ? qptr_inc(q_cp_r) : q_cp_r;
    q_level_nxt = q_level + qcnt_t'(q_push) - qcnt_t'(i_q_commit);
    if (i_q_rewind) begin
      q_rp_nxt  = q_cp_nxt;
      q_rdy_nxt = q_level_nxt;
    end else begin
      q_rp_nxt  = q_pop ? qptr_inc(q_rp_r) : q_rp_r;
      q_rdy_nxt = q_rdy_r + qcnt_t'(q_push) - qcnt_t'(q_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_wp_r  <= '0;
      q_rp_r  <= '0;
      q_cp_r  <= '0;
      q_level <= '0;
      q_rdy_r <= '0;
    end else begin
      q_wp_r  <= q_wp_nxt;
      q_rp_r  <= q_rp_nxt;
      q_cp_r  <= q_cp_nxt;
      q_level <= q_level_nxt;
      q_rdy_r <= q_rdy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_push) begin
      q_mem_r[q_wp_r] <= q_wr;
    end
  end

  assign o_q_data     = q_rd.data;
  assign o_q_slots    = q_rd.slots;
  assign o_q_poison   = q_rd.poison;
  assign o_push       = q_push;
  assign o_push_slots = mslots_t'(total);

  // ---------------------------------------------------------------------------------------
  // Poison injection: done by the next good message queued
  // ---------------------------------------------------------------------------------------
  assign inj_done     = inj_armed_r && o_push;

  always_comb begin : c_inj
    inj_armed_nxt = (inj_armed_r || i_inj_poison) && !inj_done;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_armed_r <= 1'b0;
      inj_evt_r   <= 1'b0;
    end else begin
      inj_armed_r <= inj_armed_nxt;
      inj_evt_r   <= inj_done;
    end
  end

  assign o_evt_inj_poison = inj_evt_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The source's hold rule (AXI4-Stream) is checked at the block's pins (gys_c2c_port_chk),
  // where the reset input is seen: this block's reset is the synchronized one, which arrives
  // some cycles after the source may have dropped TVALID for the reset.
  // TREADY falls only when the queue is full.
  a_tready_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_s_tready |-> (q_level == ($clog2(
      QDEPTH + 1
  ))'(QDEPTH)))
  else $error("gys_tx_qos_ingress: TREADY low with room in the queue");

  // Only good messages of 1 to 5 slots are queued.
  a_push_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push |-> (o_push_slots >= mslots_t'(MSG_MIN_SLOTS)) &&
      (o_push_slots <= mslots_t'(MSG_MAX_SLOTS)))
  else $error("gys_tx_qos_ingress: queued message length out of range");

  // The queue is read only when it holds a message, a commit needs a message read and not
  // committed, and a rewind comes with neither a read nor a commit.
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_q_ready |-> o_q_valid)
  else $error("gys_tx_qos_ingress: pop from an empty queue");

  a_commit_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_q_commit |-> (q_level > q_rdy_r))
  else $error("gys_tx_qos_ingress: commit of a message not read");

  a_rewind_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_q_rewind |-> !i_q_ready && !i_q_commit)
  else $error("gys_tx_qos_ingress: rewind together with a read or a commit");

  // A queued entry has a legal length.
  a_head_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_q_valid |-> (o_q_slots >= mslots_t'(MSG_MIN_SLOTS)) &&
      (o_q_slots <= mslots_t'(MSG_MAX_SLOTS)))
  else $error("gys_tx_qos_ingress: queue head length out of range");

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (q_level <= qcnt_t'(QDEPTH)) && (q_rdy_r <= q_level))
  else $error("gys_tx_qos_ingress: queue level out of range");

  // The beat index stays within a message (checked where the range is not the full width).
  if (((1 << BIDX_W) - 1) != MAX_BEATS) begin : g_bidx_chk
    a_bidx_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bidx_r <= bidx_t'(MAX_BEATS))
    else $error("gys_tx_qos_ingress: beat index out of range");
  end

  // One error event per bad message, only at its TLAST beat.
  a_evt_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_nxt |-> beat && i_s_tlast && !o_push)
  else $error("gys_tx_qos_ingress: error event outside a TLAST beat");
`endif

endmodule
