// c2c_test_init_credit: the counts that the control flits carry after a link reset. End 1 sends
// SLOTS slots on one VC to end 0 (end 0's grant for it climbs well past its buffer's share),
// the link goes quiet; end 1 writes CONTROL.LINK_DISABLE = 1 and DOWN_CYCLES lane cycles later
// 0, so end 1 takes a link reset and end 0 retrains and takes one when it receives end 1's
// CK_INIT with SEEN 0, its lanes staying up. No data flit moves until QUIET lane cycles after
// the relink. Every non-null control flit each end sends from its first CK_INIT after the
// disable on must carry the new link's values (Protocol page, Credits: G[v] counts the slots
// granted since the link reset, the value current when the flit goes on the wire; the link
// reset clears the cumulative counts): ACK is ACK_NONE (no data flit accepted yet), each VC's
// count starts at most at what the far buffer can hold for it and then only moves forward
// (credit_fwd), the counts of VCs beyond the configuration's are zero. Traffic both ways then
// checks the new link as the base test does.
class c2c_test_init_credit extends c2c_test_lr_base;
  localparam int unsigned SLOTS = 500;
  localparam int unsigned MSG_SLOTS = 5;
  localparam longint unsigned DOWN_CYCLES = 1500;
  localparam longint unsigned QUIET = 2000;

  function new(c2c_env env);
    super.new(env, "init_credit");
  endfunction

  // The control flits end d sent into its channel from its first CK_INIT at or after lane
  // cycle c on: the values of the new link. Returns the flits checked.
  function int unsigned check_dir(int unsigned d, longint unsigned c);
    int k0;
    int unsigned n;
    logic [gys_cfg_pkg::MAX_VCS-1:0][gys_pkg::CREDIT_W-1:0] prev;
    string first;
    k0 = -1;
    foreach (env.lane[d].ck_kind[i]) begin
      if ((env.lane[d].ck_cycle[i] >= c) && (env.lane[d].ck_kind[i] == gys_pkg::CK_INIT)) begin
        k0 = i;
        break;
      end
    end
    if (k0 < 0) $fatal(1, "%s: end %0d sent no CK_INIT after the disable", name, d);
    n = 0;
    first = "";
    for (int i = k0; i < env.lane[d].ck_kind.size(); i++) begin
      logic [gys_cfg_pkg::MAX_VCS-1:0][gys_pkg::CREDIT_W-1:0] cr;
      string what;
      cr = env.lane[d].ck_credit[i];
      what = $sformatf(
          "end %0d's control flit %0d after its link reset (KIND %0d, %s %0d)",
          d,
          n,
          env.lane[d].ck_kind[i],
          "lane cycle",
          env.lane[d].ck_cycle[i]
      );
      if (env.lane[d].ck_ack[i] != int'(gys_pkg::ACK_NONE)) begin
        $fatal(1, "%s: %s: ACK %0d, the new link has accepted no data flit (ACK_NONE %0d)", name,
               what, env.lane[d].ck_ack[i], gys_pkg::ACK_NONE);
      end
      for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
        if (v >= int'(env.num_vcs)) begin
          if (cr[v] != 0)
            $fatal(1, "%s: %s: count %0d for VC %0d beyond the VCs", name, what, cr[v], v);
          continue;
        end
        if (n == 0) begin
          first = {first, $sformatf(" %0d", cr[v])};
          if (cr[v] > env.model.credit_limit) begin
            $fatal(1, "%s: %s: VC %0d count %0d, above the %0d slots the far buffer holds: %s",
                   name, what, v, cr[v], env.model.credit_limit, "not a count of the new link");
          end
        end else if (gys_pkg::CREDIT_W'(cr[v] - prev[v]) > 1023) begin
          $fatal(1, "%s: %s: VC %0d count %0d after %0d: the cumulative count went back", name,
                 what, v, cr[v], prev[v]);
        end
      end
      prev = cr;
      n++;
    end
    $display("MEASURED %s end%0d_first_counts_after_link_reset%s (%0d control flits checked)",
             name, d, first, n);
    return n;
  endfunction

  virtual task body();
    int unsigned vc;
    longint unsigned c_dis[2];
    longint unsigned t;
    env.lane_cycles(1);
    ck_on();
    bring_up(1);
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    vc = env.pick(env.num_vcs);
    for (int i = 0; i < int'(SLOTS / MSG_SLOTS); i++)
      env.drv[1].push(env.make_msg(vc, 16 * MSG_SLOTS, 0));
    env.wait_drained(100_000);
    env.lane_cycles(c2c_env::QUIET_CYCLES);
    $display("MEASURED %s grant_of_vc%0d_at_end0_before %0d", name, vc, env.probe[0].grant_cum[vc]);
    for (int d = 0; d < 2; d++) c_dis[d] = env.lane[d].cycle;
    env.model.link_reset();
    disable_pulse(1, DOWN_CYCLES);
    env.wait_link_up(200_000, t);
    env.lane_cycles(QUIET);
    for (int d = 0; d < 2; d++) void'(check_dir(d, c_dis[d]));
    for (int d = 0; d < 2; d++) env.send_random(d, 20, 1, 5, '1, 0);
    report_regs();
  endtask
endclass
