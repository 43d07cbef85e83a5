// c2c_test_ct_len: cut-through at both ends, messages of 3 to 5 slots on every VC both ways,
// and ERRORS single wire bit errors per direction, each in the header block of a new data
// flit (every other one in a flit that a message straddles into), so that the flit's slot
// codes are wrong before its CRC says so. Events page: RXB_LEN_ERR is a received message
// longer than five slots; no message sent is, and slots that a rollback removes were never
// received. Expected: every message delivered once, whole and in order (aborts and redelivery
// as the cut-through page specifies, c2c_ct_check), RXB_LEN_ERR 0 on every VC at both ends
// (counters) and IRQ_ERR_RAW bit 7 (received message too long) 0 at both ends.
class c2c_test_ct_len extends c2c_test_ct_base;
  localparam int unsigned ERRORS = 6;
  localparam logic [15:0] R_IRQ_ERR_RAW = 16'h0500;
  localparam int unsigned IRQ_LEN_ERR = 7;

  function new(c2c_env env);
    super.new(env, "ct_len");
  endfunction

  virtual task body();
    bring_up(1);
    if (env.cnt == null) $fatal(1, "%s: the counter check is off: RXB_LEN_ERR is not read", name);
    fork
      begin
        env.keep_fed(4, 3, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    for (int i = 0; i < int'(ERRORS); i++) begin
      fork
        place(0, 1, 0, i % 2);
        place(1, 1, 0, i % 2);
      join
      env.lane_cycles(SPACING);
    end
    env.stop_feeding();
  endtask

  virtual task run();
    super.run();
    for (int e = 0; e < 2; e++) begin
      logic [31:0] v;
      rd(e, R_IRQ_ERR_RAW, v);
      $display("MEASURED %s end%0d_irq_err_raw 0x%08h", name, e, v);
      if (v[IRQ_LEN_ERR]) begin
        $fatal(1, "%s: end %0d IRQ_ERR_RAW 0x%08h: bit %0d (message too long) set", name, e, v,
               IRQ_LEN_ERR);
      end
    end
  endtask
endclass
