// c2c_test_ct_backpressure: as ct_last_row with the VC masters of both ends back-pressured
// (TREADY low in STALL_PCT of the cycles, per VC): beats wait presented when the bad flit's
// verdict comes. A beat already presented is not withdrawn: it transfers, then the abort beat.
// Expected: at least one abort per direction of a message whose beats met backpressure.
class c2c_test_ct_backpressure extends c2c_test_ct_base;
  localparam int unsigned FLITS = 8;
  localparam int unsigned STALL_PCT = 50;

  function new(c2c_env env);
    super.new(env, "ct_backpressure");
  endfunction

  virtual task body();
    bring_up(1);
    for (int d = 0; d < 2; d++) env.mon[d].stall_pct = STALL_PCT;
    load_with_errors(FLITS, last_row_block());
  endtask

  virtual task run();
    super.run();
    for (int d = 0; d < 2; d++) begin
      $display("MEASURED %s dir%0d_backpressured_aborts %0d", name, d, env.ct.aborts_stalled[d]);
      if (env.ct.aborts_stalled[d] == 0) begin
        $fatal(1, "%s: dir %0d: no abort of a message that met backpressure", name, d);
      end
    end
  endtask
endclass
