// gys_tx_qos: transmit QoS: per-VC ingress queues of whole messages and a two-grant arbiter
// (priority, token-bucket reservation, 64-entry time-slot table, round-robin ties).
//
// Function:   per VC, gys_tx_qos_ingress checks framing and queues whole messages;
//             gys_tx_qos_vc keeps the VC's request, credit flag, credit in flight and bucket;
//             the time-slot table gives the VCs allowed in the current slot; gys_tx_qos_pick
//             grants up to two different VCs per cycle; the grant stage reads the granted queue
//             heads into the output stage, which offers them on message ports 0 and 1.
// Latency:    TLAST beat taken in cycle t: request registered t+1, grant t+2, output stage
//             loaded t+3, o_msg_valid from cycle t+4 (four cycles), when credit allows.
// Handshakes: both message ports are taken together by i_msg_ready. A held message is offered
//             only while its registered credit flag (computed the cycle before from the
//             registered i_credit_avail) covers it; the flag falls only at a link reset, and
//             then both stages are flushed the next cycle and their messages return to the
//             heads of their queues. o_credit_consume is given in the hand-over cycle. The
//             grant stage moves on only when the output stage is free or being handed over,
//             the arbiter grants only when it moves on.
module gys_tx_qos #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned ROW_W   = 512
) (
    // Clock, block reset and link reset (the link reset clears the credit flags only)
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_rst_n,
    // Fabric ingress: AXI4-Stream slave per VC
    input logic [NUM_VCS-1:0] i_s_tvalid,
    output logic [NUM_VCS-1:0] o_s_tready,
    input logic [NUM_VCS-1:0][ROW_W-1:0] i_s_tdata,
    input logic [NUM_VCS-1:0][ROW_W/8-1:0] i_s_tkeep,
    input logic [NUM_VCS-1:0] i_s_tlast,
    input logic [NUM_VCS-1:0] i_s_tuser,
    // Tuning values
    input gys_pkg::qos_cfg_t i_cfg,
    // Credit: available slots per VC (a register of the credit unit), consumption at each
    // hand-over
    input gys_pkg::credit_t [NUM_VCS-1:0] i_credit_avail,
    output logic [NUM_VCS-1:0] o_credit_consume,
    output logic [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0] o_credit_consume_slots,
    // Messages to gys_flit_pack: two ports, port 0 first in order
    output logic [1:0] o_msg_valid,
    input logic i_msg_ready,
    output gys_pkg::vc_t [1:0] o_msg_vc,
    output logic [1:0][gys_pkg::MSG_SLOTS_W-1:0] o_msg_slots,
    output logic [1:0] o_msg_poison,
    output logic [1:0][gys_pkg::MSG_MAX_SLOTS*gys_pkg::SLOT_W-1:0] o_msg_data,
    // Error injection: poison the next message of each VC pulsed
    input logic [NUM_VCS-1:0] i_inj_poison,
    output logic [NUM_VCS-1:0] o_evt_inj_poison,
    // Status and events
    input logic [NUM_VCS-1:0] i_frame_err_clr,
    output logic [NUM_VCS-1:0] o_frame_err_sticky,
    output logic [NUM_VCS-1:0] o_evt_msg,
    output logic [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0] o_evt_msg_slots,
    output logic [NUM_VCS-1:0] o_evt_credit_stall,
    output logic [NUM_VCS-1:0] o_evt_token_empty,
    output logic [NUM_VCS-1:0] o_evt_frame_err,
    // Time-slot table wrap: high in the cycle the index moves from entry 63 to entry 0
    output logic o_ts_wrap
);

  import gys_pkg::*;

  // Whole messages per VC queue. An entry is held from its push to its hand-over (five cycles
  // on an idle path), so five entries keep one message per cycle flowing from one VC.
  localparam int unsigned QDEPTH = 5;
  localparam int unsigned NPORTS = 2;
  localparam int unsigned MSG_W = MSG_MAX_SLOTS * SLOT_W;
  // A VC granted every cycle fills the row rate (15/16 of a row per cycle) with messages of
  // one row of slots or more: such messages are "big" for the pairing rule.
  localparam int unsigned BEAT_SLOTS = ROW_W / SLOT_W;
  localparam int unsigned TS_IDX_W = $clog2(TS_ENTRIES);
  // The congested state lasts CONG_HOLD cycles after the packer last held the output stage;
  // longer than the packer's stall spacing when a single VC fills it, so the state does not
  // toggle at each flit boundary.
  localparam int unsigned CONG_HOLD = 15;
  localparam int unsigned CONG_W = $clog2(CONG_HOLD + 1);
  localparam int unsigned PRIO_W = 4;  // a priority of qos_cfg_t
  localparam int unsigned INFL_W = 4;  // slots in flight per VC: two messages of five at most
  localparam int unsigned CHK_W = INFL_W + 1;  // in-flight sums of the assertions
  localparam int unsigned CRD_X_W = CREDIT_W + 1;  // credit sums of the assertions

  typedef logic [MSG_SLOTS_W-1:0] mslots_t;
  typedef logic [MSG_W-1:0] msg_t;
  typedef logic [TS_IDX_W-1:0] ts_idx_t;
  typedef logic [15:0] ts_cnt_t;
  typedef logic [CONG_W-1:0] cong_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(gys_cfg_pkg::is_pow2(
          NUM_VCS
      ) && (NUM_VCS >= 1) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS))) begin : g_bad_param
    $error("gys_tx_qos: NUM_VCS must be a power of two from 1 to 8");
  end
  if (!((ROW_W == 128) || (ROW_W == 256) || (ROW_W == 512))) begin : g_bad_row_w
    $error("gys_tx_qos: ROW_W must be 128, 256 or 512");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  // Queues
  logic    [NUM_VCS-1:0]              q_valid;
  logic    [NUM_VCS-1:0]              q_pop;
  logic    [NUM_VCS-1:0]              q_commit;
  msg_t    [NUM_VCS-1:0]              q_data;
  mslots_t [NUM_VCS-1:0]              q_slots;
  logic    [NUM_VCS-1:0]              q_poison;
  logic    [NUM_VCS-1:0]              push;
  mslots_t [NUM_VCS-1:0]              push_slots;
  // Per-VC state
  logic    [NUM_VCS-1:0]              req;
  logic    [NUM_VCS-1:0]              crd;
  logic    [NUM_VCS-1:0]              req_tok;
  logic    [NUM_VCS-1:0]              req_big;
  mslots_t [NUM_VCS-1:0]              head_slots;
  logic    [NUM_VCS-1:0][ INFL_W-1:0] inflight;
  logic    [NUM_VCS-1:0][ PRIO_W-1:0] prio;
  logic    [NUM_VCS-1:0]              grant;
  mslots_t [NUM_VCS-1:0]              rep_slots;
  // Time slots
  ts_idx_t                            ts_idx_r;
  ts_idx_t                            ts_idx_nxt;
  ts_cnt_t                            ts_cnt_r;
  ts_cnt_t                            ts_cnt_nxt;
  logic                               ts_adv;  // the slot changes at the next cycle
  logic                               ts_wrap_nxt;  // the next cycle wraps the table
  logic                               ts_wrap_r;
  logic    [NUM_VCS-1:0]              mask_cur;  // table entry of the current slot
  logic    [NUM_VCS-1:0]              mask_inc;  // table entry of the slot after it
  logic    [NUM_VCS-1:0]              allow_nxt;  // VCs allowed in the next cycle's slot
  // Arbiter
  logic                               pick_en;
  logic                               pair_any;  // second grant may go to a lower class
  cong_t                              cong_r;  // cycles left of the congested state
  cong_t                              cong_nxt;
  logic    [NUM_VCS-1:0]              gnt0;
  logic    [NUM_VCS-1:0]              gnt1;
  logic                               gvld0;
  logic                               gvld1;
  vc_t                                gidx0;
  vc_t                                gidx1;
  // Grant stage
  logic    [ NPORTS-1:0]              gs_v_r;
  logic    [ NPORTS-1:0]              gs_v_nxt;
  vc_t     [ NPORTS-1:0]              gs_vc_r;
  logic    [ NPORTS-1:0][NUM_VCS-1:0] gs_oh_r;
  mslots_t [ NPORTS-1:0]              gs_slots_r;
  logic                               gs_adv;  // grant stage takes new grants
  // Output stage
  logic    [ NPORTS-1:0]              os_v_r;
  logic    [ NPORTS-1:0]              os_v_nxt;
  vc_t     [ NPORTS-1:0]              os_vc_r;
  mslots_t [ NPORTS-1:0]              os_slots_r;
  logic    [ NPORTS-1:0]              os_poison_r;
  msg_t    [ NPORTS-1:0]              os_data_r;
  msg_t    [ NPORTS-1:0]              os_data;
  logic    [ NPORTS-1:0]              os_poison;
  logic    [ NPORTS-1:0]              os_crd_r;  // credit covers the output-stage message
  logic    [ NPORTS-1:0]              os_crd_nxt;
  logic    [ NPORTS-1:0]              gs_crd;  // credit covers the grant-stage message
  // Slots of a grant-stage message and of the older message of its VC in the output stage
  // (the two ports hold different VCs, so at most two messages: ten slots)
  logic    [ NPORTS-1:0][ INFL_W-1:0] gs_need;
  logic                               os_all_ok;
  logic                               os_adv;  // output stage loads from the grant stage
  logic                               hand;  // hand-over to the packer this cycle
  logic                               flush_r;  // empty both stages, messages back to queues
  logic                               flush_nxt;
  // Events
  logic    [NUM_VCS-1:0]              evt_msg_r;
  logic    [NUM_VCS-1:0]              evt_msg_nxt;
  mslots_t [NUM_VCS-1:0]              evt_slots_r;

  // ---------------------------------------------------------------------------------------
  // Per-VC ingress queue and arbitration state
  // ---------------------------------------------------------------------------------------
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    gys_tx_qos_ingress #(
        .ROW_W (ROW_W),
        .QDEPTH(QDEPTH)
    ) u_ingress (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_s_tvalid        (i_s_tvalid[v]),
        .o_s_tready        (o_s_tready[v]),
        .i_s_tdata         (i_s_tdata[v]),
        .i_s_tkeep         (i_s_tkeep[v]),
        .i_s_tlast         (i_s_tlast[v]),
        .i_s_tuser         (i_s_tuser[v]),
        .o_q_valid         (q_valid[v]),
        .i_q_ready         (q_pop[v]),
        .i_q_commit        (q_commit[v]),
        .i_q_rewind        (flush_r),
        .o_q_data          (q_data[v]),
        .o_q_slots         (q_slots[v]),
        .o_q_poison        (q_poison[v]),
        .o_push            (push[v]),
        .o_push_slots      (push_slots[v]),
        .i_inj_poison      (i_inj_poison[v]),
        .o_evt_inj_poison  (o_evt_inj_poison[v]),
        .i_frame_err_clr   (i_frame_err_clr[v]),
        .o_frame_err_sticky(o_frame_err_sticky[v]),
        .o_evt_frame_err   (o_evt_frame_err[v])
    );

    gys_tx_qos_vc #(
        .QDEPTH   (QDEPTH),
        .BIG_SLOTS(BEAT_SLOTS)
    ) u_vc (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_link_rst_n      (i_link_rst_n),
        .i_push            (push[v]),
        .i_push_slots      (push_slots[v]),
        .i_grant           (grant[v]),
        .i_rep_slots       (rep_slots[v]),
        .i_flush           (flush_r),
        .i_credit_avail    (i_credit_avail[v]),
        .i_tb_rate         (i_cfg.tb_rate[v]),
        .i_tb_depth        (i_cfg.tb_depth[v]),
        .i_allowed         (allow_nxt[v]),
        .o_req             (req[v]),
        .o_crd             (crd[v]),
        .o_req_tok         (req_tok[v]),
        .o_req_big         (req_big[v]),
        .o_head_slots      (head_slots[v]),
        .o_inflight        (inflight[v]),
        .o_evt_credit_stall(o_evt_credit_stall[v]),
        .o_evt_token_empty (o_evt_token_empty[v])
    );

    assign prio[v] = i_cfg.prio[v];
  end

  // ---------------------------------------------------------------------------------------
  // Time-slot table: the slot index advances every ts_period cycles while ts_en is set
  // (a period of 0 advances every cycle); index and count hold at zero while ts_en is clear.
  // The request registered in a cycle serves the pick of the next, so it is computed with the
  // mask of the next cycle's slot: the grants follow the table from the cycle a slot starts.
  // That mask is the current or the following table entry, both read from the index register
  // in parallel with the period compare that selects between them.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_ts
    ts_adv     = i_cfg.ts_en && ((ts_cnt_r + ts_cnt_t'(1)) >= i_cfg.ts_period);
    ts_idx_nxt = ts_idx_r;
    ts_cnt_nxt = ts_cnt_r;
    if (!i_cfg.ts_en) begin
      ts_idx_nxt = '0;
      ts_cnt_nxt = '0;
    end else if (ts_adv) begin
      ts_idx_nxt = ts_idx_r + ts_idx_t'(1);
      ts_cnt_nxt = '0;
    end else begin
      ts_cnt_nxt = ts_cnt_r + ts_cnt_t'(1);
    end
  end

  always_comb begin : c_allow
    mask_cur = i_cfg.ts_table[ts_idx_r][NUM_VCS-1:0];
    mask_inc = i_cfg.ts_table[ts_idx_r+ts_idx_t'(1)][NUM_VCS-1:0];
    if (!i_cfg.ts_en) begin
      allow_nxt = '1;
    end else if (ts_adv) begin
      allow_nxt = mask_inc;
    end else begin
      allow_nxt = mask_cur;
    end
  end

  // The wrap is predicted one cycle ahead from the next index and count, so that o_ts_wrap
  // leaves a register: it is high in the cycle whose ts_adv moves the index from the last
  // entry to entry 0 (a tuning change in the cycle before may move it by one wrap).
  always_comb begin : c_ts_wrap
    ts_wrap_nxt = i_cfg.ts_en && (ts_idx_nxt == '1) && ((ts_cnt_nxt + ts_cnt_t'(1)) >=
                                                         i_cfg.ts_period);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_idx_r  <= '0;
      ts_cnt_r  <= '0;
      ts_wrap_r <= 1'b0;
    end else begin
      ts_idx_r  <= ts_idx_nxt;
      ts_cnt_r  <= ts_cnt_nxt;
      ts_wrap_r <= ts_wrap_nxt;
    end
  end

  assign o_ts_wrap = ts_wrap_r;

  // ---------------------------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------------------------
  gys_tx_qos_pick #(
      .NUM_VCS(NUM_VCS)
  ) u_pick (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (pick_en),
      .i_pair_any(pair_any),
      .i_req     (req),
      .i_crd     (crd),
      .i_req_tok (req_tok),
      .i_req_big (req_big),
      .i_prio    (prio),
      .o_gnt0    (gnt0),
      .o_gnt1    (gnt1),
      .o_vld0    (gvld0),
      .o_vld1    (gvld1),
      .o_idx0    (gidx0),
      .o_idx1    (gidx1)
  );

  assign grant    = gnt0 | gnt1;
  assign pick_en  = gs_adv && !flush_r;
  assign pair_any = (cong_r == '0);

  // Congestion: the packer held the output stage within the last CONG_HOLD cycles. While it
  // did, the second grant of a cycle is kept to the class of the first, so the bandwidth the
  // packer gives goes by priority and reservation; when the best class alone cannot fill the
  // path the holds stop, the state ends and the second port serves lower classes again.
  always_comb begin : c_cong
    if (os_v_r[0] && !hand) begin
      cong_nxt = cong_t'(CONG_HOLD);
    end else if (cong_r != '0) begin
      cong_nxt = cong_r - cong_t'(1);
    end else begin
      cong_nxt = cong_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cong_r <= '0;
    end else begin
      cong_r <= cong_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage control. The output stage is offered only while the credit covers each of its
  // messages: they are the oldest grants of their VCs, so nothing else of those VCs is
  // unreported. The check is a registered flag per port, computed one cycle ahead for the
  // messages the stage holds in the next cycle:
  // - the stage holds (no hand-over, so no consumption): the flag stays;
  // - the stage loads the grant stage: the grant-stage message of VC v needs its slots plus
  //   those of a message of v handed over from the output stage in this cycle, since that
  //   consumption is in i_credit_avail only from the next cycle;
  // - a link reset: the credit unit's credit is zero in the next cycle, the flags clear.
  // A far-end rise in this cycle is left out (it only adds credit), so the flag is never high
  // without credit, and it is low with a message only after a link reset: a message is granted
  // only with credit for it and every older message of its VC in flight (gys_tx_qos_vc), and
  // the credit falls only by their consumption or to zero at a link reset. When the check
  // fails the next cycle flushes both stages: no hand-over, no grant, every message granted
  // and not handed over returns to the head of its queue and its VC requests again once its
  // credit covers it. So a VC left without credit (a reserve of zero and no share of the
  // pool) holds nothing but its own queue, and the credit count is never touched by a
  // returned message. i_msg_ready, the late input, only selects between the two cases.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_gs_crd
    for (int p = 0; p < NPORTS; p++) begin
      gs_need[p] = INFL_W'(gs_slots_r[p]);
      for (int q = 0; q < NPORTS; q++) begin
        if (os_v_r[q] && (os_vc_r[q] == gs_vc_r[p])) gs_need[p] += INFL_W'(os_slots_r[q]);
      end
      gs_crd[p] = i_credit_avail[gs_vc_r[p]] >= credit_t'(gs_need[p]);
    end
  end

  always_comb begin : c_os_crd
    if (!i_link_rst_n || flush_r) begin
      os_crd_nxt = '0;
    end else if (os_adv) begin
      os_crd_nxt = gs_crd;
    end else begin
      os_crd_nxt = os_crd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      os_crd_r <= '0;
    end else begin
      os_crd_r <= os_crd_nxt;
    end
  end

  assign os_all_ok = (!os_v_r[0] || os_crd_r[0]) && (!os_v_r[1] || os_crd_r[1]);
  assign flush_nxt = os_v_r[0] && !os_all_ok && !flush_r;
  assign hand = os_v_r[0] && os_all_ok && i_msg_ready && !flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= flush_nxt;
    end
  end

  assign os_adv = !os_v_r[0] || hand;
  assign gs_adv = !gs_v_r[0] || os_adv;

  // ---------------------------------------------------------------------------------------
  // Grant stage: VC, one-hot and slot count of each granted message
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_gs
    gs_v_nxt = gs_v_r;
    if (flush_r) gs_v_nxt = '0;
    else if (gs_adv) gs_v_nxt = {gvld1, gvld0};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gs_v_r <= '0;
    end else begin
      gs_v_r <= gs_v_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gs_adv) begin
      gs_vc_r[0]    <= gidx0;
      gs_vc_r[1]    <= gidx1;
      gs_oh_r[0]    <= gnt0;
      gs_oh_r[1]    <= gnt1;
      gs_slots_r[0] <= head_slots[gidx0];
      gs_slots_r[1] <= head_slots[gidx1];
    end
  end

  // The granted messages are the queue heads: each VC's grants are read in grant order,
  // one per cycle at most, and a VC is granted only with its message already queued. A
  // message is committed (its entry freed) at its hand-over.
  always_comb begin : c_pop
    q_pop = '0;
    if (os_adv && !flush_r) begin
      for (int p = 0; p < NPORTS; p++) begin
        if (gs_v_r[p]) q_pop |= gs_oh_r[p];
      end
    end
  end

  assign q_commit = o_credit_consume;

  // ---------------------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_os
    os_v_nxt = os_v_r;
    if (flush_r) os_v_nxt = '0;
    else if (os_adv) os_v_nxt = gs_v_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      os_v_r <= '0;
    end else begin
      os_v_r <= os_v_nxt;
    end
  end

  // Queue heads selected by the registered one-hot grants (AND-OR multiplexer).
  always_comb begin : c_os_mux
    os_data   = '0;
    os_poison = '0;
    for (int p = 0; p < NPORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (gs_oh_r[p][v]) begin
          os_data[p] |= q_data[v];
          os_poison[p] |= q_poison[v];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (os_adv) begin
      os_vc_r     <= gs_vc_r;
      os_slots_r  <= gs_slots_r;
      os_poison_r <= os_poison;
      os_data_r   <= os_data;
    end
  end

  assign o_msg_valid  = os_v_r & {NPORTS{os_all_ok && !flush_r}};
  assign o_msg_vc     = os_vc_r;
  assign o_msg_slots  = os_slots_r;
  assign o_msg_poison = os_poison_r;
  assign o_msg_data   = os_data_r;

  // ---------------------------------------------------------------------------------------
  // Credit consumption, reported in the hand-over cycle
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_consume
    rep_slots = '0;
    for (int p = 0; p < NPORTS; p++) begin
      if (hand && os_v_r[p]) rep_slots[os_vc_r[p]] = os_slots_r[p];
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      o_credit_consume[v] = rep_slots[v] != '0;
    end
  end

  assign o_credit_consume_slots = rep_slots;

  // ---------------------------------------------------------------------------------------
  // Message events, one per hand-over, the cycle after it (a message returned by a flush is
  // granted again but handed over once)
  // ---------------------------------------------------------------------------------------
  assign evt_msg_nxt = o_credit_consume;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_msg_r <= '0;
    end else begin
      evt_msg_r <= evt_msg_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (o_credit_consume[v]) evt_slots_r[v] <= rep_slots[v];
    end
  end

  always_comb begin : c_evt_slots
    for (int v = 0; v < NUM_VCS; v++) begin
      o_evt_msg_slots[v] = evt_msg_r[v] ? evt_slots_r[v] : '0;
    end
  end

  assign o_evt_msg = evt_msg_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_VCS-1:0][CHK_W-1:0] chk_infl;  // slots of each VC held in the two stages

  always_comb begin : c_chk_infl
    chk_infl = '0;
    for (int p = 0; p < NPORTS; p++) begin
      if (gs_v_r[p]) chk_infl[gs_vc_r[p]] += CHK_W'(gs_slots_r[p]);
      if (os_v_r[p]) chk_infl[os_vc_r[p]] += CHK_W'(os_slots_r[p]);
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_chk
    // Never hand over a message without credit for all its slots.
    a_consume_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_credit_consume[v] |-> (i_credit_avail[v] >= credit_t'(o_credit_consume_slots[v])))
    else $error("gys_tx_qos: VC %0d handed over a message without credit", v);

    // The in-flight count is exactly the slots granted and not yet reported.
    a_infl_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) CHK_W'(inflight[v]) == chk_infl[v])
    else $error("gys_tx_qos: VC %0d in-flight count differs from the granted slots", v);

    // Consumption is reported with a legal slot count.
    a_consume_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_credit_consume[v] |-> (o_credit_consume_slots[v] >= mslots_t'(MSG_MIN_SLOTS)) &&
        (o_credit_consume_slots[v] <= mslots_t'(MSG_MAX_SLOTS)))
    else $error("gys_tx_qos: VC %0d consumption slot count out of range", v);

    // A message event carries a legal slot count, and none without the event.
    a_evt_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_evt_msg[v] ? ((o_evt_msg_slots[v] >= mslots_t'(MSG_MIN_SLOTS)) &&
                         (o_evt_msg_slots[v] <= mslots_t'(MSG_MAX_SLOTS)))
                      : (o_evt_msg_slots[v] == '0)))
    else $error("gys_tx_qos: VC %0d message event with a bad slot count", v);

    // A grant never exceeds the credit of its cycle: the credit flag is computed a cycle
    // ahead and a link reset clears it.
    a_grant_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant[v] |-> ({1'b0, i_credit_avail[v]} >= CRD_X_W'(inflight[v]) +
                      CRD_X_W'(head_slots[v])))
    else $error("gys_tx_qos: VC %0d granted beyond its credit", v);
  end

  // The output stage's credit flags: never high without credit for the message, and low
  // with a message only after a link reset (the flags lose nothing but a far-end rise of
  // their own cycle, which a message granted with credit does not need).
  logic chk_lrst_r;  // a link reset since the last flush

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_lrst_r <= 1'b0;
    end else if (!i_link_rst_n) begin
      chk_lrst_r <= 1'b1;
    end else if (flush_r) begin
      chk_lrst_r <= 1'b0;
    end
  end

  for (genvar p = 0; p < NPORTS; p++) begin : g_chk_os
    a_os_crd_sound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        os_v_r[p] && os_crd_r[p] |-> (i_credit_avail[os_vc_r[p]] >= credit_t'(os_slots_r[p])))
    else $error("gys_tx_qos: output-stage port %0d credit flag without credit", p);

    a_os_crd_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        os_v_r[p] && !os_crd_r[p] |-> chk_lrst_r || !i_link_rst_n)
    else $error("gys_tx_qos: output-stage port %0d credit flag low without a link reset", p);
  end

  // Port 1 only with port 0, and the two of different VCs.
  a_port_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!os_v_r[1] || os_v_r[0]) && (!gs_v_r[1] || gs_v_r[0]))
  else $error("gys_tx_qos: port 1 valid without port 0");

  a_port_vc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!os_v_r[1] || (os_vc_r[0] != os_vc_r[1])) && (!gs_v_r[1] || (gs_vc_r[0] != gs_vc_r[1])))
  else $error("gys_tx_qos: both message ports carry one VC");

  // The output stage holds its messages until they are handed over.
  a_os_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      os_v_r[0] && !hand && !flush_r |=> (os_v_r == $past(
      os_v_r
  )) && $stable(
      os_vc_r
  ) && $stable(
      os_slots_r
  ) && $stable(
      os_data_r
  ) && $stable(
      os_poison_r
  ))
  else $error("gys_tx_qos: held message changed before the hand-over");

  // A granted message is at its queue head when the output stage reads it.
  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((q_pop & ~q_valid) == '0))
  else $error("gys_tx_qos: granted message not at its queue head");

  a_pop_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      os_adv && gs_v_r[0] |-> (q_slots[gs_vc_r[0]] == gs_slots_r[0]) &&
      (!gs_v_r[1] || (q_slots[gs_vc_r[1]] == gs_slots_r[1])))
  else $error("gys_tx_qos: queue head differs from the granted descriptor");

  // The one-hot select of each grant-stage port matches its VC number: the output stage
  // multiplexes the queue heads with it.
  a_gs_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!gs_v_r[0] || (gs_oh_r[0] == (NUM_VCS'(1) << gs_vc_r[0]))) &&
      (!gs_v_r[1] || (gs_oh_r[1] == (NUM_VCS'(1) << gs_vc_r[1]))))
  else $error("gys_tx_qos: grant-stage one-hot select differs from its VC");

  // Consumption is reported for exactly the VCs handed over in the cycle.
  a_consume_hand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_credit_consume != '0) |-> hand)
  else $error("gys_tx_qos: consumption reported without a hand-over");

  a_consume_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hand |-> (o_credit_consume == ((NUM_VCS'(1) << os_vc_r[0]) |
                                     (os_v_r[1] ? (NUM_VCS'(1) << os_vc_r[1]) : '0))))
  else $error("gys_tx_qos: consumption report differs from the messages handed over");

  // A message offered on the port stays offered until it is taken, unless the credit fell
  // below it (link reset).
  a_msg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msg_valid[0] && !i_msg_ready |=> os_v_r[0] && $stable(
      os_vc_r
  ) && $stable(
      os_slots_r
  ))
  else $error("gys_tx_qos: offered message withdrawn before the hand-over");

  // Grants are one-hot per port and only when the grant stage moves on.
  a_grant_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant != '0) |-> gs_adv)
  else $error("gys_tx_qos: grant while the grant stage is held");

  // A flush follows a cycle whose output stage was not covered by the credit.
  a_flush_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> $past(
      os_v_r[0] && !os_all_ok
  ))
  else $error("gys_tx_qos: stages flushed without a credit fall");

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      gnt0
  ) && $onehot0(
      gnt1
  ) && ((gnt0 & gnt1) == '0))
  else $error("gys_tx_qos: grant not one-hot");
  // With the tuning values steady, the wrap pulse marks the cycle the index wraps.
  a_ts_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ts_wrap && $stable(
      i_cfg.ts_en
  ) && $stable(
      i_cfg.ts_period
  )) |-> ts_adv && (ts_idx_r == '1));

`endif

endmodule
