// gys_replay_patch: send-time bits of the flit the gys_replay framer starts.
//
// Function:   the bits that gys_replay_tx XORs into flit bits 0 to PATCH_W-1 (header, slot 0,
//             slot 1) at send time, with their linear CRC contribution. Every flit: ACK =
//             i_local_ack. Control flit (i_ctrl): TYPE, the kind, every VC's cumulative credit
//             count and, for CK_INIT (i_init), the link-init fields (SEEN, EPOCH, CFG_ID,
//             ECHO_VALID, ECHO).
//             Data flit: the CREDIT of VC (SEQ on the wire) mod NUM_VCS; with the SEQ injection
//             (i_inj_seq, a new flit) also SEQ xor (SEQ + 1) at the SEQ field, so the wire shows
//             SEQ + 1 under a CRC over that header while the replay buffer keeps the right SEQ.
// Latency:    combinational (the framer decision's start cycle).
// Handshakes: none.
module gys_replay_patch #(
    parameter int unsigned NUM_VCS = 8,
    parameter logic [7:0] CFG_ID = 8'h77,
    parameter int unsigned PATCH_W = 352
) (
    // Flit started: control or data, its kind and SEQ, the SEQ injection
    input  logic                           i_ctrl,
    input  logic                           i_init,        // CK_INIT
    input  gys_pkg::ckind_e                i_kind,
    input  gys_pkg::seq_t                  i_seq,
    input  logic                           i_inj_seq,     // new flit sent with SEQ + 1
    // Fields carried: ACK, this end's credit counts, the link-init fields (a current CK_INIT
    // received, this end's epoch, the epoch of the last CK_INIT received and its valid flag)
    input  gys_pkg::seq_t                  i_local_ack,
    input  gys_pkg::credit_t [NUM_VCS-1:0] i_credit_cum,
    input  logic                           i_seen,
    input  logic             [        7:0] i_epoch,
    input  logic                           i_echo_valid,
    input  logic             [        7:0] i_echo,
    // Send-time bits, flit bits 0 to PATCH_W-1
    output logic             [PATCH_W-1:0] o_patch
);

  import gys_pkg::*;

  localparam int unsigned VCI_W = (NUM_VCS > 1) ? $clog2(NUM_VCS) : 1;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_VCS >= 1) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS))) begin : g_bad_param
    $error("gys_replay_patch: NUM_VCS must lie in 1..MAX_VCS");
  end
  if (!(PATCH_W == CTL_INIT_LSB + SLOT_W)) begin : g_bad_patch
    $error("gys_replay_patch: PATCH_W must cover the header, slot 0 and slot 1");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  init_fields_t tx_init;
  logic [VCI_W-1:0] seq_vc;
  logic [VCI_W-1:0] inj_seq_inc;  // the VC offset: one with the SEQ injection

  // Init fields sent.
  always_comb begin : c_tx_init
    tx_init            = '0;
    tx_init.seen       = i_seen;
    tx_init.epoch      = i_epoch;
    tx_init.cfg_id     = CFG_ID;
    tx_init.echo_valid = i_echo_valid;
    tx_init.echo       = i_echo;
  end

  // A data flit carries the CREDIT of VC (SEQ on the wire) mod NUM_VCS: with the SEQ injection
  // the wire SEQ is one more than the stored one, and so is the VC whose count it carries, or
  // the far end would add one VC's count to the next VC.
  assign inj_seq_inc = i_inj_seq ? VCI_W'(1) : '0;
  assign seq_vc = (NUM_VCS > 1) ? (i_seq[VCI_W-1:0] + inj_seq_inc) : '0;

  // Send-time bits: ACK and CREDIT for data flits, the whole content for control flits.
  always_comb begin : c_patch
    o_patch = '0;
    o_patch[ACK_LSB+:ACK_W] = i_local_ack;
    if (i_ctrl) begin
      o_patch[TYPE_LSB+:TYPE_W]   = FTYPE_CTRL;
      o_patch[CKIND_LSB+:CKIND_W] = i_kind;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        o_patch[ctl_credit_lsb(v)+:CREDIT_W] = i_credit_cum[v];
      end
      if (i_init) begin
        o_patch[CTL_INIT_LSB+:SLOT_W] = tx_init;
      end
    end else begin
      o_patch[CREDIT_LSB+:CREDIT_W] = i_credit_cum[seq_vc];
      // Injection: a new flit carries SEQ + 1 on the wire. The patch is XORed over the stored
      // SEQ and its CRC contribution is added, so the CRC covers the wrong header while the
      // replay buffer keeps the right one.
      if (i_inj_seq) begin
        o_patch[SEQ_LSB+:SEQ_W] = i_seq ^ (i_seq + seq_t'(1));
      end
    end
  end

endmodule
