// c2c_msg: one fabric message, 16 to 80 bytes in whole 16-byte slots, with its VC and poison.
class c2c_msg;
  int unsigned vc;
  int unsigned nbytes;
  bit poison;
  byte unsigned data[];
  longint unsigned id;
  realtime t_accept;  // first beat accepted at the ingress slave
  realtime t_valid;  // first beat valid at the far egress master
  realtime t_last;  // last beat (TLAST) transferred at the far egress master

  function new(int unsigned vc = 0, int unsigned nbytes = 16, bit poison = 0);
    this.vc = vc;
    this.nbytes = nbytes;
    this.poison = poison;
    data = new[nbytes];
  endfunction

  function int unsigned slots();
    return nbytes / 16;
  endfunction

  // Fills the payload with a pattern that names the message, so a mix-up is readable.
  function void fill(longint unsigned msg_id);
    id = msg_id;
    foreach (data[i]) data[i] = 8'(i == 0 ? vc : (i < 8 ? msg_id >> (8 * (i - 1)) : $urandom()));
  endfunction

  // The id the payload names (bytes 1 to 7, see fill()), for a message rebuilt by a monitor.
  function longint unsigned data_id();
    longint unsigned n;
    n = 0;
    for (int i = 7; i >= 1; i--) n = (n << 8) | ((i < nbytes) ? longint'(data[i]) : 0);
    return n;
  endfunction

  function string sprint();
    return $sformatf("msg id=%0d vc=%0d bytes=%0d poison=%0b", (id != 0) ? id : data_id(), vc,
                     nbytes, poison);
  endfunction

  // Returns an empty string when equal, else what differs.
  function string diff(c2c_msg other);
    if (other.vc != vc) return $sformatf("vc %0d != %0d", other.vc, vc);
    if (other.nbytes != nbytes) return $sformatf("length %0d != %0d", other.nbytes, nbytes);
    if (other.poison != poison) return $sformatf("poison %0b != %0b", other.poison, poison);
    foreach (data[i]) begin
      if (other.data[i] != data[i]) begin
        return $sformatf("byte %0d: %02h != %02h", i, other.data[i], data[i]);
      end
    end
    return "";
  endfunction
endclass
