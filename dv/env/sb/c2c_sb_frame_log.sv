// c2c_sb_frame_log: every sideband frame on one direction's wires as the far end receives
// them, in order: the 64 packet bits and whether the CRC held. The receiver rules are those
// of the sideband's page (flag 0x7E starts a frame in any state, a 0 after five 1s dropped, a
// sixth 1 aborts, 64 kept bits end the frame, CRC-16-CCITT remainder zero); an aborted frame
// is logged as failed with the bits kept so far. The sideband tests use the log to tell
// which packet an injected CRC error hit and to find its resend.
class c2c_sb_frame_log;
  virtual c2c_sb_if vif;
  logic [63:0] bits[$];
  bit good[$];
  bit aborted[$];
  realtime t[$];

  function new(virtual c2c_sb_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    bits.delete();
    good.delete();
    aborted.delete();
    t.delete();
  endfunction

  function int unsigned size();
    return bits.size();
  endfunction

  task automatic run();
    fork
      watch();
    join_none
  endtask

  function void log(logic [63:0] pkt, bit ok, bit abrt);
    bits.push_back(pkt);
    good.push_back(ok);
    aborted.push_back(abrt);
    t.push_back($realtime);
  endfunction

  task automatic watch();
    logic [7:0] last8;
    int unsigned ones;
    int unsigned kept;
    logic [63:0] pkt;
    bit in_frame;
    last8 = '1;
    in_frame = 0;
    ones = 0;
    kept = 0;
    pkt = '0;
    forever begin
      logic b;
      @(posedge vif.rx_clk);
      b = vif.rx_data;
      if ($isunknown(b)) b = 1'b1;
      last8 = {last8[6:0], b};
      if (last8 == 8'h7E) begin
        in_frame = 1;
        ones = 0;
        kept = 0;
        pkt = '0;
        continue;
      end
      if (!in_frame) continue;
      if (b) begin
        ones++;
        if (ones == 6) begin
          log(pkt, 0, 1);
          in_frame = 0;
          continue;
        end
      end else begin
        if (ones == 5) begin
          ones = 0;
          continue;
        end
        ones = 0;
      end
      pkt = {pkt[62:0], b};
      kept++;
      if (kept == 64) begin
        in_frame = 0;
        log(pkt, c2c_sb_monitor::crc16(pkt, 64) == 16'h0, 0);
      end
    end
  endtask
endclass
