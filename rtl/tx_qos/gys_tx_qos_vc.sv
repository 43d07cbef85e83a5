// gys_tx_qos_vc: one VC's arbitration state: message descriptors, credit in flight, token
// bucket, and the registered request and credit flag the arbiter picks from.
//
// Function:   keeps the slot counts of the queued messages not yet granted (a copy of the
//             queue order), the slots granted and not yet reported to the credit unit (in
//             flight) and the token bucket in 1/256 slot units. Each cycle it computes the next
//             cycle's request (a message queued, time slot) and credit flag (i_credit_avail >=
//             in flight + head slots) twice, as if this VC is not granted now and as if it is
//             (the next message then the head, in flight and bucket after the grant), and
//             registers the pair the grant selects: exact for back-to-back grants although the
//             pick works from registers. i_credit_avail (a register of the credit unit) counts
//             consumption up to the previous cycle; a far-end rise shows one cycle later.
//             Bucket: B' = max(min(B + tb_rate, 256 * tb_depth) - 256 * granted slots, 0);
//             what each grant in flight paid is refunded at a flush. i_flush returns every
//             message granted and not handed over to the head (nothing in flight, no request
//             that cycle); a link reset (the credit unit's credit is zero the next cycle)
//             clears the credit flag. o_req_big: the requested message has BIG_SLOTS or more.
// Latency:    a message pushed in cycle t is requested from t+2, a returned one from flush+2.
// Handshakes: i_grant in the cycle the arbiter grants the head (o_head_slots); i_rep_slots the
//             slots handed over this cycle (zero when none); no grant or hand-over with i_flush.
module gys_tx_qos_vc #(
    parameter int unsigned QDEPTH    = 4,
    parameter int unsigned BIG_SLOTS = 4
) (
    // Clock, block reset and link reset
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_link_rst_n,
    // Queue push report
    input  logic                                        i_push,
    input  logic             [gys_pkg::MSG_SLOTS_W-1:0] i_push_slots,
    // Grant and hand-over report
    input  logic                                        i_grant,
    input  logic             [gys_pkg::MSG_SLOTS_W-1:0] i_rep_slots,
    input  logic                                        i_flush,
    // Credit available, consumption up to the previous cycle counted
    input  gys_pkg::credit_t                            i_credit_avail,
    // Tuning values of this VC and the time-slot permission of this cycle
    input  logic             [                    15:0] i_tb_rate,
    input  logic             [                    11:0] i_tb_depth,
    input  logic                                        i_allowed,
    // Request and credit flag to the arbiter (registered) and the head slot count
    output logic                                        o_req,
    output logic                                        o_crd,
    output logic                                        o_req_tok,
    output logic                                        o_req_big,
    output logic             [gys_pkg::MSG_SLOTS_W-1:0] o_head_slots,
    // In-flight slots, for the owner's accounting check
    output logic             [                     3:0] o_inflight,
    // Events
    output logic                                        o_evt_credit_stall,
    output logic                                        o_evt_token_empty
);

  import gys_pkg::*;

  localparam int unsigned PTR_W = $clog2(QDEPTH);
  localparam int unsigned CNT_W = $clog2(QDEPTH + 1);
  localparam int unsigned INFL_W = 4;  // at most two messages of five slots in flight
  localparam int unsigned TOK_FRAC = 8;  // tokens count 1/256 slot
  localparam int unsigned TOK_W = 12 + TOK_FRAC;  // bucket depth 12-bit slots
  localparam int unsigned CRD_W = CREDIT_W + 1;  // room for a sum above the credit range
  // What one grant pays: at most the cost of a five-slot message, 5 * 256.
  localparam int unsigned PAID_W = TOK_FRAC + 3;
  localparam int unsigned NIF = 2;  // messages in flight: grant stage and output stage

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [INFL_W-1:0] infl_t;
  typedef logic [TOK_W-1:0] tok_t;
  // Sums of the bucket arithmetic: two bits above the bucket, the top one a sign.
  localparam int unsigned TOK_X_W = TOK_W + 2;
  typedef logic [TOK_X_W-1:0] tok_x_t;
  typedef logic [CRD_W-1:0] crd_t;
  typedef logic [MSG_SLOTS_W-1:0] mslots_t;
  typedef logic [PAID_W-1:0] paid_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((QDEPTH >= 2) && (QDEPTH <= 8))) begin : g_bad_param
    $error("gys_tx_qos_vc: QDEPTH must lie in 2..8");
  end
  if ((MSG_MAX_SLOTS << TOK_FRAC) >= (1 << PAID_W)) begin : g_bad_paid_w
    $error("gys_tx_qos_vc: PAID_W too narrow for the cost of a message");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  mslots_t [QDEPTH-1:0] desc_r;  // slot counts in queue order (datapath)
  ptr_t                 wp_r;  // next descriptor written
  ptr_t                 wp_nxt;
  ptr_t                 ap_r;  // oldest descriptor not yet granted
  ptr_t                 ap_nxt;
  ptr_t                 hp_r;  // oldest descriptor not yet handed over
  ptr_t                 hp_nxt;
  cnt_t                 num_r;  // messages queued and not yet granted
  cnt_t                 num_nxt;
  cnt_t                 qn_r;  // messages queued and not yet handed over
  cnt_t                 qn_nxt;
  logic                 hand;  // this VC's oldest grant is handed over this cycle
  infl_t                infl_r;
  infl_t                infl_nxt;
  tok_t                 tok_r;
  tok_t                 tok_nxt;
  logic                 req_r;  // a message queued and not granted, in its time slot
  logic                 req_nxt;
  logic                 crd_r;  // credit for the slots in flight and the requested message
  logic                 crd_nxt;
  logic                 rtok_r;
  logic                 rtok_nxt;
  logic                 rbig_r;  // the requested message has at least BIG_SLOTS slots
  logic                 rbig_nxt;
  logic                 stall_r;
  logic                 stall_nxt;
  logic                 empty_r;
  logic                 empty_nxt;

  mslots_t              s0;  // head slots
  mslots_t              s1;  // slots of the message after the head
  crd_t                 need0;  // credit needed for the head
  crd_t                 need1;  // credit needed for the head and the next one
  logic                 crd0_ok;
  logic                 crd1_ok;
  tok_t                 tok_gain;  // G, wrapped: used only when it is not above D
  tok_x_t               tok_depth;  // D
  tok_x_t               cost0;  // the head in token units
  tok_x_t               cost1;  // the head and the next one in token units
  tok_x_t               gain_c0;  // G - cost0 (signed)
  tok_x_t               gain_c1;  // G - cost1 (signed)
  tok_x_t               dep_c0;  // D - cost0 (signed)
  tok_x_t               dep_c1;  // D - cost1 (signed)
  tok_x_t               dep_gain;  // D - G (signed)
  logic                 tok_over;  // G > D
  tok_t                 tok_cap;  // bucket after the gain, capped at the depth
  tok_t                 tok_paid;  // bucket after paying for the head
  logic                 tok0_ok;
  logic                 tok1_ok;
  // Refund: what the messages in flight paid, oldest first
  paid_t   [   NIF-1:0] pd_r;  // datapath, valid below the count in flight
  paid_t   [   NIF-1:0] pd_nxt;
  logic    [   NIF-1:0] pd_en;
  cnt_t                 nif;  // messages granted and not yet handed over
  paid_t                paid;  // what a grant of the head pays this cycle
  logic                 pd_at1;  // a grant this cycle is the second message in flight
  tok_t                 refund;  // what the messages in flight paid, in total
  tok_t                 gain_rf;  // G + refund
  tok_x_t               dep_rf;  // D - G - refund (signed)
  tok_t                 tok_flush;  // bucket after a flush: min(G + refund, D)

  // ---------------------------------------------------------------------------------------
  // Descriptors: written in queue order; a descriptor is overwritten only after the queue
  // has committed the message (its hand-over), so entries hp..wp-1 stay valid and a flush
  // can return the grant pointer to hp. Pointers wrap by compare.
  // ---------------------------------------------------------------------------------------
  localparam ptr_t PTR_LAST = ptr_t'(QDEPTH - 1);

  function automatic ptr_t ptr_inc(ptr_t p);
    return (p == PTR_LAST) ? '0 : p + ptr_t'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      desc_r[wp_r] <= i_push_slots;
    end
  end

  assign s0           = desc_r[ap_r];
  assign s1           = desc_r[ptr_inc(ap_r)];
  assign o_head_slots = s0;
  assign hand         = (i_rep_slots != '0);

  always_comb begin : c_ptr
    wp_nxt = i_push ? ptr_inc(wp_r) : wp_r;
    hp_nxt = hand ? ptr_inc(hp_r) : hp_r;
    qn_nxt = qn_r + cnt_t'(i_push) - cnt_t'(hand);
    if (i_flush) begin
      ap_nxt  = hp_r;
      num_nxt = qn_r + cnt_t'(i_push);
    end else begin
      ap_nxt  = i_grant ? ptr_inc(ap_r) : ap_r;
      num_nxt = num_r + cnt_t'(i_push) - cnt_t'(i_grant);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Credit: slots granted and not yet reported are held back from i_credit_avail.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_credit
    infl_nxt = i_flush ? '0 : infl_r + (i_grant ? infl_t'(s0) : '0) - infl_t'(i_rep_slots);
    need0    = crd_t'(infl_r) + crd_t'(s0);
    need1    = need0 + crd_t'(s1);
    crd0_ok  = crd_t'(i_credit_avail) >= need0;
    crd1_ok  = crd_t'(i_credit_avail) >= need1;
  end

  // ---------------------------------------------------------------------------------------
  // Token bucket. The next value max(min(G, D) - c, 0), G = B + tb_rate, D = 256 * tb_depth,
  // c the head's cost, is min(G - c, D - c) floored at zero: G - c, D - c and the compare of
  // G with D are three-operand sums computed side by side, so the path is one carry chain and
  // two multiplexers instead of add, compare, subtract and compare in series. The sums are one
  // bit wider than any operand so that the top bit is the sign. i_grant, which arrives late
  // from the arbiter, only selects at the end.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_tok_sum
    tok_depth = tok_x_t'({i_tb_depth, TOK_FRAC'(0)});
    cost0     = tok_x_t'({s0, TOK_FRAC'(0)});
    cost1     = cost0 + tok_x_t'({s1, TOK_FRAC'(0)});
    tok_gain  = tok_r + tok_t'(i_tb_rate);
    gain_c0   = tok_x_t'(tok_r) + tok_x_t'(i_tb_rate) - cost0;
    gain_c1   = tok_x_t'(tok_r) + tok_x_t'(i_tb_rate) - cost1;
    dep_c0    = tok_depth - cost0;
    dep_c1    = tok_depth - cost1;
    dep_gain  = tok_depth - tok_x_t'(tok_r) - tok_x_t'(i_tb_rate);
    tok_over  = dep_gain[TOK_X_W-1];  // G > D: the bucket caps at its depth
    tok_cap   = tok_over ? tok_t'(tok_depth) : tok_gain;
    if (tok_over) begin
      tok_paid = dep_c0[TOK_X_W-1] ? '0 : tok_t'(dep_c0);
    end else begin
      tok_paid = gain_c0[TOK_X_W-1] ? '0 : tok_t'(gain_c0);
    end
    // min(G, D) >= c is G >= c and D >= c.
    tok0_ok = !gain_c0[TOK_X_W-1] && !dep_c0[TOK_X_W-1];
    tok1_ok = !gain_c1[TOK_X_W-1] && !dep_c1[TOK_X_W-1];
  end

  // The bucket's next value: the flush, the grant or the gain alone, selected last.
  always_comb begin : c_tok_nxt
    if (i_flush) begin
      tok_nxt = tok_flush;
    end else begin
      tok_nxt = i_grant ? tok_paid : tok_cap;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Refund at a flush. A grant pays min(min(G, D), cost), the bucket before paying or the
  // whole cost, selected by the sign bits of the bucket sums above; it is kept per message in
  // flight (at most two, the grant and the output stage, handed over oldest first) and given
  // back when a flush returns the messages, so a message pays its bucket once however often it
  // is granted and returned. The paid amount is only selected in the grant cycle (no adder
  // after the late grant); the refund sum is taken in the flush cycle, from registers only.
  // min(G + refund, D) equals the bucket had the returned grants not been made, gains capped
  // at the depth in between.
  // ---------------------------------------------------------------------------------------
  assign nif = qn_r - num_r;

  always_comb begin : c_paid
    if (tok_over) begin
      paid = dep_c0[TOK_X_W-1] ? paid_t'(tok_depth) : paid_t'(cost0);
    end else begin
      paid = gain_c0[TOK_X_W-1] ? paid_t'(tok_gain) : paid_t'(cost0);
    end
    // With a hand-over in the same cycle the oldest leaves and the second moves down.
    pd_at1 = hand ? (nif == cnt_t'(NIF)) : (nif != '0);
    pd_nxt = pd_r;
    pd_en  = '0;
    if (hand) begin
      pd_nxt[0] = pd_r[1];
      pd_en[0]  = 1'b1;
    end
    if (i_grant) begin
      pd_nxt[pd_at1] = paid;
      pd_en[pd_at1]  = 1'b1;
    end
  end

  always_comb begin : c_refund
    refund = '0;
    for (int i = 0; i < NIF; i++) begin
      if (nif > cnt_t'(i)) refund = refund + tok_t'(pd_r[i]);
    end
    gain_rf   = tok_r + tok_t'(i_tb_rate) + refund;
    dep_rf    = tok_depth - tok_x_t'(tok_r) - tok_x_t'(i_tb_rate) - tok_x_t'(refund);
    tok_flush = dep_rf[TOK_X_W-1] ? tok_t'(tok_depth) : gain_rf;
  end

  for (genvar i = 0; i < NIF; i++) begin : g_pd
    always_ff @(posedge i_clk) begin
      if (pd_en[i]) begin
        pd_r[i] <= pd_nxt[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request for the next cycle, both cases computed, the grant selects.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_req
    if (i_flush) begin
      req_nxt  = 1'b0;
      rtok_nxt = tok0_ok;
      rbig_nxt = s0 >= mslots_t'(BIG_SLOTS);
    end else if (i_grant) begin
      req_nxt  = i_allowed && (num_r >= cnt_t'(2));
      rtok_nxt = tok1_ok;
      rbig_nxt = s1 >= mslots_t'(BIG_SLOTS);
    end else begin
      req_nxt  = i_allowed && (num_r != '0);
      rtok_nxt = tok0_ok;
      rbig_nxt = s0 >= mslots_t'(BIG_SLOTS);
    end
  end

  // Credit flag of the next cycle. A grant now makes the next message the head, with the
  // granted one in flight (crd1_ok); a consumption now lowers i_credit_avail and the in-flight
  // count together in the next cycle, so it does not change the flag; a far-end rise now is
  // seen one cycle later. A link reset now leaves zero credit in the next cycle, and a flush
  // is followed by a cycle without a request, so both clear the flag.
  always_comb begin : c_crd
    if (!i_link_rst_n || i_flush) begin
      crd_nxt = 1'b0;
    end else if (i_grant) begin
      crd_nxt = crd1_ok;
    end else begin
      crd_nxt = crd0_ok;
    end
  end

  always_comb begin : c_evt
    stall_nxt = (num_r != '0) && !crd0_ok;
    empty_nxt = (num_r != '0) && (tok_r == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wp_r    <= '0;
      ap_r    <= '0;
      hp_r    <= '0;
      num_r   <= '0;
      qn_r    <= '0;
      infl_r  <= '0;
      tok_r   <= '0;
      req_r   <= 1'b0;
      crd_r   <= 1'b0;
      rtok_r  <= 1'b0;
      rbig_r  <= 1'b0;
      stall_r <= 1'b0;
      empty_r <= 1'b0;
    end else begin
      wp_r    <= wp_nxt;
      ap_r    <= ap_nxt;
      hp_r    <= hp_nxt;
      num_r   <= num_nxt;
      qn_r    <= qn_nxt;
      infl_r  <= infl_nxt;
      tok_r   <= tok_nxt;
      req_r   <= req_nxt;
      crd_r   <= crd_nxt;
      rtok_r  <= rtok_nxt;
      rbig_r  <= rbig_nxt;
      stall_r <= stall_nxt;
      empty_r <= empty_nxt;
    end
  end

  assign o_req              = req_r;
  assign o_crd              = crd_r;
  assign o_req_tok          = rtok_r;
  assign o_req_big          = rbig_r;
  assign o_inflight         = infl_r;
  assign o_evt_credit_stall = stall_r;
  assign o_evt_token_empty  = empty_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A grant takes a message that is queued and not yet granted.
  a_grant_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> (num_r != '0))
  else $error("gys_tx_qos_vc: grant without a queued message");

  // The arbiter grants only a registered request with its credit flag.
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> req_r && crd_r)
  else $error("gys_tx_qos_vc: grant without a request or without credit");

  // Descriptor counts within the queue depth, no push into a full set; a flush comes with
  // no grant and no hand-over.
  a_num_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (num_r <= qn_r) && (qn_r <= cnt_t'(QDEPTH)) && !(i_push && !hand && (qn_r == cnt_t'(QDEPTH))))
  else $error("gys_tx_qos_vc: descriptor count overflow");

  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_grant && !hand)
  else $error("gys_tx_qos_vc: flush together with a grant or a hand-over");

  // Slots reported never exceed the slots in flight.
  a_infl_under :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) infl_t'(i_rep_slots) <= infl_r)
  else $error("gys_tx_qos_vc: hand-over report above the slots in flight");

  // Credit counter: at most the two grant-pipeline stages of slots are in flight, and a
  // request never asks for more than the credit seen.
  a_infl_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) infl_r <= infl_t'(2 * MSG_MAX_SLOTS))
  else $error("gys_tx_qos_vc: more slots in flight than two messages");

  // The flag is set only with credit for the head and the slots in flight: computed for the
  // next cycle, and true in the cycle it is used (the credit falls only by the consumption
  // that also leaves the in-flight count, or to zero at a link reset, which clears the flag).
  a_crd_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      crd_nxt && !i_grant |-> (crd_t'(i_credit_avail) >= need0))
  else $error("gys_tx_qos_vc: credit flag set without credit for the head message");

  a_crd_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r && crd_r |-> (crd_t'(i_credit_avail) >= need0))
  else $error("gys_tx_qos_vc: credit flag high without credit for the head message");

  // A granted message has a legal length.
  a_grant_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant |-> (s0 >= mslots_t'(MSG_MIN_SLOTS)) && (s0 <= mslots_t'(MSG_MAX_SLOTS)))
  else $error("gys_tx_qos_vc: granted message length out of range");

  // At most one message per stage in flight; the refund never exceeds their cost.
  a_nif_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nif <= cnt_t'(NIF))
  else $error("gys_tx_qos_vc: more than two messages in flight");

  a_refund_cost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tok_x_t'(refund) <= tok_x_t'({infl_r, TOK_FRAC'(0)}))
  else $error("gys_tx_qos_vc: refund above the cost of the slots in flight");

  // Bucket within its depth.
  a_tok_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> tok_x_t'(tok_r) <= tok_x_t'({$past(
      i_tb_depth
  ), TOK_FRAC'(0)}))
  else $error("gys_tx_qos_vc: bucket above its depth");
`endif

endmodule
