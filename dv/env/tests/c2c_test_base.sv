// c2c_test_base: common frame of the top-level tests: reset, link up, the test body, drain and
// the final checks. A test overrides body(); a test that injects errors tells the model.
class c2c_test_base;
  c2c_env env;
  string name;
  longint unsigned link_up_cycles;

  function new(c2c_env env, string name);
    this.env  = env;
    this.name = {"c2c_", name};  // the bench name leads every figure the test prints
  endfunction

  virtual task body();
  endtask

  task automatic bring_up(bit random_lanes);
    if (random_lanes) env.random_lanes();
    env.reset_both();
    env.wait_link_up(200_000, link_up_cycles);
    $display("MEASURED %s link_up_lane_cycles %0d", name, link_up_cycles);
    env.cnt_wait();  // counters programmed before traffic
  endtask

  virtual task run();
    env.start();
    body();
    env.wait_drained(200_000);
    env.final_checks();
    env.cnt_end_check(name);  // counters against the bench's predictions
    begin
      int unsigned hit;
      int unsigned all;
      env.model.coverage(hit, all);
      $display("MEASURED %s cover_bins_vc_size_poison %0d of %0d", name, hit, all);
    end
    $display("%s: %0d and %0d messages delivered, model balanced", name, env.model.total_delivered(
             0), env.model.total_delivered(1));
  endtask
endclass
