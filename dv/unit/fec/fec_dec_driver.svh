// fec_dec_driver: gys_mlane's side of the decoder. Sends the rows of queued line-form flits
// (no backpressure: a row is taken in the cycle it is valid), with a programmable number of
// idle cycles before a flit and between its rows (a narrower width delivers rows more slowly),
// and a flit cut short after a given number of rows (the next flit's first row follows).
class fec_dec_driver;

  // One flit to send.
  typedef struct {
    flit_t       line;
    int unsigned gap;   // idle cycles before the first row
    int unsigned pace;  // idle cycles between rows
    int unsigned cut;   // rows sent before the flit is abandoned; 0: sent whole
  } item_t;

  geom_t           g;
  item_t           q     [$];
  bit              active     = 1'b0;
  item_t           cur;
  int unsigned     row        = 0;
  int unsigned     wait_n     = 0;
  longint unsigned n_rows     = 0;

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
    wait_n = 0;
  endfunction

  function void push(flit_t line, int unsigned gap, int unsigned pace, int unsigned cut);
    item_t it;
    it.line = line;
    it.gap  = gap;
    it.pace = pace;
    it.cut  = cut;
    q.push_back(it);
  endfunction

  // Next cycle's receive inputs.
  function void drive(ref fec_in_t nx);
    nx.rx_valid = 1'b0;
    nx.rx_row   = '0;
    nx.rx_first = 1'b0;
    nx.rx_last  = 1'b0;
    if (!active) begin
      if (q.size() == 0) return;
      cur = q.pop_front();
      active = 1'b1;
      row = 0;
      wait_n = cur.gap;
    end
    if (wait_n > 0) begin
      wait_n--;
      return;
    end
    nx.rx_valid = 1'b1;
    nx.rx_row   = get_row(cur.line, row, g.row_w);
    nx.rx_first = row == 0;
    nx.rx_last  = row == g.rows - 1;
    n_rows++;
    row++;
    wait_n = cur.pace;
    if (row == g.rows || (cur.cut != 0 && row == cur.cut)) active = 1'b0;
  endfunction

endclass
