// fv_tx_qos_pick: formal harness of gys_tx_qos_pick (SymbiYosys, tx_qos_pick.sby).
//
// The pick ranks the registered requests and credit flags of gys_tx_qos_vc: a VC requests with
// a message queued in its time slot, its credit flag says the credit covers its head message
// and the messages in flight, its token bit says the bucket covers the message. A VC is
// eligible with both the request and the flag. Properties: each port's grant is one-hot or
// zero, the ports grant different VCs, port 1 only with port 0, nothing while the grant stage
// is not free; a grant only to a requesting VC and only to a VC with its credit flag; port 0
// to a VC of the highest eligible class (so a VC without tokens wins only when no eligible VC
// of its priority or above has tokens, and a VC without credit blocks no other), port 1 to the
// highest class of the other eligible VCs, and to a lower class than port 0 only when pairing
// is open or the port 0 message is small; work conserving (an eligible VC gets port 0, a
// second gets port 1 when pairing is open); the index outputs match.
// Assumptions: the reset is asserted in the first cycle; requests, credit flags, token bits,
// priorities and the enables are free (they are registers of the unit with no rule between
// them).
module fv_tx_qos_pick #(
    parameter int unsigned NUM_VCS = 4
) (
    // Clock and reset
    input logic                    i_clk,
    input logic                    i_rst_n,
    // Free inputs of the pick
    input logic                    i_en,
    input logic                    i_pair_any,
    input logic [NUM_VCS-1:0]      i_req,
    input logic [NUM_VCS-1:0]      i_crd,
    input logic [NUM_VCS-1:0]      i_req_tok,
    input logic [NUM_VCS-1:0]      i_req_big,
    input logic [NUM_VCS-1:0][3:0] i_prio
);

  localparam int unsigned VC_W = gys_pkg::VC_W;

  typedef logic [4:0] cls_t;  // {priority, tokens}

  logic         [NUM_VCS-1:0] gnt0;
  logic         [NUM_VCS-1:0] gnt1;
  logic                       vld0;
  logic                       vld1;
  gys_pkg::vc_t               idx0;
  gys_pkg::vc_t               idx1;
  logic                       init_r = 1'b1;  // first cycle of the proof (formal initial value)
  cls_t         [NUM_VCS-1:0] cls;
  logic         [NUM_VCS-1:0] elig;  // requesting with its credit flag
  logic         [NUM_VCS-1:0] top0;  // no requester of a higher class than the VC
  logic         [NUM_VCS-1:0] top1;  // no requester but the port 0 VC of a higher class
  logic         [NUM_VCS-1:0] one_hot_ok;
  logic         [NUM_VCS-1:0] idx_ok;
  int unsigned                n_req;

  gys_tx_qos_pick #(
      .NUM_VCS(NUM_VCS)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_en),
      .i_pair_any(i_pair_any),
      .i_req     (i_req),
      .i_crd     (i_crd),
      .i_req_tok (i_req_tok),
      .i_req_big (i_req_big),
      .i_prio    (i_prio),
      .o_gnt0    (gnt0),
      .o_gnt1    (gnt1),
      .o_vld0    (vld0),
      .o_vld1    (vld1),
      .o_idx0    (idx0),
      .o_idx1    (idx1)
  );

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Reference ranking, written from the unit page: class = {priority, tokens}, among the VCs
  // that request with credit.
  always_comb begin : c_ref
    n_req = 0;
    for (int unsigned i = 0; i < NUM_VCS; i++) begin
      cls[i]  = {i_prio[i], i_req_tok[i]};
      elig[i] = i_req[i] && i_crd[i];
      n_req += int'(elig[i]);
    end
    for (int unsigned i = 0; i < NUM_VCS; i++) begin
      top0[i] = 1'b1;
      top1[i] = 1'b1;
      for (int unsigned j = 0; j < NUM_VCS; j++) begin
        if (elig[j] && (cls[j] > cls[i])) top0[i] = 1'b0;
        if (elig[j] && !gnt0[j] && (j != i) && (cls[j] > cls[i])) top1[i] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------------------
  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // ---------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------
  a_gnt0_onehot :
  assert property (@(posedge i_clk) !i_rst_n || ((gnt0 & (gnt0 - 1'b1)) == '0));

  a_gnt1_onehot :
  assert property (@(posedge i_clk) !i_rst_n || ((gnt1 & (gnt1 - 1'b1)) == '0));

  a_gnt_disjoint :
  assert property (@(posedge i_clk) !i_rst_n || ((gnt0 & gnt1) == '0));

  a_gnt1_with_0 :
  assert property (@(posedge i_clk) !i_rst_n || !vld1 || vld0);

  a_gnt_en :
  assert property (@(posedge i_clk) !i_rst_n || i_en || ((gnt0 | gnt1) == '0));

  a_gnt_req :
  assert property (@(posedge i_clk) !i_rst_n || (((gnt0 | gnt1) & ~i_req) == '0));

  a_gnt_crd :
  assert property (@(posedge i_clk) !i_rst_n || (((gnt0 | gnt1) & ~i_crd) == '0));

  a_work_cons :
  assert property (@(posedge i_clk) !i_rst_n || !i_en || (elig == '0) || vld0);

  a_two_gnt :
  assert property (@(posedge i_clk) !i_rst_n || !i_en || !i_pair_any || (n_req < 2) || vld1);

  a_idx :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((vld0 == (gnt0 != '0)) && (vld1 == (gnt1 != '0)) &&
                    (!vld0 || gnt0[idx0]) && (!vld1 || gnt1[idx1])));

  for (genvar i = 0; i < NUM_VCS; i++) begin : g_vc
    a_gnt0_top :
    assert property (@(posedge i_clk) !i_rst_n || !gnt0[i] || top0[i]);

    a_gnt1_top :
    assert property (@(posedge i_clk) !i_rst_n || !gnt1[i] || top1[i]);

    // Port 1 to a lower class than port 0 only with pairing open or a small port 0 message.
    a_gnt1_pair :
    assert property (@(posedge i_clk) !i_rst_n || !gnt1[i] || (cls[i] == cls[idx0]) ||
                     i_pair_any || !i_req_big[idx0]);

    c_gnt0_no_tok :
    cover property (@(posedge i_clk) i_rst_n && gnt0[i] && !i_req_tok[i] && (n_req == NUM_VCS));

    c_gnt1 :
    cover property (@(posedge i_clk) i_rst_n && gnt1[i] && !i_pair_any);

    // A VC of a higher class requests without credit: a lower class is granted port 0.
    c_no_crd_passed :
    cover property (@(posedge i_clk) i_rst_n && i_req[i] && !i_crd[i] && vld0 &&
                    (cls[i] > cls[idx0]));
  end

  // Invariant over the internal state, for the induction step (proved as well): the age
  // matrix is a total order (transitive), which the update keeps.
  for (genvar i = 0; i < NUM_VCS; i++) begin : g_age_i
    for (genvar j = 0; j < NUM_VCS; j++) begin : g_age_j
      for (genvar k = 0; k < NUM_VCS; k++) begin : g_age_k
        if ((i != j) && (j != k) && (i != k)) begin : g_chk
          a_h_age_order :
          assert property (@(posedge i_clk) !i_rst_n || !u_dut.older[i][j] ||
                           !u_dut.older[j][k] || u_dut.older[i][k]);
        end
      end
    end
  end

  // Two VCs of one class and the same priority, the one without tokens loses.
  c_tok_order :
  cover property (@(posedge i_clk) i_rst_n && vld1 && (i_prio[idx0] == i_prio[idx1]) &&
                  i_req_tok[idx0] && !i_req_tok[idx1]);

  // Pairing closed, big port 0 message: the lower class is refused port 1.
  c_pair_refused :
  cover property (@(posedge i_clk) i_rst_n && i_en && !i_pair_any && (n_req >= 2) && !vld1);

endmodule
