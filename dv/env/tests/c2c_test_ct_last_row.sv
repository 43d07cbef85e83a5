// c2c_test_ct_last_row: as ct_row0, the error in the first block of the flit's last row (a
// slot's data; the header and its tags are right): every tentative entry of the flit has left
// before its verdict, which rolls them back.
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
