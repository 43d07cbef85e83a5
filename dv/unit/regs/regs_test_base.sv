// regs_test_base: what every test of the register-unit bench shares: the environment, the
// model, the configuration's counts and small helpers. Each test class has run(); the bench
// runs the one named by +test=.
class regs_test_base;
  regs_env env;
  regs_model m;
  virtual regs_if vif;
  int unsigned num_vcs;
  int unsigned num_lanes;
  int unsigned num_phy;

  function new(regs_env env_);
    env = env_;
    m = env_.m;
    vif = env_.vif;
    num_vcs = m.num_vcs;
    num_lanes = m.num_lanes;
    num_phy = m.num_phy;
  endfunction

  // A random number below n, evaluated at 32 bits whatever the context width.
  static function int unsigned urand(int unsigned n);
    int unsigned r;
    r = $urandom;
    return r % n;
  endfunction

  static function bit [31:0] rand32();
    return $urandom;
  endfunction

  virtual task run();
  endtask
endclass
