// gys_rx_check_hdr: data-flit header checks and slot tags (combinational).
//
// Function:   from a data-flit header: the bad-slot-code rule of the flit format (a used slot
//             with VC >= NUM_VCS, a nonzero code at or beyond TYPE, POISON without EOM in slot
//             TYPE-1, a VC change between two slots of one message inside the flit), the slot
//             tag of every position (valid for slots below TYPE, EOM and VC from the code,
//             poison on slot TYPE-1 when POISON is set) and the number of output entries,
//             ceil(TYPE / SLOTS_PER_ROW). A message open at the end of a flit is not checked
//             against the next flit (the receive buffer's length rule covers it). FEC mode: a
//             data flit holds at most 14 slots, so TYPE 15 is a bad slot code as well (a
//             nonzero code of slot 14 with TYPE 14 or less already is one).
// Latency:    combinational.
// Handshakes: none.
module gys_rx_check_hdr #(
    parameter int unsigned ROW_W   = 512,
    parameter int unsigned NUM_VCS = 8
) (
    // Link mode: FEC on (at most SLOTS_PER_FLIT_FEC slots)
    input  logic                                                      i_fec_mode,
    // Header fields of a data flit
    input  gys_pkg::ftype_t                                           i_ftype,
    input  logic                                                      i_poison,
    input  gys_pkg::slot_code_t [        gys_pkg::SLOTS_PER_FLIT-1:0] i_slot_code,
    // Checks and tags
    output logic                                                      o_bad_slot,
    output gys_pkg::slot_tag_t  [gys_pkg::FLIT_W/gys_pkg::SLOT_W-1:0] o_tags,
    output logic                [$clog2(gys_pkg::FLIT_W/ROW_W+1)-1:0] o_num_ent
);

  import gys_pkg::*;

  localparam int unsigned ROWS_PER_FLIT = FLIT_W / ROW_W;
  localparam int unsigned ENT_CNT_W = $clog2(ROWS_PER_FLIT + 1);
  localparam int unsigned SLOTS_PER_ROW = ROW_W / SLOT_W;
  localparam int unsigned SPR_SHIFT = $clog2(SLOTS_PER_ROW);
  localparam int unsigned POSITIONS = FLIT_W / SLOT_W;

  typedef logic [ENT_CNT_W-1:0] ent_cnt_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  // The tags do not depend on the lane count: the cut-through entries take ROW_W up to 1024.
  if (!((ROW_W >= 128) && (ROW_W <= 1024) && ((FLIT_W % ROW_W) == 0))) begin : g_bad_param
    $error("gys_rx_check_hdr: ROW_W must divide the flit and lie in 128..1024");
  end
  if (!(gys_cfg_pkg::is_pow2(NUM_VCS) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS))) begin : g_bad_vcs
    $error("gys_rx_check_hdr: NUM_VCS must be a power of two up to MAX_VCS");
  end

  // ---------------------------------------------------------------------------------------
  // Slot-code checks and tags
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_check
    logic [SLOTS_PER_FLIT-1:0] used;
    logic bad;
    bad = 1'b0;
    for (int unsigned k = 0; k < SLOTS_PER_FLIT; k++) begin
      used[k] = (ftype_t'(k) < i_ftype);
    end
    for (int unsigned k = 0; k < SLOTS_PER_FLIT; k++) begin
      if (used[k] && (32'(i_slot_code[k].vc) >= NUM_VCS)) bad = 1'b1;
      if (!used[k] && (i_slot_code[k] != '0)) bad = 1'b1;
      if ((k + 1 < SLOTS_PER_FLIT) && used[k] && !i_slot_code[k].eom) begin
        if (used[k+1] && (i_slot_code[k+1].vc != i_slot_code[k].vc)) bad = 1'b1;
      end
      if (i_poison && (ftype_t'(k + 1) == i_ftype) && !i_slot_code[k].eom) begin
        bad = 1'b1;
      end
    end
    if (i_fec_mode && (i_ftype > ftype_t'(SLOTS_PER_FLIT_FEC))) bad = 1'b1;
    o_bad_slot = bad;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      o_tags[p] = '0;
      if (p < SLOTS_PER_FLIT) begin
        o_tags[p].valid  = used[p];
        o_tags[p].eom    = used[p] && i_slot_code[p].eom;
        o_tags[p].vc     = used[p] ? i_slot_code[p].vc : '0;
        o_tags[p].poison = i_poison && (ftype_t'(p + 1) == i_ftype);
      end
    end
  end

  // Entries with at least one valid slot: ceil(TYPE / SLOTS_PER_ROW).
  assign o_num_ent = ent_cnt_t'((32'(i_ftype) + SLOTS_PER_ROW - 1) >> SPR_SHIFT);

endmodule
