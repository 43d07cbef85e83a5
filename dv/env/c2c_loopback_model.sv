// c2c_loopback_model: the reference model with end A's near-end loopback. While A loops back,
// its messages are predicted at its own masters (dest[0] = 1 of the base model). A's transmit
// lanes still drive B then, and B may train on A's own stream. A message B delivers in that
// window that is not the next one expected from A is a stray: a copy of one of A's looped
// messages (same VC and content, delivered at A or still expected there), or a fragment of
// one (B took a flit of A's stream without the flit holding the message's start). Strays are
// counted, not failed here: the test judges them at the end. The window closes once A and B
// are linked again; every other delivery is checked as usual.
class c2c_loopback_model extends c2c_ref_model;
  bit stray_window;  // from A's switch to loopback until A and B are linked again
  longint unsigned n_copy[gys_cfg_pkg::MAX_VCS];
  longint unsigned n_fragment[gys_cfg_pkg::MAX_VCS];
  c2c_msg looped[gys_cfg_pkg::MAX_VCS][$];  // A's looped messages delivered at A

  function new(int unsigned num_vcs);
    super.new(num_vcs);
    stray_window = 0;
    foreach (n_copy[v]) n_copy[v] = 0;
    foreach (n_fragment[v]) n_fragment[v] = 0;
  endfunction

  function bit is_looped(c2c_msg m);
    foreach (looped[m.vc][i]) if (looped[m.vc][i].diff(m) == "") return 1;
    foreach (expected[1][m.vc][i]) if (expected[1][m.vc][i].diff(m) == "") return 1;
    return 0;
  endfunction

  virtual function void received(int unsigned dir, c2c_msg m);
    if ((dir == 0) && stray_window && (m.vc < num_vcs)) begin
      if ((expected[0][m.vc].size() == 0) || (expected[0][m.vc][0].diff(m) != "")) begin
        if (is_looped(m)) n_copy[m.vc]++;
        else n_fragment[m.vc]++;
        $display("[%0t] dir 0 vc %0d: B delivered %s in A's loopback (%s)", $time, m.vc,
                 m.sprint(), is_looped(m) ? "a copy of a looped message" : "not sent as such");
        return;
      end
    end
    if ((dir == 1) && (dest[0] == 1)) looped[m.vc].push_back(m);
    super.received(dir, m);
  endfunction

  function longint unsigned copies();
    longint unsigned n;
    n = 0;
    foreach (n_copy[v]) n += n_copy[v];
    return n;
  endfunction

  function longint unsigned fragments();
    longint unsigned n;
    n = 0;
    foreach (n_fragment[v]) n += n_fragment[v];
    return n;
  endfunction
endclass
