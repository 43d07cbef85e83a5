// rx_msg: one fabric message of the receive-path bench, as the far-end sender queues it and as
// the reference model expects it at egress: VC, slots of 16 bytes, poison. A message built with
// bad_len carries its EOM only on its last slot although it is longer than five slots (a
// stimulus for the receive buffer's length rule).
class rx_msg;
  int unsigned vc;
  bit poison;
  bit bad_len;
  longint id;
  longint commit_cyc;  // cycle the reference model completed the message (-1: not yet)
  logic [gys_pkg::SLOT_W-1:0] data[$];

  function new(int unsigned vc_, bit poison_, longint id_);
    vc = vc_;
    poison = poison_;
    bad_len = 1'b0;
    id = id_;
    commit_cyc = -1;
  endfunction

  // Fills n slots with random bytes; the first word of each slot names the message and slot so
  // that a failing compare can be read.
  function void fill(int unsigned n);
    data.delete();
    for (int unsigned s = 0; s < n; s++) begin
      logic [gys_pkg::SLOT_W-1:0] d;
      for (int w = 0; w < gys_pkg::SLOT_W / 32; w++) d[32*w+:32] = $urandom;
      d[31:0] = {id[19:0], 4'(vc), 8'(s)};
      data.push_back(d);
    end
  endfunction

  function int unsigned nslots();
    return data.size();
  endfunction

  function string str();
    return $sformatf("msg id=%0d vc=%0d slots=%0d poison=%0d", id, vc, data.size(), poison);
  endfunction
endclass
