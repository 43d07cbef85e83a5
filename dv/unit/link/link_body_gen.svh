// link_body_gen: flit-body source standing in for the packer and the core-to-lane FIFO of one
// end. It builds valid data-flit bodies by the flit format page: TYPE slots used, messages of
// 1 to 5 slots of one VC kept whole in one stream (a message may continue in the next flit),
// EOM on the last slot of each message, POISON only on a flit whose last slot ends a poisoned
// message (the flit closes right after it), unused slots and slot codes zero, SEQ, ACK, CREDIT
// and CRC zero. Bodies go out as ROWS_PER_FLIT rows under valid/ready (AXI rules: valid and
// data held until taken), with optional idle cycles between rows.
class link_body_gen;

  geom_t       g;
  int unsigned end_id;

  // Load knobs
  bit          full_load       = 1'b0;  // a body always offered
  int unsigned p_start         = 300;  // per mille per idle cycle, when not at full load
  int unsigned p_bubble        = 0;  // per mille per row, idle cycle before a row
  int unsigned p_close         = 150;  // per mille per message boundary, flit closes early
  int unsigned p_poison        = 40;  // per mille per message
  int unsigned budget          = 0;  // bodies still to send
  int unsigned max_slots       = 15;  // slots of a full flit (14 in FEC mode)
  int unsigned force15         = 0;  // bodies still to build with all 15 slots used

  // Drive state
  bit          drv_valid       = 1'b0;
  row_t        drv_data        = '0;
  bit          drv_last        = 1'b0;
  flit_t       cur;
  bit          have            = 1'b0;
  int unsigned row             = 0;
  bit          mid_body        = 1'b0;  // some rows of cur taken

  // Message stream state
  int unsigned open_vc         = 0;
  int unsigned open_left       = 0;
  bit          open_poison     = 1'b0;
  int unsigned flit_serial     = 0;
  int unsigned slot_serial     = 0;

  // Bodies fully taken by the replay unit, in order
  flit_t       done_q     [$];
  int unsigned n_taken         = 0;

  function new(geom_t g_i, int unsigned end_i);
    g = g_i;
    end_id = end_i;
  endfunction

  function bit idle();
    return !have && (budget == 0);
  endfunction

  // Builds the next body from the message stream.
  function flit_t build();
    flit_t               f;
    int unsigned         k;
    bit                  close;
    bit                  poison;
    bit          [127:0] d;
    bit                  full15;
    f = '0;
    k = 0;
    close = 1'b0;
    poison = 1'b0;
    // A forced TYPE 15 body: no early or poisoned close.
    full15 = (force15 > 0);
    if (full15) open_poison = 1'b0;
    while (!close) begin
      if (open_left == 0) begin
        // Message boundary: close early, or start the next message.
        if ((k > 0) && !full15 && link_log::chance(p_close)) begin
          close = 1'b1;
          continue;
        end
        open_vc = link_log::rnd(g.num_vcs);
        open_left = link_log::range(1, 5);
        open_poison = !full15 && link_log::chance(p_poison);
      end
      d = {
        32'(link_log::next()),
        32'(link_log::next()),
        16'(slot_serial),
        16'(flit_serial),
        8'(end_id),
        24'h5A5A5A
      };
      f[96+128*k+:128] = d;
      f[36+4*k+:4] = {open_left == 1, 3'(open_vc)};
      slot_serial++;
      open_left--;
      k++;
      if ((open_left == 0) && open_poison) begin
        poison = 1'b1;
        close  = 1'b1;
      end
      if (k == (full15 ? 15 : max_slots)) close = 1'b1;
    end
    if (full15) force15--;
    f[3:0] = 4'(k);
    f[4]   = poison;
    flit_serial++;
    return f;
  endfunction

  // One cycle: ready is the sampled o_body_ready of the cycle that ended.
  function void tick(bit ready);
    if (drv_valid && ready) begin
      row++;
      mid_body = 1'b1;
      if (row == g.rows) begin
        done_q.push_back(cur);
        n_taken++;
        have = 1'b0;
        mid_body = 1'b0;
      end
    end
    if (drv_valid && !ready) return;  // hold valid and data until taken
    if (!have && (budget > 0) && (full_load || link_log::chance(p_start))) begin
      cur  = build();
      have = 1'b1;
      row  = 0;
      budget--;
    end
    drv_valid = have && (full_load || !link_log::chance(p_bubble));
    drv_data  = have ? f_row(cur, row, g.row_w) : '0;
    drv_last  = have && (row == g.rows - 1);
  endfunction

  // Link reset: the packer and the FIFO are cleared; a body in transfer is lost.
  function void reset();
    have = 1'b0;
    mid_body = 1'b0;
    drv_valid = 1'b0;
    drv_last = 1'b0;
    open_left = 0;
    done_q.delete();
  endfunction

endclass
