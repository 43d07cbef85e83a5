// fec_enc_driver: gys_replay's side of the encoder. Offers the rows of queued framer-form flits
// under valid/ready (a row stays offered with its data until o_tx_ready takes it), the rows of
// a flit back to back, an optional gap between flits; and gys_mlane's pull (i_tx_ready), high
// with probability p_ready per mille each cycle.
class fec_enc_driver;

  geom_t g;
  flit_t q[$];  // flits still to offer
  int unsigned p_gap = 0;  // per mille: an idle cycle before a flit's first row
  int unsigned p_ready = 1000;
  bit hold = 1'b0;  // no new flit is started
  bit active = 1'b0;  // a flit is being offered
  flit_t cur;
  int unsigned row = 0;
  longint unsigned n_taken = 0;  // rows taken by the encoder

  function new(geom_t g_i);
    g = g_i;
  endfunction

  function bit idle();
    return !active && q.size() == 0;
  endfunction

  function void flush();
    q.delete();
    active = 1'b0;
    row = 0;
  endfunction

  // Next cycle's inputs, after the edge at which o_tx_ready and the applied inputs were cur_in.
  function void drive(fec_in_t cur_in, fec_out_t o, ref fec_in_t nx);
    if (cur_in.rst_n && cur_in.tx_valid && o.tx_ready) begin
      n_taken++;
      if (row == g.rows - 1) begin
        active = 1'b0;
        row = 0;
      end else begin
        row++;
      end
    end
    if (!active && !hold && q.size() > 0 && !fec_log::chance(p_gap)) begin
      cur = q.pop_front();
      active = 1'b1;
      row = 0;
    end
    nx.tx_valid = active;
    nx.tx_row   = active ? get_row(cur, row, g.row_w) : '0;
    nx.tx_first = active && row == 0;
    nx.tx_last  = active && row == g.rows - 1;
    nx.tx_ready = fec_log::chance(p_ready);
  endfunction

endclass
