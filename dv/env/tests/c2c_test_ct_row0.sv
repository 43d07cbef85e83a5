// c2c_test_ct_row0: cut-through at both ends, full load both ways; per direction FLITS flits
// hit in row 0 (the header block: SEQ bit 0 and two slot-code bits), each the next new flit
// into which a message straddles from the flit before it with a whole beat of its slots there.
// The damaged SEQ is not E, so the bad flit streams no entry (cut-through page, slot stream):
// no tentative slot, no verdict, no rollback. Expected: each bad flit answered by one NACK and
// one replay run; no abort beat in either direction; each straddling message delivered once,
// whole and in order, and at least one per direction had begun egress (first beat presented)
// before the bad flit's resend entered the channel, so it waited for the replay with no abort
// (the scenario was reached).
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
    for (int d = 0; d < 2; d++) need_straddle_waits(d, 1);
  endtask
endclass
