// gys_rx_buf_egress: fetcher, slot queue, realigner and AXI4-Stream master of one VC.
//
// Function:   the fetcher copies the VC's slots, in order, into a slot queue of CAP slots:
//             written pages from the RAM, then the pending queue's head page and the partial
//             tail page straight from the stage's flops, each only with room in the queue. The
//             realigner forms beats of up to SPR slots at the queue head, ending at the first
//             slot that ends a message (every message starts at byte 0 of a beat), only while a
//             whole message is stored and with all the beat's slots in the queue. A rollback
//             (cut-through, i_trunc, to i_cp_seq) or the link-reset cut (both modes, i_cut, to
//             i_cut_seq) cuts the queue back; a begun message that loses slots ends with the
//             abort beat (TLAST, TUSER, TKEEP and TDATA zero). Unit page, Egress, Cut-through.
// Latency:    page read granted in cycle t: slots in the queue at t+2, beat valid at t+3.
//             Pending or staging copy in cycle t: beat valid at t+2. Cut-through: a TLAST beat
//             waiting for its commit is loaded at the edge of i_commit.
// Handshakes: o_rd_req/i_rd_gnt per page (request held until granted); o_pend_take pops the
//             pending queue (the bank writer skips the VC then); i_freeze stops every fetch.
//             AXI4-Stream master: payload held while o_tvalid && !i_tready; TKEEP all ones but
//             on the TLAST beat (whole 16-byte groups from byte 0); TUSER the poison on TLAST.
//             Registered, one cycle after the transfer: o_evt_msg_out, o_evt_abort, o_freed (a
//             beat's slots; cut-through: its message's, at the TLAST; and i_cut_len after a cut).
module gys_rx_buf_egress #(
    parameter int unsigned ROW_W = 512,
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned PAGE_W = 9,
    localparam int unsigned SPR = ROW_W / gys_pkg::SLOT_W,
    localparam int unsigned FILL_W = (SPR > 1) ? $clog2(SPR) : 1,
    localparam int unsigned CNT_W = $clog2(SPR + 1),
    localparam int unsigned SREC_W = gys_pkg::SLOT_W + 2,
    localparam int unsigned PREC_W = SPR * SREC_W,
    parameter int unsigned SEQ_W = 13,
    localparam int unsigned LEN_W = gys_pkg::MSG_SLOTS_W,
    // Slots freed in a cycle: a beat or a message, and an open message cut (four slots)
    localparam int unsigned FR_W = $clog2(
        ((SPR > gys_pkg::MSG_MAX_SLOTS) ? SPR : gys_pkg::MSG_MAX_SLOTS) + gys_pkg::MSG_MAX_SLOTS
    )
) (
    // Clock and reset
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Head queue of the VC's page list
    input  logic                             i_hq_valid,
    input  logic [   PAGE_W-1:0]             i_hq_page,
    output logic                             o_hq_pop,
    input  logic                             i_list_empty,
    // Page reads
    output logic                             o_rd_req,
    output logic [   PAGE_W-1:0]             o_rd_page,
    input  logic                             i_rd_gnt,
    input  logic [NUM_BANKS-1:0][PREC_W-1:0] i_rdata,
    // Partial tail page and pending full pages of the VC
    input  logic [      SPR-1:0][SREC_W-1:0] i_stg,
    input  logic [   FILL_W-1:0]             i_fill,
    input  logic                             i_pend_empty,
    input  logic [   PREC_W-1:0]             i_pend_data,
    output logic                             o_pend_take,
    // Message ends stored this cycle (tentative ones with i_ends_tent)
    input  logic [    CNT_W-1:0]             i_ends,
    input  logic                             i_ends_tent,
    // Cut-through: mode, commit, rollback (freeze, truncation edge, commit point of the VC:
    // slot count and fill at the open flit's first entry, tentative slots staged, slots staged)
    input  logic                             i_cut_thru,
    input  logic                             i_commit,
    input  logic                             i_freeze,
    input  logic                             i_trunc,
    input  logic [    SEQ_W-1:0]             i_cp_seq,
    input  logic [   FILL_W-1:0]             i_cp_fill,
    input  logic                             i_vt,
    input  logic [    SEQ_W-1:0]             i_seq,
    // Link-reset cut: truncation edge, slot count and fill at the VC's last message end, slots
    // of the open message removed
    input  logic                             i_cut,
    input  logic [    SEQ_W-1:0]             i_cut_seq,
    input  logic [   FILL_W-1:0]             i_cut_fill,
    input  logic [    LEN_W-1:0]             i_cut_len,
    // AXI4-Stream master
    output logic                             o_tvalid,
    input  logic                             i_tready,
    output logic [    ROW_W-1:0]             o_tdata,
    output logic [  ROW_W/8-1:0]             o_tkeep,
    output logic                             o_tlast,
    output logic                             o_tuser,
    // Counts and events (registered)
    output logic [     FR_W-1:0]             o_freed,
    output logic                             o_evt_msg_out,
    output logic                             o_evt_abort
);

  // ---------------------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned CAP_SF = 4 * SPR;  // slot queue: page in flight, page in use, margin
  // Cut-through also keeps the slots of the message being delivered: five slots beyond a beat.
  localparam int unsigned CAP = (CAP_SF > 8) ? CAP_SF : 8;
  localparam int unsigned PTR_W = $clog2(CAP);
  localparam int unsigned OCC_W = $clog2(CAP + 1);
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned MSG_W = 16;  // whole messages held, far above what fits
  localparam int unsigned GRP_BYTES = gys_pkg::SLOT_BYTES;

  typedef struct packed {
    logic                       poison;
    logic                       last;
    logic [gys_pkg::SLOT_W-1:0] data;
  } srec_t;

  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [OCC_W-1:0] occ_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [MSG_W-1:0] msg_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [FR_W-1:0] fr_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  localparam bit BANKS_POW2 = gys_cfg_pkg::is_pow2(NUM_BANKS);
  localparam bit PARAMS_OK = (SPR >= 1) && (SPR <= 8) && (SPR * gys_pkg::SLOT_W == ROW_W) &&
      BANKS_POW2 && (NUM_BANKS >= 2) && (PAGE_W > BANK_W) && gys_cfg_pkg::is_pow2(
      CAP
  ) && (SEQ_W > OCC_W + 1);

  if (!PARAMS_OK) begin : g_bad_param
    $error(
        "gys_rx_buf_egress: ROW_W must be a multiple of 128 up to 1024, NUM_BANKS a power of two"
    );
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  fill_t foff_r;  // slots of the head page already taken from staging
  fill_t foff_nxt;
  logic ret_r;  // a granted page read returns this cycle
  bank_t ret_bank_r;
  fill_t ret_skip_r;
  cnt_t ret_cnt_r;
  int unsigned room;
  int unsigned cap_eff;
  cnt_t rd_need;
  logic stg_go;
  logic pnd_go;  // copy of the pending head page
  srec_t [SPR-1:0] pnd;
  srec_t [SPR-1:0] stg;
  srec_t [SPR-1:0] page;
  srec_t [SPR-1:0] src;
  cnt_t push_cnt;
  cnt_t push_ret;  // slots of a page read returning now (the only push during a truncation)
  srec_t mem_r[CAP];
  ptr_t wp_r;
  ptr_t rp_r;
  occ_t occ_r;  // slots from the read pointer to the write pointer
  occ_t occ_nxt;
  occ_t hold_r;  // slots of the message being delivered below the read pointer
  occ_t hold_nxt;
  seq_t wseq_r;  // slots pushed since reset (the VC's slot count)
  seq_t wseq_nxt;
  msg_t msgs_r;  // whole messages stored and not yet loaded into a beat
  msg_t msgs_nxt;
  msg_t msgs_add;  // stored whole messages with this edge's committed ends
  msg_t msgs_add_m1;
  msg_t tends_r;  // message ends in tentative slots (cut-through)
  msg_t tends_nxt;
  msg_t ends_cmt;  // ends committed at this edge
  msg_t ends_tnt;
  logic ends_ok;  // the oldest stored end is committed
  srec_t [SPR-1:0] win;
  logic has_end;
  cnt_t len;
  logic end_poison;
  logic beat_ok;
  logic beat_ok_sf;
  logic beat_ok_ct;
  logic free_reg;  // the beat register can be loaded
  logic load;  // a beat of slots is loaded
  logic ab_load;  // the abort beat is loaded
  cnt_t pop_cnt;
  logic xfer;
  logic begun_r;  // a beat of the message being delivered is loaded
  logic begun_nxt;
  logic abort_r;  // the abort beat is due
  logic abort_nxt;
  logic ab_now;  // the truncation removes slots of a begun message
  logic trunc;  // rollback truncation or link-reset cut
  seq_t tseq;  // slot count the queue is cut back to
  fill_t tfill;  // fill of the restored tail page
  int excess;  // tentative slots in the queue at the truncation
  int ex_pos;
  int catch_up;  // slots of the restored tail page already held
  logic tvalid_r;
  logic [ROW_W-1:0] tdata_r;
  logic [ROW_W/8-1:0] tkeep_r;
  logic tlast_r;
  logic tuser_r;
  logic tabort_r;  // the beat in the register is the abort beat
  cnt_t tlen_r;
  fr_t tmsg_r;  // slots of the message a TLAST beat ends
  fr_t freed_r;
  logic msg_out_r;
  logic abort_evt_r;
  ptr_t wp_nxt;
  ptr_t rp_nxt;
  logic tvalid_nxt;
  logic [ROW_W-1:0] beat_data;
  logic [ROW_W/8-1:0] beat_keep;
  fr_t freed_nxt;
  logic msg_out_nxt;
  logic abort_evt_nxt;

  assign stg  = i_stg;
  assign pnd  = i_pend_data;
  assign page = i_rdata[ret_bank_r];
  assign xfer = tvalid_r && i_tready;

  // ---------------------------------------------------------------------------------------
  // Fetcher: page reads and staging copies (none while a rollback runs)
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_room
    cap_eff = i_cut_thru ? CAP : CAP_SF;
    room    = cap_eff - int'(occ_r) - int'(hold_r) - (ret_r ? int'(ret_cnt_r) : 0);
    rd_need = cnt_t'(SPR - int'(foff_r));
  end

  assign o_rd_req = i_hq_valid && (room >= int'(rd_need)) && !i_freeze;
  assign o_rd_page = i_hq_page;
  assign o_hq_pop = i_rd_gnt;

  // A pending page is copied once no written page is left and no read is out (every earlier
  // slot is in the queue); the bank writer then skips the VC, so the page is never written.
  assign pnd_go = i_list_empty && !i_pend_empty && !ret_r && (room >= int'(rd_need)) && !i_freeze;
  assign o_pend_take = pnd_go;

  // The staging copy waits for every earlier slot: no written or pending page, no read out.
  assign stg_go = i_list_empty && i_pend_empty && !ret_r && (foff_r < i_fill) &&
      (room >= (int'(i_fill) - int'(foff_r))) && !i_freeze;

  // ---------------------------------------------------------------------------------------
  // Rollback truncation (cut-through). The tentative slots are the youngest of the VC: those
  // in the queue (pushed at or above the commit point, the read returning now included) are
  // cut off at the write pointer. The restored tail page starts at i_cp_seq - i_cp_fill; the
  // slots of it the queue then holds are the fetch offset. If the truncation removes slots of
  // the message whose first beat is loaded (its end not committed), the read pointer goes
  // back to that message's first slot and the abort beat is due.
  // ---------------------------------------------------------------------------------------
  // The link-reset cut does the same at the last message end: the message being delivered
  // (begun, no whole message before it) is the open one, so its kept slots are above that end
  // and go with the rest, after the abort beat, instead of being sent again.
  // Timing: a truncation comes only with i_freeze (both sequencers are busy in their truncation
  // cycle), so no page read is granted and no pending or staging copy is made in it; the only
  // push is a read granted in the cycle before, whose count is registered. The truncation
  // arithmetic takes that count (push_ret), not push_cnt, which comes from the room check.
  assign push_ret = ret_r ? ret_cnt_r : '0;

  always_comb begin : c_trunc
    seq_t d;
    seq_t c;
    trunc    = i_trunc || i_cut;
    tseq     = i_cut ? i_cut_seq : i_cp_seq;
    tfill    = i_cut ? i_cut_fill : i_cp_fill;
    d        = wseq_r + seq_t'(push_ret) - tseq;
    excess   = int'($signed(d));
    ex_pos   = (excess > 0) ? excess : 0;
    c        = wseq_r + seq_t'(push_ret) - seq_t'(ex_pos) - (tseq - seq_t'(tfill));
    catch_up = int'($signed(c));
    ab_now   = begun_r && !abort_r && (msgs_r == '0) && ((i_trunc && i_vt) || i_cut);
  end

  always_comb begin : c_foff
    foff_nxt = foff_r;
    if (trunc) begin
      if (catch_up >= 0) begin
        foff_nxt = fill_t'(catch_up);
      end
    end else if (i_rd_gnt || pnd_go) begin
      foff_nxt = '0;
    end else if (stg_go) begin
      foff_nxt = i_fill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      foff_r <= '0;
      ret_r  <= 1'b0;
    end else begin
      foff_r <= foff_nxt;
      ret_r  <= i_rd_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_bank_r <= '0;
      ret_skip_r <= '0;
      ret_cnt_r  <= '0;
    end else if (i_rd_gnt) begin
      ret_bank_r <= bank_t'(i_hq_page[BANK_W-1:0]);
      ret_skip_r <= foff_r;
      ret_cnt_r  <= rd_need;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Slot queue push: slots shifted down by the skip
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_src
    src      = '0;
    push_cnt = '0;
    if (ret_r) begin
      push_cnt = ret_cnt_r;
      for (int unsigned i = 0; i < SPR; i++) begin
        if (i + int'(ret_skip_r) < SPR) src[i] = page[i+int'(ret_skip_r)];
      end
    end else if (pnd_go) begin
      push_cnt = rd_need;
      for (int unsigned i = 0; i < SPR; i++) begin
        if (i + int'(foff_r) < SPR) src[i] = pnd[i+int'(foff_r)];
      end
    end else if (stg_go) begin
      push_cnt = cnt_t'(int'(i_fill) - int'(foff_r));
      for (int unsigned i = 0; i < SPR; i++) begin
        if (i + int'(foff_r) < SPR) src[i] = stg[i+int'(foff_r)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < CAP; j++) begin
      ptr_t d;
      d = ptr_t'(j) - wp_r;
      if (int'(d) < int'(push_cnt)) begin
        mem_r[j] <= src[d];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Realigner: the beat at the queue head
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_win
    for (int unsigned i = 0; i < SPR; i++) begin
      win[i] = mem_r[rp_r+ptr_t'(i)];
    end
  end

  // Message ends: committed ones count at once; tentative ones wait for the commit, which
  // also makes a TLAST beat waiting for it eligible in the same cycle.
  always_comb begin : c_ends
    ends_tnt = i_ends_tent ? msg_t'(i_ends) : '0;
    ends_cmt = i_ends_tent ? '0 : msg_t'(i_ends);
    if (i_commit) begin
      ends_cmt = ends_cmt + tends_r + ends_tnt;
    end
    ends_ok = (msgs_r != '0) || (i_commit && ((tends_r != '0) || (ends_tnt != '0)));
  end

  always_comb begin : c_beat
    has_end    = 1'b0;
    len        = cnt_t'(SPR);
    end_poison = 1'b0;
    for (int unsigned i = 0; i < SPR; i++) begin
      if (!has_end && (i < int'(occ_r)) && win[i].last) begin
        has_end    = 1'b1;
        len        = cnt_t'(i + 1);
        end_poison = win[i].poison;
      end
    end
    beat_ok_sf = (msgs_r != '0) && (has_end || (int'(occ_r) >= SPR)) && !i_cut;
    beat_ok_ct = !abort_r && !trunc && (has_end ? ends_ok : (int'(occ_r) >= SPR));
    beat_ok    = i_cut_thru ? beat_ok_ct : beat_ok_sf;
    free_reg   = !tvalid_r || i_tready;
    ab_load    = abort_r && free_reg;
    load       = beat_ok && free_reg;
    pop_cnt    = load ? len : '0;
  end

  // The committed ends are added before the beat decision is known; the beat's end only
  // selects between the two sums.
  always_comb begin : c_msgs
    msgs_add    = msgs_r + ends_cmt;
    msgs_add_m1 = msgs_add - msg_t'(1);
    msgs_nxt    = (load && has_end) ? msgs_add_m1 : msgs_add;
  end

  always_comb begin : c_occ
    occ_nxt   = occ_t'(int'(occ_r) + int'(push_cnt) - int'(pop_cnt));
    hold_nxt  = hold_r;
    tends_nxt = (i_commit || i_trunc) ? '0 : tends_r + ends_tnt;
    wp_nxt    = wp_r + ptr_t'(push_cnt);
    rp_nxt    = rp_r + ptr_t'(pop_cnt);
    wseq_nxt  = wseq_r + seq_t'(push_cnt);
    begun_nxt = begun_r;
    abort_nxt = abort_r;
    if (i_cut_thru && load) begin
      hold_nxt  = has_end ? '0 : occ_t'(int'(hold_r) + int'(len));
      begun_nxt = !has_end;
    end
    if (ab_load) begin
      abort_nxt = 1'b0;
      begun_nxt = 1'b0;
    end
    if (trunc) begin
      wp_nxt   = wp_r + ptr_t'(push_ret) - ptr_t'(ex_pos);
      wseq_nxt = wseq_r + seq_t'(push_ret) - seq_t'(ex_pos);
      if (ab_now) begin
        rp_nxt    = rp_r - ptr_t'(hold_r);
        occ_nxt   = occ_t'(int'(hold_r) + int'(occ_r) + int'(push_ret) - ex_pos);
        hold_nxt  = '0;
        abort_nxt = 1'b1;
      end else begin
        occ_nxt = occ_t'(int'(occ_r) + int'(push_ret) - ex_pos);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wp_r    <= '0;
      rp_r    <= '0;
      occ_r   <= '0;
      hold_r  <= '0;
      wseq_r  <= '0;
      msgs_r  <= '0;
      tends_r <= '0;
      begun_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      wp_r    <= wp_nxt;
      rp_r    <= rp_nxt;
      occ_r   <= occ_nxt;
      hold_r  <= hold_nxt;
      wseq_r  <= wseq_nxt;
      msgs_r  <= msgs_nxt;
      tends_r <= tends_nxt;
      begun_r <= begun_nxt;
      abort_r <= abort_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output beat register
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_beat_reg
    tvalid_nxt = tvalid_r;
    if (load || ab_load) begin
      tvalid_nxt = 1'b1;
    end else if (xfer) begin
      tvalid_nxt = 1'b0;
    end
    for (int unsigned i = 0; i < SPR; i++) begin
      beat_data[i*gys_pkg::SLOT_W+:gys_pkg::SLOT_W] = (i < int'(len)) ? win[i].data : '0;
      beat_keep[i*GRP_BYTES+:GRP_BYTES]             = (i < int'(len)) ? '1 : '0;
    end
    // Store-and-forward frees each beat's slots; cut-through a message's slots at its good
    // TLAST beat; the abort beat frees nothing; a cut frees the open message's slots.
    if (i_cut_thru) begin
      freed_nxt = (xfer && tlast_r && !tabort_r) ? tmsg_r : '0;
    end else begin
      freed_nxt = xfer ? fr_t'(tlen_r) : '0;
    end
    if (i_cut) begin
      freed_nxt = freed_nxt + fr_t'(i_cut_len);
    end
    msg_out_nxt   = xfer && tlast_r && !tabort_r;
    abort_evt_nxt = xfer && tabort_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
    end else begin
      tvalid_r <= tvalid_nxt;
    end
  end

  // Beat control (TKEEP, TLAST, TUSER, length): reset, so every control output is known from
  // the reset on; TDATA is datapath, loaded with the beat.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tkeep_r  <= '0;
      tlast_r  <= 1'b0;
      tuser_r  <= 1'b0;
      tabort_r <= 1'b0;
      tlen_r   <= '0;
      tmsg_r   <= '0;
    end else if (ab_load) begin
      tkeep_r  <= '0;
      tlast_r  <= 1'b1;
      tuser_r  <= 1'b1;
      tabort_r <= 1'b1;
      tlen_r   <= '0;
      tmsg_r   <= '0;
    end else if (load) begin
      tkeep_r  <= beat_keep;
      tlast_r  <= has_end;
      tuser_r  <= has_end && end_poison;
      tabort_r <= 1'b0;
      tlen_r   <= len;
      tmsg_r   <= fr_t'(int'(hold_r) + int'(len));
    end
  end

  always_ff @(posedge i_clk) begin
    if (ab_load) begin
      tdata_r <= '0;
    end else if (load) begin
      tdata_r <= beat_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r     <= '0;
      msg_out_r   <= 1'b0;
      abort_evt_r <= 1'b0;
    end else begin
      freed_r     <= freed_nxt;
      msg_out_r   <= msg_out_nxt;
      abort_evt_r <= abort_evt_nxt;
    end
  end

  // TVALID is also masked by the reset itself, so it is low in every cycle the reset is
  // asserted, including the cycles before the first reset edge has cleared tvalid_r.
  assign o_tvalid      = tvalid_r && i_rst_n;
  assign o_tdata       = tdata_r;
  assign o_tkeep       = tkeep_r;
  assign o_tlast       = tlast_r;
  assign o_tuser       = tuser_r;
  assign o_freed       = freed_r;
  assign o_evt_msg_out = msg_out_r;
  assign o_evt_abort   = abort_evt_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_axi_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tvalid_r && !i_tready |=> tvalid_r && $stable(
      {tdata_r, tkeep_r, tlast_r, tuser_r}
  ))
  else $error("gys_rx_buf_egress: beat changed before its transfer");

  a_occ_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(occ_r) + int'(hold_r) + int'(push_cnt) <= cap_eff)
  else $error("gys_rx_buf_egress: slot queue overflow");

  a_pop_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(pop_cnt) <= int'(occ_r))
  else $error("gys_rx_buf_egress: slot queue underflow");

  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_gnt |-> o_rd_req)
  else $error("gys_rx_buf_egress: read grant without a request");

  // A request is held until granted, but for a rollback, which stops every fetch.
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req && !i_rd_gnt |=> (o_rd_req && $stable(
      o_rd_page
  )) || i_freeze)
  else $error("gys_rx_buf_egress: read request dropped before its grant");

  a_fetch_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {stg_go, pnd_go, ret_r || i_rd_gnt}
  ))
  else $error("gys_rx_buf_egress: two fetch sources in one cycle");

  a_msgs_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && has_end |-> ends_ok)
  else $error("gys_rx_buf_egress: message end without a stored message");

  a_keep_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tvalid_r && !tlast_r |-> (tkeep_r == '1))
  else $error("gys_rx_buf_egress: partial TKEEP on a beat that is not the last");

  a_user_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tvalid_r && tuser_r |-> tlast_r)
  else $error("gys_rx_buf_egress: TUSER on a beat that is not the last");

  // Cut-through rules. sent_r: a beat of the message being delivered has transferred.
  logic sent_r;
  seq_t tend_seq_r;  // slot count of the end slot of the TLAST beat in the register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= 1'b0;
    end else if (xfer) begin
      sent_r <= !tlast_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      tend_seq_r <= wseq_r - seq_t'(occ_r) + seq_t'(len) - seq_t'(1);
    end
  end

  // No TLAST beat (but the abort beat) leaves while its end slot, and so any slot of its
  // message, is tentative: at or above the commit point while tentative slots are staged.
  a_ct_tlast_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cut_thru && xfer && tlast_r && !tabort_r && i_vt |-> $signed(
      tend_seq_r - i_cp_seq
  ) < 0)
  else $error("gys_rx_buf_egress: TLAST beat of a message with a tentative slot");

  // The abort beat comes only for a message whose first beat has transferred (a beat presented
  // at the rollback transfers first).
  a_ct_abort_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ab_load |-> sent_r || (xfer && !tlast_r))
  else $error("gys_rx_buf_egress: abort beat with no beat of its message transferred");

  a_ct_abort_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tvalid_r && tabort_r |-> tlast_r && tuser_r && (tkeep_r == '0) && (tdata_r == '0))
  else $error("gys_rx_buf_egress: malformed abort beat");

  // Slots of an incomplete message are never released: in cut-through nothing is freed but
  // at a good TLAST transfer, and the queue never overwrites a kept slot (a_occ_range).
  a_ct_freed_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cut_thru && (freed_nxt != '0) |-> (xfer && tlast_r && !tabort_r) || i_cut)
  else $error("gys_rx_buf_egress: slots freed before their message's good TLAST beat");

  // A cut comes with no rollback and no tentative slot; a begun message it finds is the open one.
  a_cut_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cut |-> !i_trunc && !i_vt && !(begun_r && !abort_r && (msgs_r == '0) && (i_cut_len == '0)))
  else $error("gys_rx_buf_egress: cut with a rollback, or a begun message and no open one");

  // The truncation never removes a popped slot but of a begun message, and the staging slots
  // the queue holds never exceed the restored fill.
  a_ct_trunc_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trunc && !ab_now |-> ex_pos <= int'(occ_r) + int'(push_cnt))
  else $error("gys_rx_buf_egress: rollback removes slots already in a beat");

  a_ct_trunc_foff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trunc |-> catch_up <= int'(tfill))
  else $error("gys_rx_buf_egress: fetch offset beyond the restored tail page");

  // A cut removes exactly the open message: its slots in the queue (kept ones included) and
  // those still to come, and never a slot of a whole message.
  a_cut_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut |-> ex_pos <= int'(i_cut_len))
  else $error("gys_rx_buf_egress: cut removes more slots than the open message holds");

  // The truncation arithmetic takes the returning read as the cycle's only push.
  a_trunc_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trunc |-> i_freeze && !pnd_go && !stg_go && (push_cnt == push_ret))
  else $error("gys_rx_buf_egress: truncation without the fetch stopped");

  a_ct_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_freeze |-> !o_rd_req && !pnd_go && !stg_go)
  else $error("gys_rx_buf_egress: fetch during a rollback");

  // The queue never runs ahead of the slots staged.
  a_ct_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $signed(i_seq - wseq_r) >= 0)
  else $error("gys_rx_buf_egress: more slots fetched than staged");
`endif

endmodule
