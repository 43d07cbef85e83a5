// link_l2c_mon: the lane-to-core FIFO and the intake of gys_rx_buf behind one receiving
// gys_rx_check, modelled from the specification, to check that the slot stream never fills the
// FIFO (cut-through page, "Sizing of the lane-to-core FIFO"; the receive buffer unit page,
// "Rollback sequence"). The bench drives i_slot_ready high; this model only judges the stream.
// * Clocks: lane 390.625 MHz (2,560 ps), core 500 MHz (2,000 ps), the core edges at a phase
//   set per run from its seed. An entry offered in lane cycle t is pushed at the lane edge
//   that ends t.
// * FIFO (gys_async_fifo, DEPTH 16, STAGES 2): each side's pointer register crosses through two
//   flops of the other clock; the write side's level counts the pops it has seen, the read
//   side pops only the pushes it has seen, one per core edge while the buffer is ready.
// * Buffer intake: one entry per core cycle. A bad verdict entry, or a tentative entry of the
//   other flit_tgl, with a flit open (a tentative entry taken since the last verdict) holds
//   o_slot_ready low in the core cycle after its pop and for 2 + max(n, 1) core cycles in all,
//   n the pages the open flit filled (per VC from its fill at the flit's first entry, SPR slots
//   a page), at most NUM_PAGES_FLIT; a bad verdict with no flit open costs nothing.
// Fails when an entry meets a full FIFO or the write-side level passes the bound set by the
// test (the FIFO depth unless a test sets the page's bound for its case).
class link_l2c_mon;

  localparam longint unsigned LANE_PS = 2560;
  localparam longint unsigned CORE_PS = 2000;
  localparam int unsigned DEPTH = 16;

  typedef struct {
    bit tent;
    bit vrd;
    bit good;
    bit tgl;
    int unsigned n[MAX_VCS];  // valid slots per VC
  } ent_t;

  geom_t g;
  string name;
  int unsigned pages_flit;  // NUM_PAGES_FLIT of the receive buffer unit page
  int unsigned bound;  // the write-side level may not pass this
  longint unsigned phase;  // first core edge after a lane edge, ps
  longint unsigned core_t;  // next core edge, ps (lane edge of cycle t at (t + 1) * LANE_PS)
  // FIFO
  longint unsigned wr, rd;
  longint unsigned wr_s0, wr_s1;  // read pointer as seen by the write side
  longint unsigned rd_s0, rd_s1;  // write pointer as seen by the read side
  ent_t fq[$];
  // Buffer intake
  bit open;
  bit tgl;
  int unsigned block;  // core edges left without a pop
  int unsigned fill[MAX_VCS];  // committed slots mod SPR
  int unsigned tcnt[MAX_VCS];  // tentative slots of the open flit
  // Figures
  int unsigned max_level;
  int unsigned n_rollback;
  int unsigned max_block;
  int unsigned n_entries;

  function new(geom_t g_i, string name_i);
    int unsigned sd;
    g = g_i;
    name = name_i;
    pages_flit = (15 + g.num_vcs * (g.spr - 1) + g.spr - 1) / g.spr;
    bound = DEPTH;
    // The core phase from the run's seed, without a draw from the bench's generator (so that
    // every other random choice of a run is as without this model).
    if (!$value$plusargs("seed=%d", sd)) sd = 1;
    phase  = (longint'(sd) * 64'd7919 + ((name == "A rx") ? 64'd0 : 64'd1237)) % CORE_PS;
    core_t = phase;
    reset(0);
    clear_counts();
  endfunction

  function void clear_counts();
    max_level  = 0;
    n_rollback = 0;
    max_block  = 0;
    n_entries  = 0;
  endfunction

  // Link reset of the receiving end: the FIFO and the buffer's open flit are cleared (the
  // buffer keeps what it committed, so the fills stay).
  function void reset(longint unsigned t);
    wr = 0;
    rd = 0;
    wr_s0 = 0;
    wr_s1 = 0;
    rd_s0 = 0;
    rd_s1 = 0;
    fq.delete();
    open  = 1'b0;
    tgl   = 1'b0;
    block = 0;
    for (int v = 0; v < MAX_VCS; v++) tcnt[v] = 0;
    while (core_t <= (t + 1) * LANE_PS) core_t += CORE_PS;
  endfunction

  function void rollback();
    int unsigned n;
    n = 0;
    for (int v = 0; v < int'(g.num_vcs); v++) begin
      n += (fill[v] + tcnt[v]) / g.spr;
      tcnt[v] = 0;
    end
    if (n > pages_flit) n = pages_flit;
    block = 2 + ((n > 1) ? n : 1);
    n_rollback++;
    if (block > max_block) max_block = block;
    open = 1'b0;
  endfunction

  // The entry popped at a core edge reaches the router.
  function void intake(ent_t e);
    if (!e.tent) begin
      for (int v = 0; v < int'(g.num_vcs); v++) fill[v] = (fill[v] + e.n[v]) % g.spr;
      return;
    end
    if (!e.vrd) begin
      if (open && e.tgl != tgl) rollback();
      open = 1'b1;
      tgl  = e.tgl;
      for (int v = 0; v < int'(g.num_vcs); v++) tcnt[v] += e.n[v];
      return;
    end
    if (open && e.tgl != tgl) rollback();
    if (!e.good) begin
      if (open) rollback();
    end else begin
      for (int v = 0; v < int'(g.num_vcs); v++) begin
        fill[v] = (fill[v] + tcnt[v] + e.n[v]) % g.spr;
        tcnt[v] = 0;
      end
    end
    open = 1'b0;
  endfunction

  function void core_edge();
    bit pop;
    pop = 1'b0;
    if (block > 0) block--;
    else if (rd_s1 > rd) pop = 1'b1;
    rd_s1 = rd_s0;
    rd_s0 = wr;
    if (pop) begin
      intake(fq.pop_front());
      rd++;
    end
  endfunction

  // Lane cycle t: the entry at the receive check's output (ctl: tentative, verdict, good,
  // flit_tgl).
  function void tick(longint unsigned t, bit valid, bit [3:0] ctl, bit [MAX_SPR-1:0][5:0] tag);
    longint unsigned edge_t;
    longint unsigned lvl;
    edge_t = (t + 1) * LANE_PS;
    while (core_t < edge_t) begin
      core_edge();
      core_t += CORE_PS;
    end
    lvl = wr - wr_s1;
    if (valid) begin
      ent_t e;
      {e.tent, e.vrd, e.good, e.tgl} = ctl;
      for (int v = 0; v < MAX_VCS; v++) e.n[v] = 0;
      for (int unsigned p = 0; p < g.spr; p++) if (tag[p][5]) e.n[int'(tag[p][2:0])]++;
      n_entries++;
      if (lvl >= DEPTH)
        link_log::fail($sformatf(
                       "%s: entry at cycle %0d meets a full lane-to-core FIFO (model)", name, t));
      fq.push_back(e);
      lvl++;
    end
    if (lvl > max_level) max_level = int'(lvl);
    if (lvl > bound)
      link_log::fail(
          $sformatf(
          "%s: lane-to-core FIFO level %0d at cycle %0d, bound %0d (model)", name, lvl, t, bound));
    wr_s1 = wr_s0;
    wr_s0 = rd;
    if (valid) wr++;
  endfunction

endclass
