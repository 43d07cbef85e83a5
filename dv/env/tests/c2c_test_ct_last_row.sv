// c2c_test_ct_last_row: cut-through at both ends, full load both ways; per direction FLITS
// flits hit in the first block of the last row (a slot's data; SEQ and tags right), each the
// next new flit into which a message straddles from the flit before it with a whole beat of
// its slots there. The flit streams: every tentative entry of it has left before its verdict,
// which is 0 and rolls them back. Expected: each bad flit answered by one NACK and one replay
// run; the messages whose first beats had left end with an abort beat and come again whole and
// in order; at least one such straddling message per direction is aborted (the scenario was
// reached).
class c2c_test_ct_last_row extends c2c_test_ct_base;
  localparam int unsigned FLITS = 6;

  function new(c2c_env env);
    super.new(env, "ct_last_row");
  endfunction

  virtual task body();
    bring_up(1);
    load_with_errors(FLITS, last_row_block());
  endtask

  virtual task run();
    super.run();
    for (int d = 0; d < 2; d++) need_straddle_aborts(d, 1);
  endtask
endclass
