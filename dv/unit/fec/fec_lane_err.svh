// fec_lane_err: wire errors on one lane and what the receive descrambler makes of them (Forward
// error correction, "Which errors are corrected"). The lane's payload stream is modelled as the
// lane's blocks of consecutive flits (block j = l, l + W, ... of each flit at width W), with
// optional filler blocks (SKIP or AM) between any two blocks; a wrong wire bit at payload
// position q gives wrong descrambled bits at q, q + 39 and q + 58; a wrong bit that lands in a
// filler block is dropped, the others are XORed into the flits' line forms.
class fec_lane_err;

  localparam int unsigned BLOCK_BITS = 64;
  localparam int unsigned TAP1 = 39;
  localparam int unsigned TAP2 = 58;
  localparam int FILLER = -1;

  int unsigned lanes;
  int unsigned lane;
  int unsigned nflits;
  int          blk_flit [$];  // flit of each stream block, FILLER for SKIP or AM
  int unsigned blk_idx  [$];  // block of the flit (0 to 31)
  int unsigned first_blk[$];  // stream block of each flit's first block on the lane

  // Stream of nflits flits on lane lane_i of lanes_i, a filler before any block with
  // probability p_fill per mille.
  function void build(int unsigned lanes_i, int unsigned lane_i, int unsigned nflits_i,
                      int unsigned p_fill);
    lanes  = lanes_i;
    lane   = lane_i;
    nflits = nflits_i;
    blk_flit.delete();
    blk_idx.delete();
    first_blk.delete();
    for (int unsigned f = 0; f < nflits; f++) begin
      for (int unsigned k = 0; k < FLIT_BLOCKS / lanes; k++) begin
        if (fec_log::chance(p_fill)) begin
          blk_flit.push_back(FILLER);
          blk_idx.push_back(0);
        end
        if (k == 0) first_blk.push_back(blk_flit.size());
        blk_flit.push_back(int'(f));
        blk_idx.push_back(lane + lanes * k);
      end
    end
  endfunction

  function int unsigned stream_bits();
    return BLOCK_BITS * blk_flit.size();
  endfunction

  // Stream bit of bit b of flit f's lane part (b counts the lane's payload bits of the flit).
  function int unsigned stream_pos(int unsigned f, int unsigned b);
    int unsigned k;
    int unsigned s;
    k = b / BLOCK_BITS;
    s = first_blk[f];
    // walk k flit blocks from the flit's first, skipping fillers
    while (k > 0) begin
      s++;
      if (blk_flit[s] != FILLER) k--;
    end
    return BLOCK_BITS * s + b % BLOCK_BITS;
  endfunction

  // Flit of stream bit p (FILLER for a filler block) and its flit bit.
  function int flit_of(int unsigned p, output int unsigned fbit);
    int unsigned s;
    s = p / BLOCK_BITS;
    fbit = BLOCK_BITS * blk_idx[s] + p % BLOCK_BITS;
    return blk_flit[s];
  endfunction

  // Applies the wire pattern (bit i of pat wrong at q + i, i < len) to the flits, multiplied
  // by the descrambler; bits past the modelled stream are dropped (the caller keeps q low
  // enough that none is).
  function void apply(int unsigned q, bit [31:0] pat, int unsigned len, ref flit_t f[$]);
    bit          d    [$];
    int unsigned fbit;
    int          fl;
    int unsigned n;
    n = stream_bits();
    for (int unsigned i = 0; i < n; i++) d.push_back(1'b0);
    for (int unsigned i = 0; i < len; i++) begin
      if (!pat[i]) continue;
      if (q + i < n) d[q+i] ^= 1'b1;
      if (q + i + TAP1 < n) d[q+i+TAP1] ^= 1'b1;
      if (q + i + TAP2 < n) d[q+i+TAP2] ^= 1'b1;
    end
    for (int unsigned p = 0; p < n; p++) begin
      if (!d[p]) continue;
      fl = flit_of(p, fbit);
      if (fl != FILLER) f[fl][fbit] ^= 1'b1;
    end
  endfunction

  // The specification's uncorrectable case of a full 16-bit burst starting at bit 7 of a
  // stream byte a: codeword of a has the wrong stream bytes a, a+2, a+6, a+8, a+10; true when
  // all five lie in one flit (none in a filler or another flit).
  function bit r7_all_in_flit(int unsigned q);
    int unsigned a;
    int unsigned fbit;
    int          fl0;
    int          fl;
    int unsigned offs [5] = '{0, 2, 6, 8, 10};
    a   = q / 8;
    fl0 = flit_of(8 * a, fbit);
    if (fl0 == FILLER) return 1'b0;
    foreach (offs[i]) begin
      if (8 * (a + offs[i]) >= stream_bits()) return 1'b0;
      fl = flit_of(8 * (a + offs[i]), fbit);
      if (fl != fl0) return 1'b0;
    end
    return 1'b1;
  endfunction

endclass
