// sb_pkt: packet fields and CRC-16 of the sideband, written from the unit page (Packet format,
// CRC): 64 bits sent most significant first, [63:60] type, [59:57] sequence number, [56:54]
// acknowledge, [53:16] payload, [15:0] CRC-16-CCITT, polynomial 0x1021, preset 0xFFFF, no
// final XOR, over bits [63:16]. Types 4..15 are sequenced.
class sb_pkt;
  static function bit [15:0] crc16(bit [47:0] body);
    bit [15:0] c;
    c = 16'hFFFF;
    for (int i = 47; i >= 0; i--) begin
      bit fb;
      fb = c[15] ^ body[i];
      c  = {c[14:0], 1'b0};
      if (fb) c ^= 16'h1021;
    end
    return c;
  endfunction

  // The worked examples of the unit page (CRC section).
  static function bit self_check();
    return crc16(48'h1234_5678_9ABC) == 16'hA840 && crc16(48'h0) == 16'h0E10 &&
        crc16(48'h1000_0000_0001) == 16'h04B5;
  endfunction

  static function int unsigned ptype(bit [47:0] b);
    return int'(b[47:44]);
  endfunction

  static function int unsigned seq(bit [47:0] b);
    return int'(b[43:41]);
  endfunction

  static function int unsigned ack(bit [47:0] b);
    return int'(b[40:38]);
  endfunction

  static function bit [37:0] pay(bit [47:0] b);
    return b[37:0];
  endfunction

  static function bit sequenced(bit [47:0] b);
    return ptype(b) >= 4;
  endfunction

  // Type and payload only: a resend carries a new acknowledge.
  static function bit [47:0] key(bit [47:0] b);
    bit [47:0] k;
    k = b;
    k[40:38] = '0;
    return k;
  endfunction
endclass
