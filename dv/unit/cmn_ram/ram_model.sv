// ram_model: reference array of a RAM test. Words never written are undefined: a read of one
// gives no expected value.
// Words up to MAX_W bits.
class ram_model;
  localparam int unsigned MAX_W = 1024;
  typedef logic [MAX_W-1:0] word_t;

  local word_t mem_[int unsigned];

  function void write(int unsigned addr, word_t d);
    mem_[addr] = d;
  endfunction

  function bit defined(int unsigned addr);
    return mem_.exists(addr);
  endfunction

  function word_t read(int unsigned addr);
    return mem_[addr];
  endfunction
endclass
