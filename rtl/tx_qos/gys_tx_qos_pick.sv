// gys_tx_qos_pick: two-grant priority arbiter with token sub-class and round-robin ties.
//
// Function:   from the registered per-VC requests and credit flags, grants the best and the
//             second-best VC with both set (a VC without credit is not ranked, so it never
//             blocks another). The class of a requesting VC is {prio, tokens for the whole
//             message}; a higher class wins; within a class the least recently granted VC wins
//             (an age matrix, which is round-robin for any set of requesters). A VC is granted
//             on port 0 when no other requesting VC outranks it, on port 1 when exactly one does
//             and that one is of the same class, or has a small message (i_req_big low), or
//             i_pair_any is set. Work conserving: every requesting VC is ranked, tokens only
//             order it.
//             Granted VCs become the most recent, the port 1 VC after the port 0 VC.
// Latency:    combinational grant from the registered requests and flags; the age matrix is
//             registered.
// Handshakes: i_en low (the grant stage cannot take a grant) forces both grants off and holds
//             the age matrix.
module gys_tx_qos_pick #(
    parameter int unsigned NUM_VCS = 8
) (
    // Clock and reset
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Requests and credit flags (registered in gys_tx_qos_vc)
    input  logic                            i_en,
    input  logic                            i_pair_any,
    input  logic         [NUM_VCS-1:0]      i_req,
    input  logic         [NUM_VCS-1:0]      i_crd,
    input  logic         [NUM_VCS-1:0]      i_req_tok,
    input  logic         [NUM_VCS-1:0]      i_req_big,
    input  logic         [NUM_VCS-1:0][3:0] i_prio,
    // Grants: port 0 the better, port 1 only with port 0
    output logic         [NUM_VCS-1:0]      o_gnt0,
    output logic         [NUM_VCS-1:0]      o_gnt1,
    output logic                            o_vld0,
    output logic                            o_vld1,
    output gys_pkg::vc_t                    o_idx0,
    output gys_pkg::vc_t                    o_idx1
);

  import gys_pkg::*;

  localparam int unsigned PRIO_W = 4;
  localparam int unsigned CLS_W = PRIO_W + 1;

  typedef logic [CLS_W-1:0] cls_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(gys_cfg_pkg::is_pow2(NUM_VCS) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS))) begin : g_bad_param
    $error("gys_tx_qos_pick: NUM_VCS must be a power of two from 1 to 8");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  // older_r[i][j], i < j: VC i was granted less recently than VC j. Only i < j is stored;
  // older(j, i) is the complement, so the order is always total.
  logic [NUM_VCS-1:0][NUM_VCS-1:0] older_r;
  logic [NUM_VCS-1:0][NUM_VCS-1:0] older_nxt;
  logic [NUM_VCS-1:0][NUM_VCS-1:0] older;  // full matrix
  logic [NUM_VCS-1:0]              elig;  // requesting with credit for its message
  cls_t [NUM_VCS-1:0]              cls;
  logic [NUM_VCS-1:0][NUM_VCS-1:0] above;  // above[i][j]: VC j outranks VC i
  logic [NUM_VCS-1:0][NUM_VCS-1:0] above_cls;  // VC j is of a higher class than VC i
  logic [NUM_VCS-1:0]              none_above;
  logic [NUM_VCS-1:0]              one_above;
  logic [NUM_VCS-1:0]              none_cls;
  logic [NUM_VCS-1:0]              big_above;  // a VC outranking VC i has a big message
  logic [NUM_VCS-1:0]              gnt0;
  logic [NUM_VCS-1:0]              gnt1;
  logic [NUM_VCS-1:0]              gnt;

  // ---------------------------------------------------------------------------------------
  // Classes and pairwise rank
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_older
    older = '0;
    for (int i = 0; i < NUM_VCS; i++) begin
      for (int j = 0; j < NUM_VCS; j++) begin
        if (i < j) older[i][j] = older_r[i][j];
        else if (i > j) older[i][j] = !older_r[j][i];
      end
    end
  end

  always_comb begin : c_cls
    for (int i = 0; i < NUM_VCS; i++) begin
      cls[i] = {i_prio[i], i_req_tok[i]};
    end
  end

  assign elig = i_req & i_crd;

  always_comb begin : c_above
    for (int i = 0; i < NUM_VCS; i++) begin
      for (int j = 0; j < NUM_VCS; j++) begin
        above_cls[i][j] = (i != j) && elig[j] && (cls[j] > cls[i]);
        above[i][j] = (i != j) && elig[j] && ((cls[j] > cls[i]) ||
                                               ((cls[j] == cls[i]) && older[j][i]));
      end
    end
  end

  // none_above: no bit set; one_above: exactly one bit set.
  always_comb begin : c_count
    for (int i = 0; i < NUM_VCS; i++) begin
      none_above[i] = ~|above[i];
      one_above[i]  = (above[i] != '0) && ((above[i] & (above[i] - 1'b1)) == '0);
      none_cls[i]   = ~|above_cls[i];
      big_above[i]  = |(above[i] & i_req_big);
    end
  end

  always_comb begin : c_gnt
    for (int i = 0; i < NUM_VCS; i++) begin
      gnt0[i] = i_en && elig[i] && none_above[i];
      // The second grant goes to a lower class only when i_pair_any allows it or the port 0
      // message is small (its VC alone cannot fill the path).
      gnt1[i] = i_en && elig[i] && one_above[i] && (i_pair_any || none_cls[i] || !big_above[i]);
    end
  end

  assign gnt = gnt0 | gnt1;

  // ---------------------------------------------------------------------------------------
  // Grant index and age matrix
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_idx
    o_idx0 = '0;
    o_idx1 = '0;
    for (int i = 0; i < NUM_VCS; i++) begin
      if (gnt0[i]) o_idx0 = vc_t'(i);
      if (gnt1[i]) o_idx1 = vc_t'(i);
    end
  end

  assign o_gnt0 = gnt0;
  assign o_gnt1 = gnt1;
  assign o_vld0 = |gnt0;
  assign o_vld1 = |gnt1;

  // A granted VC becomes younger than every VC not granted; of two granted, the port 1 VC
  // is the younger.
  always_comb begin : c_age
    older_nxt = '0;
    for (int i = 0; i < NUM_VCS; i++) begin
      for (int j = i + 1; j < NUM_VCS; j++) begin
        if (gnt[i] && gnt[j]) older_nxt[i][j] = gnt0[i];
        else if (gnt[i]) older_nxt[i][j] = 1'b0;
        else if (gnt[j]) older_nxt[i][j] = 1'b1;
        else older_nxt[i][j] = older_r[i][j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      // Lower VC numbers first after reset.
      older_r <= '1;
    end else begin
      older_r <= older_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_gnt0_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt0))
  else $error("gys_tx_qos_pick: port 0 grant not one-hot");

  a_gnt1_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt1))
  else $error("gys_tx_qos_pick: port 1 grant not one-hot");

  a_gnt_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt0 & gnt1) == '0)
  else $error("gys_tx_qos_pick: both ports granted to one VC");

  a_gnt1_with_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld1 |-> o_vld0)
  else $error("gys_tx_qos_pick: port 1 granted without port 0");

  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt & ~i_req) == '0)
  else $error("gys_tx_qos_pick: grant without a request");

  a_gnt_crd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt & ~i_crd) == '0)
  else $error("gys_tx_qos_pick: grant to a VC without credit");

  // Work conserving: a request with credit and the grant stage free always gives a grant.
  a_work_cons :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && (elig != '0) |-> o_vld0)
  else $error("gys_tx_qos_pick: request left without a grant");

  // Two requests with credit, the grant stage free and pairing open give two grants.
  a_two_gnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && i_pair_any && !$onehot0(
      elig
  ) |-> o_vld1)
  else $error("gys_tx_qos_pick: second request left without a grant");

  // Port 0 is never of a lower class than port 1.
  a_class_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld1 |-> (cls[o_idx0] >= cls[o_idx1]))
  else $error("gys_tx_qos_pick: port 1 outranks port 0");

  a_gnt_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |-> !o_vld0 && !o_vld1)
  else $error("gys_tx_qos_pick: grant while the grant stage is not free");

  // Reference ranking: the highest class among the requesters with credit, and among those
  // other than the port 0 VC. Port 0 goes to a VC of the first, port 1 to a VC of the second,
  // so a VC without tokens wins only when no requester of its priority or above has tokens,
  // and a requester without credit changes neither.
  cls_t chk_top0;
  cls_t chk_top1;
  always_comb begin : c_chk_top
    chk_top0 = '0;
    chk_top1 = '0;
    for (int i = 0; i < NUM_VCS; i++) begin
      if (i_req[i] && i_crd[i] && (cls[i] > chk_top0)) chk_top0 = cls[i];
      if (i_req[i] && i_crd[i] && !gnt0[i] && (cls[i] > chk_top1)) chk_top1 = cls[i];
    end
  end

  a_gnt0_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld0 |-> (cls[o_idx0] == chk_top0))
  else $error("gys_tx_qos_pick: port 0 not of the highest requesting class");

  a_gnt1_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld1 |-> (cls[o_idx1] == chk_top1))
  else $error("gys_tx_qos_pick: port 1 not of the highest class of the others");

  a_gnt1_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vld1 && (cls[o_idx1] != cls[o_idx0]) |-> i_pair_any || ((gnt0 & i_req_big) == '0))
  else $error("gys_tx_qos_pick: port 1 to a lower class with pairing closed");

  // The age matrix is a total order: transitive.
  for (genvar i = 0; i < NUM_VCS; i++) begin : g_age_i
    for (genvar j = 0; j < NUM_VCS; j++) begin : g_age_j
      for (genvar k = 0; k < NUM_VCS; k++) begin : g_age_k
        if ((i != j) && (j != k) && (i != k)) begin : g_chk
          a_age_order :
          assert property (@(posedge i_clk) disable iff (!i_rst_n)
              older[i][j] && older[j][k] |-> older[i][k])
          else $error("gys_tx_qos_pick: age matrix not an order (%0d, %0d, %0d)", i, j, k);
        end
      end
    end
  end
`endif

endmodule
