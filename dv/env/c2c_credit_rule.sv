// c2c_credit_rule: the specification's standalone credit-flit rule as predictions for a test
// in which one end returns credit by control flits only (it sends no data, so data has always
// stopped there). A credit flit is requested when a VC's unreturned credit (the grant less the
// value the last control flit carried) reaches the threshold (zero counts as one), or when
// credit is unreturned at the timer's expiry; it is sent when data stops. Hence, once the link
// is quiet: every VC's unreturned credit is below the threshold, and zero after a timer period.
// The far end can only consume credit it was given, and the receiver keeps its grant less the
// slots received within the cap, so unreturned credit never exceeds the cap: a threshold above
// it requests nothing, and with a long timer no credit flit goes at all. Every standalone
// credit flit answers one request and every request one control flit. Failures are collected
// and reported together at the end, so that one run shows every rule the design breaks.
class c2c_credit_rule;
  localparam real CORE_PER_LANE = 2560.0 / 2000.0;  // core cycles per lane cycle (the bench)
  string name;
  int unsigned num_vcs;
  int unsigned cap;
  int unsigned thresh;
  int unsigned timer;
  bit timer_short;  // the timer expires inside a quiet gap
  string errors[$];
  int unsigned n_checks;

  function new(string name, int unsigned num_vcs, int unsigned cap);
    this.name = name;
    this.num_vcs = num_vcs;
    this.cap = cap;
    n_checks = 0;
  endfunction

  function void set(int unsigned thresh, int unsigned timer);
    this.thresh = (thresh == 0) ? 1 : thresh;
    this.timer  = timer;
    timer_short = timer < 16'hFFFF;
  endfunction

  function void fail(string s);
    $display("%s: RULE BROKEN: %s", name, s);
    errors.push_back(s);
  endfunction

  // Unreturned credit u of VC v at a quiet gap after a burst.
  function void check_quiet(int unsigned phase, int unsigned burst, int unsigned v, int unsigned u);
    n_checks++;
    if (timer_short && (u != 0)) begin
      fail($sformatf(
           "phase %0d burst %0d vc %0d: %0d slots unreturned after the %0d-cycle timer",
           phase,
           burst,
           v,
           u,
           timer
           ));
    end else if (u >= thresh) begin
      fail($sformatf(
           "phase %0d burst %0d vc %0d: %0d slots unreturned, threshold %0d",
           phase,
           burst,
           v,
           u,
           thresh
           ));
    end
  endfunction

  // Counts of one phase: standalone credit flits on the lanes, credit requests and control
  // flits (the design's events), and the phase's length.
  function void check_phase(int unsigned phase, longint unsigned cf, longint unsigned req,
                            longint unsigned ctrl, longint unsigned lane_cycles);
    n_checks += 2;
    if ((cf > req) || (req > ctrl)) begin
      fail($sformatf(
           "phase %0d: %0d credit flits, %0d requests, %0d control flits", phase, cf, req, ctrl));
    end
    if (thresh > cap) begin
      if (!timer_short && ((req != 0) || (cf != 0))) begin
        fail($sformatf(
             "phase %0d: threshold %0d above the cap %0d, timer %0d: %s %0d, %s %0d",
             phase,
             thresh,
             cap,
             timer,
             "0 requests predicted, seen",
             req,
             "credit flits",
             cf
             ));
      end
      if (timer_short) begin
        longint unsigned most;
        // Only the timer requests: at most one per timer period, and one more at the start.
        most = longint'(real'(lane_cycles) * CORE_PER_LANE / real'(timer)) + 2;
        if (req > most) begin
          fail($sformatf(
               "phase %0d: %0d requests in %0d lane cycles, at most %0d by the timer",
               phase,
               req,
               lane_cycles,
               most
               ));
        end
      end
    end
  endfunction

  // The sender's control-flit and ACK-flit events against the flits on its lanes.
  function void check_wire(int unsigned phase, longint unsigned ctrl_evt,
                           longint unsigned ctrl_wire, longint unsigned ack_evt,
                           longint unsigned ack_wire);
    n_checks += 2;
    if ((ctrl_evt != ctrl_wire) || (ack_evt != ack_wire)) begin
      fail($sformatf(
           "phase %0d: %0d control and %0d ACK flits counted, %0d and %0d on the lanes",
           phase,
           ctrl_evt,
           ack_evt,
           ctrl_wire,
           ack_wire
           ));
    end
  endfunction

  // Phases with the same traffic and the same timer: the lower threshold sends at least as many
  // credit flits.
  function void check_order(int unsigned th[], int unsigned tm[], longint unsigned cf[]);
    for (int i = 0; i < th.size(); i++) begin
      for (int j = 0; j < th.size(); j++) begin
        if ((i == j) || (tm[i] != tm[j]) || (th[i] >= th[j])) continue;
        n_checks++;
        if (cf[i] < cf[j]) begin
          fail($sformatf(
               "threshold %0d sent %0d credit flits, threshold %0d sent %0d",
               th[i],
               cf[i],
               th[j],
               cf[j]
               ));
        end
      end
    end
  endfunction

  function void report();
    $display("%s: %0d credit-rule checks, %0d broken", name, n_checks, errors.size());
    if (errors.size() != 0) begin
      $fatal(1, "%s: %0d credit-rule checks broken, the first: %s", name, errors.size(), errors[0]);
    end
  endfunction
endclass
