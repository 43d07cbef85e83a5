// lane_scr_ref: bit-serial reference of the x^58 + x^39 + 1 self-synchronizing scrambler
// (Lane format, Scrambler). Payload bit d in sending order becomes s = d ^ s[-39] ^ s[-58],
// s[-n] the scrambled bit sent n payload bits earlier. The descrambler applies the same
// relation to the received bits and is right 58 bits after any start.
class lane_scr_ref;

  bit [57:0] hist;  // hist[k] is the scrambled bit sent k+1 payload bits ago
  int unsigned bits_seen;

  function new();
    hist = '0;
    bits_seen = 0;
  endfunction

  function void restart();
    bits_seen = 0;
  endfunction

  // Starts from a known state: the 58 bits sent before the next word are all ones (the
  // transmit scrambler's reset state, gys_pcs unit page), so the next word descrambles exactly.
  function void seed_ones();
    hist = '1;
    bits_seen = 58;
  endfunction

  // True once the history holds 58 received bits, so descrambled output is exact.
  function bit synced();
    return bits_seen >= 58;
  endfunction

  function bit [63:0] descramble(bit [63:0] s);
    bit [63:0] d;
    for (int i = 0; i < 64; i++) begin
      d[i] = s[i] ^ hist[38] ^ hist[57];
      hist = {hist[56:0], s[i]};
    end
    if (bits_seen < 1000) bits_seen += 64;
    return d;
  endfunction

endclass
