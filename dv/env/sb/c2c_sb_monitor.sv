// c2c_sb_monitor: decodes the sideband packets on one direction's wires, as sent (tx) or as
// the far end receives them (rx), with the receiver rules of doc/units/sb.rst: a bit is taken
// at each rising edge of the forwarded clock; the last eight bits equal to the flag 0x7E start
// a frame in any state; in a frame a 0 after five 1s is dropped and a sixth 1 aborts it; after
// 64 kept bits the frame ends and its CRC-16-CCITT (polynomial 0x1021, preset 0xFFFF, no
// reflection, no final XOR, run over all 64 bits) must leave a zero remainder. It counts the
// CRC-good packets per type and the frames that fail (bad CRC or aborted), which the tests
// compare with the design's SB_TX_PKTS, SB_RX_PKTS and SB_CRC_ERRS. The environment clears it
// at every block reset, with the design's counters.
class c2c_sb_monitor;
  virtual c2c_sb_if vif;
  string name;
  bit rx_side;
  longint unsigned n_good;
  longint unsigned n_bad;
  longint unsigned n_type[16];
  logic [63:0] last_pkt;
  bit in_frame;

  function new(virtual c2c_sb_if vif, string name, bit rx_side);
    this.vif = vif;
    this.name = name;
    this.rx_side = rx_side;
    clear();
    self_check();
  endfunction

  // Also drops a frame in progress (a block reset of the ends).
  function void clear();
    in_frame = 0;
    n_good = 0;
    n_bad = 0;
    foreach (n_type[t]) n_type[t] = 0;
  endfunction

  // CRC-16-CCITT register after n bits of v, most significant first.
  static function logic [15:0] crc16(logic [63:0] v, int n, logic [15:0] init = 16'hFFFF);
    logic [15:0] c;
    c = init;
    for (int i = n - 1; i >= 0; i--) begin
      logic fb;
      fb = c[15] ^ v[i];
      c  = {c[14:0], 1'b0};
      if (fb) c = c ^ 16'h1021;
    end
    return c;
  endfunction

  // The page's check values: "123456789" gives 0x29B1; 48-bit examples.
  function void self_check();
    logic [15:0] c;
    byte s[9] = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    c = 16'hFFFF;
    foreach (s[i]) c = crc16(64'(s[i]), 8, c);
    if (c != 16'h29B1) $fatal(1, "%s: CRC-16 of \"123456789\" is 0x%04h, not 0x29B1", name, c);
    if (crc16(64'h1234_5678_9ABC, 48) != 16'hA840) $fatal(1, "%s: CRC-16 example 1", name);
    if (crc16(64'h0, 48) != 16'h0E10) $fatal(1, "%s: CRC-16 example 2", name);
    if (crc16(64'h1000_0000_0001, 48) != 16'h04B5) $fatal(1, "%s: CRC-16 example 3", name);
  endfunction

  task automatic run();
    fork
      watch();
    join_none
  endtask

  task automatic watch();
    logic [7:0] last8;
    int unsigned ones;
    int unsigned kept;
    logic [63:0] pkt;
    last8 = '1;
    in_frame = 0;
    forever begin
      logic b;
      if (rx_side) @(posedge vif.rx_clk);
      else @(posedge vif.tx_clk);
      b = rx_side ? vif.rx_data : vif.tx_data;
      if ($isunknown(b)) b = 1'b1;
      last8 = {last8[6:0], b};
      if (last8 == 8'h7E) begin
        // A flag inside a frame cannot occur (six 1s abort first): a new frame starts.
        in_frame = 1;
        ones = 0;
        kept = 0;
        continue;
      end
      if (!in_frame) continue;
      if (b) begin
        ones++;
        if (ones == 6) begin
          n_bad++;
          in_frame = 0;
          continue;
        end
      end else begin
        if (ones == 5) begin
          ones = 0;
          continue;  // stuffed zero
        end
        ones = 0;
      end
      pkt = {pkt[62:0], b};
      kept++;
      if (kept == 64) begin
        in_frame = 0;
        if (crc16(pkt, 64) == 16'h0) begin
          n_good++;
          n_type[pkt[63:60]]++;
          last_pkt = pkt;
        end else begin
          n_bad++;
        end
      end
    end
  endtask
endclass
