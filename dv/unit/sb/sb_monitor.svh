// sb_monitor: decodes the packets of one sideband wire pair, written from the unit page
// (Framing): a frame starts after the flag 0x7E; inside it a 0 after five 1s is dropped and a
// sixth 1 aborts the frame; 64 kept bits end it; its CRC-16 must match. Samples data at each
// rising edge of the clock line, at the sender's pins (side 0) or the receiver's (side 1).
class sb_monitor;
  typedef struct {
    bit [47:0]       body;
    bit              ok;      // CRC good
    longint unsigned t;       // time of the last bit, ps
    longint unsigned t_flag;  // time of the flag's last bit, ps
  } rec_t;

  virtual sb_wire_if vif;
  string name;
  bit side;
  bit trace = 1'b0;
  bit armed = 1'b1;  // receiver side: the receiver is out of reset
  rec_t frames[$];  // every complete frame (64 bits), good or not, in order
  int unsigned n_good = 0;
  int unsigned n_err = 0;
  int unsigned n_type[16];
  // Deframer state
  bit [7:0] sh8 = 8'hFF;
  bit in_frame = 1'b0;
  int unsigned ones = 0;
  int unsigned cnt = 0;
  bit [63:0] pkt;
  longint unsigned flag_t = 0;

  function new(virtual sb_wire_if vif_i, string name_i, bit side_i);
    vif  = vif_i;
    name = name_i;
    side = side_i;
    foreach (n_type[i]) n_type[i] = 0;
  endfunction

  function void clear_counts();
    n_good = 0;
    n_err  = 0;
    foreach (n_type[i]) n_type[i] = 0;
  endfunction

  string hist = "";
  function void bit_in(bit b);
    hist = {hist, b ? "1" : "0"};
    if (hist.len() > 200) hist = hist.substr(hist.len() - 200, hist.len() - 1);
    // A receiver in reset holds its flag detector at all ones.
    sh8 = armed ? {sh8[6:0], b} : 8'hFF;
    if (sh8 == 8'h7E && armed) begin
      in_frame = 1'b1;
      ones = 0;
      cnt = 0;
      flag_t = $time;
      return;
    end
    if (!in_frame) return;
    if (ones == 5) begin
      ones = 0;
      if (b) begin
        in_frame = 1'b0;
        n_err++;
        if (trace) $display("%0t %s: frame aborted after %0d bits: %s", $time, name, cnt, hist);
      end
      return;
    end
    ones = b ? ones + 1 : 0;
    pkt  = {pkt[62:0], b};
    cnt++;
    if (cnt == 64) begin
      rec_t r;
      in_frame = 1'b0;
      r.body = pkt[63:16];
      r.t = $time;
      r.t_flag = flag_t;
      r.ok = (sb_pkt::crc16(pkt[63:16]) == pkt[15:0]);
      frames.push_back(r);
      if (r.ok) begin
        n_good++;
        n_type[sb_pkt::ptype(r.body)]++;
        if (trace)
          $display(
              "%0t %s: type %0d seq %0d ack %0d pay %h",
              $time,
              name,
              sb_pkt::ptype(
                  r.body
              ),
              sb_pkt::seq(
                  r.body
              ),
              sb_pkt::ack(
                  r.body
              ),
              sb_pkt::pay(
                  r.body
              )
          );
      end else begin
        n_err++;
        if (trace) $display("%0t %s: CRC error", $time, name);
      end
    end
  endfunction

  task automatic run();
    fork
      forever begin
        if (side) begin
          @(posedge vif.rx_clk);
          bit_in(vif.rx_data);
        end else begin
          @(posedge vif.tx_clk);
          bit_in(vif.tx_data);
        end
      end
    join_none
  endtask
endclass
