// c2c_rtt_watch: the ACK round trips of one end's replay unit, measured by the bench from the
// probes, independently of the design's own samples. The replay unit page defines one sample
// per ACK progress: the lane cycles from the first sending of the newest flit released to the
// cycle the ACK is taken. Every lane cycle of the end's lane clock the watcher reads the next
// SEQ to send and the last acknowledged SEQ (both lane-clock registers of the replay unit):
// the next SEQ moving past s is the first sending of flit s (a replay resends without moving
// it), the acknowledged SEQ moving forward to a is the ACK progress that releases a. Both are
// read at the same point of the same edges, so their distance in cycles is exact. Until the
// link-init handshake is done (after a block or link reset) nothing is outstanding and the
// records restart.
class c2c_rtt_watch;
  localparam int unsigned SEQ_N = 1 << gys_pkg::SEQ_W;

  virtual c2c_probe_if probe;
  string name;
  longint unsigned cycle;  // lane cycles of this end since the watcher started
  longint unsigned t_first[SEQ_N];  // lane cycle of each SEQ's first sending
  bit sent[SEQ_N];  // SEQ sent and not yet released
  logic [15:0] samples[$];  // round trips in lane cycles, 16 bits as the register holds them
  longint unsigned n_unmatched;  // ACK progress to a SEQ never seen sent: a bench error

  function new(virtual c2c_probe_if probe, string name);
    this.probe = probe;
    this.name = name;
    cycle = 0;
    n_unmatched = 0;
    foreach (sent[s]) sent[s] = 0;
  endfunction

  function void clear();
    samples.delete();
    n_unmatched = 0;
  endfunction

  task automatic run();
    fork
      watch();
    join_none
  endtask

  task automatic watch();
    logic [gys_pkg::SEQ_W-1:0] nxt_r;
    logic [gys_pkg::SEQ_W-1:0] ack_r;
    bit up_r;
    up_r = 0;
    forever begin
      logic [gys_pkg::SEQ_W-1:0] nxt;
      logic [gys_pkg::SEQ_W-1:0] ack;
      bit up;
      @(posedge probe.clk_lane);
      cycle++;
      nxt = probe.next_seq;
      ack = probe.ack_seq;
      up  = (probe.init_done === 1'b1);
      if (up && up_r) begin
        // First sendings: every SEQ the next SEQ moved past in this edge
        while (nxt_r != nxt) begin
          t_first[nxt_r] = cycle;
          sent[nxt_r] = 1;
          nxt_r++;
        end
        // ACK progress: one sample for the newest SEQ released; the older ones are released
        // with it
        if (ack != ack_r) begin
          if (!sent[ack]) n_unmatched++;
          else samples.push_back(16'(cycle - t_first[ack]));
          while (ack_r != ack) begin
            ack_r++;
            sent[ack_r] = 0;
          end
        end
      end else if (up_r) begin
        foreach (sent[s]) sent[s] = 0;
      end
      nxt_r = nxt;
      ack_r = ack;
      up_r  = up;
    end
  endtask
endclass
