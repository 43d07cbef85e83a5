// c2c_test_ct_crc_field: as ct_last_row, the error in the flit's last block, whose upper half is
// the CRC field: a scrambled bit of 0 to 5 gives descrambled errors at that bit (the last bytes
// of slot 14) and 39 and 58 bits later, both in the CRC field (a wire error always spans 59
// bits after the descrambler, so the CRC field cannot be hit alone). Every slot's data is as
// sent, but the flit fails and is rolled back all the same.
class c2c_test_ct_crc_field extends c2c_test_ct_base;
  localparam int unsigned FLITS = 6;

  function new(c2c_env env);
    super.new(env, "ct_crc_field");
  endfunction

  virtual task body();
    bring_up(1);
    load_with_errors(FLITS, crc_block());
  endtask

  virtual task run();
    super.run();
    for (int d = 0; d < 2; d++) need_straddle_aborts(d, 1);
  endtask
endclass
