// c2c_test_ct_row0: cut-through at both ends, full load both ways; per direction FLITS flits
// hit in row 0 (the header block: SEQ bit 0 and two slot-code bits, so the tentative tags of
// the flit are wrong too), each the next new flit into which a message straddles from the flit
// before it. Expected: each bad flit answered by one NACK and one replay run; the messages
// whose first beats had left end with an abort beat and come again whole and in order; at
// least one such straddling message per direction is aborted (the scenario was reached).
class c2c_test_ct_row0 extends c2c_test_ct_base;
  localparam int unsigned FLITS = 6;

  function new(c2c_env env);
    super.new(env, "ct_row0");
  endfunction

  virtual task body();
    bring_up(1);
    load_with_errors(FLITS, 0);
  endtask

  virtual task run();
    super.run();
    for (int d = 0; d < 2; d++) need_straddle_aborts(d, 1);
  endtask
endclass
