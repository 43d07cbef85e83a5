// lane_chan: block-level model of one physical lane in one direction. The sender pushes its
// 66-bit word (header bit 0 first) every lane cycle; the receiver, clocked by a recovered
// clock of the sender's frequency, pops one 66-bit word per cycle. The stream is shifted by a
// bit skew (whole words of delay plus a bit offset, so the receiver sees unaligned words),
// optionally complemented (inverted pair), with bit errors at a chosen position or at a rate,
// or replaced by random bits (a dead lane); a burst of bad sync headers (header bit 0 of the
// next words inverted); one word lost (a slip); every alignment marker made unrecognizable
// beyond the damaged-AM tolerance (am_drop: the sender marks the words that carry an AM
// block); wire bit errors in chosen AM words (am_q: one mask per AM word sent, in order); a
// silent far end: nothing delivered, receive valid low and the words of that time lost (mute),
// or every word a constant data block (stuck); a delay grown while running (add_delay).
class lane_chan;

  bit [65:0] q[$];  // words in flight, sender order
  bit [131:0] sh;  // the last two words taken, for the bit offset
  int unsigned off_bits;  // 0..65
  bit invert;
  bit dead;
  int unsigned err_ppm;  // bit errors per million words, at a random bit
  int flip_bit;  // one-shot: flip this bit (0..65) of the next data block, or -1
  int unsigned flip_kind;  // one-shot target: 0 next data block, 1 next control block, 2 any
  longint unsigned flips;  // bits flipped so far
  longint unsigned words_in;
  int unsigned flip_time_wait;  // sender words to wait before the one-shot applies
  int unsigned hdr_burst;  // words left whose sync header is made bad
  bit slip;  // one-shot: the next word is lost (the lane's blocks move one block earlier)
  bit am_drop;  // every AM word gets payload bits 0 to 2 inverted: the receiver sees no AM
  longint unsigned am_dropped;  // AM words spoiled so far
  // Wire bit errors for the next AM words: each AM word sent takes the next mask (bit 0 the
  // first header bit sent, bits 2 to 65 the scrambled payload) and has those bits inverted; a
  // zero mask leaves that AM alone. am_hit counts the words changed.
  bit [65:0] am_q[$];
  longint unsigned am_hit;
  bit mute;  // the receiver gets no word (receive valid low); the words in flight are lost
  bit stuck;  // every word sent is the same data block (valid header, constant payload)
  lane_ts2_edit ts2_edit;  // when set, re-encodes the sender's words (TS2 payload altered)

  function new();
    off_bits = 0;
    invert = 0;
    dead = 0;
    err_ppm = 0;
    flip_bit = -1;
    flip_kind = 0;
    flips = 0;
    words_in = 0;
    flip_time_wait = 0;
    hdr_burst = 0;
    slip = 0;
    am_drop = 0;
    am_dropped = 0;
    am_q.delete();
    am_hit = 0;
    mute = 0;
    stuck = 0;
    ts2_edit = null;
    sh = '0;
  endfunction

  // Empties the lane and sets a new skew: blocks whole words plus bits, random fill.
  function void restart(int unsigned skew_blocks, int unsigned skew_bits);
    q.delete();
    off_bits = skew_bits % WORD_BITS;
    for (int unsigned k = 0; k < skew_blocks; k++) q.push_back(rnd66());
  endfunction

  function bit [65:0] rnd66();
    return {lane_log::next(), 2'(lane_log::next())};
  endfunction

  // Sender side: the pre-edge PHY word of the sender's lane clock cycle; is_am when the word
  // carries an AM block.
  function void push(bit [1:0] hdr, bit [63:0] data, bit is_am = 0);
    bit [65:0] w;
    w = {data, hdr};
    words_in++;
    if (ts2_edit != null) w = ts2_edit.apply(w);
    if (dead) w = rnd66();
    if (stuck) w = {64'h0123_4567_89AB_CDEF, H_DATA};
    // Scrambled payload bits 0 to 2 inverted descramble to nine bit errors inside the block
    // (stream positions 0 to 2, 39 to 41 and 58 to 60), beyond the six of the damaged-AM
    // tolerance: the receiver takes the block as a bad control block, not as an AM.
    if (am_drop && is_am) begin
      w[4:2] = ~w[4:2];
      am_dropped++;
    end
    if (is_am && am_q.size() != 0) begin
      bit [65:0] m;
      m = am_q.pop_front();
      if (m != '0) begin
        w ^= m;
        am_hit++;
        for (int i = 0; i < int'(WORD_BITS); i++) flips += longint'(m[i]);
      end
    end
    if (flip_bit >= 0 && flip_time_wait == 0) begin
      // Headers are sent unscrambled, so the block class is visible on the wire.
      if ((flip_kind == 0 && hdr == H_DATA) || (flip_kind == 1 && hdr == H_CTRL) ||
          flip_kind == 2) begin
        w[flip_bit] = ~w[flip_bit];
        flips++;
        flip_bit = -1;
      end
    end else if (flip_time_wait > 0) begin
      flip_time_wait--;
    end
    if (hdr_burst > 0) begin
      w[0] = ~w[0];
      hdr_burst--;
      flips++;
    end
    if (err_ppm != 0 && lane_log::rnd(1_000_000) < err_ppm) begin
      w[lane_log::rnd(WORD_BITS)] ^= 1'b1;
      flips++;
    end
    if (invert) w = ~w;
    if (slip) begin
      slip = 0;
      return;
    end
    q.push_back(w);
  endfunction

  // Delay grown by n whole words while running: n data words (valid sync header, random
  // payload) go in behind the words in flight, so the lane keeps its block lock and its blocks
  // arrive n block times later from then on.
  function void add_delay(int unsigned n);
    bit [65:0] w;
    for (int unsigned k = 0; k < n; k++) begin
      w = {lane_log::next(), H_DATA};
      if (invert) w = ~w;
      q.push_back(w);
    end
  endfunction

  // Receiver side: returns 0 when nothing is in flight yet.
  function bit pop(output bit [1:0] hdr, output bit [63:0] data);
    bit [65:0] o;
    if (q.size() == 0 || mute) begin
      // Muted: the word due now is lost, so the lane keeps its delay.
      if (q.size() != 0) void'(q.pop_front());
      hdr  = '0;
      data = '0;
      return 0;
    end
    sh = {q.pop_front(), sh[131:66]};
    o = sh[(66-off_bits)+:66];
    hdr = o[1:0];
    data = o[65:2];
    return 1;
  endfunction

endclass
