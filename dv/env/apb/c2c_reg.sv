// c2c_reg: one register of the map (doc/registers.rst) as the register model holds it: address,
// access type, reset value, the bits that store a value or may read one, and the mirror that
// the model predicts reads from. A live register (status, counters, raw interrupts) has no
// predictable value: only its bits outside rmask are checked (they read zero).
typedef enum int {
  REG_RW,
  REG_RO,
  REG_W1C,
  REG_W1S,
  REG_WO,
  REG_WC
} c2c_reg_access_e;

class c2c_reg;
  string name;
  logic [15:0] addr;
  c2c_reg_access_e access;
  logic [31:0] reset;
  logic [31:0] wmask;  // RW: bits that store; W1C/WC: bits that can be set by their cause
  logic [31:0] rmask;  // bits that may read one
  bit live;  // value changes by itself: not predicted
  string block;  // GEN, TUNE, TSTAB, STATUS, IRQ, INJ, DBG, SB
  logic [31:0] mirror;

  function new(string name, logic [15:0] addr, c2c_reg_access_e access, logic [31:0] reset,
               logic [31:0] wmask, logic [31:0] rmask, bit live, string block);
    this.name = name;
    this.addr = addr;
    this.access = access;
    this.reset = reset & rmask;
    this.wmask = wmask;
    this.rmask = rmask;
    this.live = live;
    this.block = block;
    mirror = this.reset;
  endfunction

  // PSLVERR of a write with at least one byte enabled.
  function bit write_errs();
    return access == REG_RO;
  endfunction

  // The value a read returns: zero for write-only and set registers.
  function logic [31:0] read_value();
    if ((access == REG_WO) || (access == REG_W1S)) return '0;
    return mirror;
  endfunction

  function void predict_write(logic [31:0] data, logic [3:0] strb);
    logic [31:0] be;
    for (int b = 0; b < 4; b++) be[8*b+:8] = {8{strb[b]}};
    case (access)
      REG_RW:  mirror = (mirror & ~(be & wmask)) | (data & be & wmask);
      REG_W1C: mirror = mirror & ~(data & be);
      REG_WC:  if (strb != 0) mirror = '0;
      default: ;
    endcase
  endfunction

  function void predict_reset();
    mirror = reset;
  endfunction

  function string sprint();
    return $sformatf("%s (0x%04h, %s)", name, addr, access.name());
  endfunction
endclass
