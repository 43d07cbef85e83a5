// regs_log: the failure verdict of the register-unit bench. Every check ends the run through
// fail(), which prints "TEST FAILED" with the reason and the APB cycle, then stops the
// simulation; an assertion of the unit stops the run with the simulator's message instead.
class regs_log;
  static longint cyc = 0;
  static int unsigned checks = 0;

  static function void fail(string msg);
    $display("TEST FAILED regs cycle %0d: %s", cyc, msg);
    $fatal(1, "regs bench stopped");
  endfunction

  static function void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction
endclass
