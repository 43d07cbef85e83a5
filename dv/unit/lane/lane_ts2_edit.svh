// lane_ts2_edit: re-encoder of one lane model (lane_chan) that alters the TS blocks a lane
// carries (Lane format, Training sequences; Scrambler). Every sender word is descrambled, its
// payload altered when it is a TS control block, and scrambled again. The scrambler is
// self-synchronizing (s = d ^ s[-39] ^ s[-58]), so the receiver's descrambler, which runs on
// the re-scrambled stream, recovers the altered payload exactly; with the same start history
// on both sides and nothing altered, the output equals the input bit for bit. The alterations:
// with on, every second TS2 gets its logical lane number changed (bit 0 inverted), so no two
// TS2 in a row are identical and the receiver's numbering of the lane never completes; with
// spoil, every TS of any kind gets the lowest bit of its TS pattern inverted, so the receiver
// takes it as a control block of a TS type with a wrong pattern (a bad control block, not a
// TS) while the sync headers, and so the block lock, stay good.
class lane_ts2_edit;

  bit [57:0] hist_in;  // scrambled bits received, hist_in[k] k+1 payload bits ago
  bit [57:0] hist_out;  // scrambled bits sent on
  int unsigned bits_in;
  bit on;  // alter TS2 blocks
  bit spoil;  // spoil the pattern of every TS block
  bit toggle;
  longint unsigned edits;  // TS2 blocks altered
  longint unsigned spoiled;  // TS blocks spoiled

  function new();
    hist_in = '0;
    hist_out = '0;
    bits_in = 0;
    on = 0;
    spoil = 0;
    toggle = 0;
    edits = 0;
    spoiled = 0;
  endfunction

  // One 66-bit word {scrambled payload, sync header} in, the word to send on out.
  function bit [65:0] apply(bit [65:0] w);
    bit [63:0] d;
    bit [63:0] s;
    s = w[65:2];
    for (int i = 0; i < 64; i++) begin
      d[i] = s[i] ^ hist_in[38] ^ hist_in[57];
      hist_in = {hist_in[56:0], s[i]};
    end
    if (bits_in < 1000) bits_in += 64;
    if (on && bits_in >= 58 && w[1:0] == H_CTRL && d[7:0] == T_TS2) begin
      toggle = !toggle;
      if (toggle) begin
        d[8] = !d[8];  // logical lane bit 0 (lane format page, TS bits 11:8)
        edits++;
      end
    end
    if (spoil && bits_in >= 58 && w[1:0] == H_CTRL && is_ts_type(d[7:0])) begin
      d[54] = !d[54];  // TS pattern bit 0 (lane format page, TS bits 63:54)
      spoiled++;
    end
    for (int i = 0; i < 64; i++) begin
      s[i] = d[i] ^ hist_out[38] ^ hist_out[57];
      hist_out = {hist_out[56:0], s[i]};
    end
    return {s, w[1:0]};
  endfunction

endclass
