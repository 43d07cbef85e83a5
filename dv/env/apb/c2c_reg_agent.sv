// c2c_reg_agent: the register port of one end: APB driver, APB monitor and the register
// model of that end. Every access goes through here so that the model can predict what only
// the sequence of accesses decides: LAST_ACCESS (PPROT, direction and PSLVERR of the previous
// local APB access), the APPLY count in APPLY_STATUS and INJ_COUNT. Reads through the remote
// window (0x8000 + X) are checked against the far end's model; they are not local accesses of
// the far end, so the far end's LAST_ACCESS keeps its value.
class c2c_reg_agent;
  string name;
  c2c_apb_driver drv;
  c2c_apb_monitor mon;
  c2c_reg_model model;
  c2c_reg_agent far_end;
  longint unsigned n_calls;
  longint unsigned n_errors_expected;
  longint unsigned n_errors_seen;
  bit random_prot;
  longint unsigned inj_kinds[16];  // injections requested per kind (single, not repeating)
  int unsigned inj_repeat;  // repeating injections started
  logic [2:0] last_prot;
  bit last_write;
  bit last_err;

  function new(virtual c2c_apb_if vif, string name, int unsigned cfg);
    this.name = name;
    drv = new(vif, name);
    mon = new(vif, name);
    model = new(cfg);
    n_calls = 0;
    n_errors_expected = 0;
    n_errors_seen = 0;
    random_prot = 1;
    foreach (inj_kinds[k]) inj_kinds[k] = 0;
    inj_repeat = 0;
    last_prot  = 0;
    last_write = 0;
    last_err   = 0;
  endfunction

  task automatic run();
    mon.run();
  endtask

  // Block reset of this end: the registers return to their reset values.
  function void reset();
    model.reset_all();
    last_prot  = 0;
    last_write = 0;
    last_err   = 0;
  endfunction

  function logic [2:0] pick_prot();
    return random_prot ? 3'($urandom()) : 3'd0;
  endfunction

  function void note(bit write, logic [15:0] addr, logic [2:0] prot, bit err);
    n_calls++;
    if (err) n_errors_seen++;
    // Only local accesses are recorded; a remote-window access is local to this end.
    last_prot = prot;
    last_write = write;
    last_err = err;
    model.regs[16'h0018].mirror = {22'd0, last_err, last_write, 5'd0, last_prot};
  endfunction

  task automatic rd(logic [15:0] addr, output logic [31:0] data, output logic err);
    logic [2:0] prot;
    prot = pick_prot();
    drv.read(addr, data, err, prot);
    note(0, addr, prot, err);
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, output logic err,
                    input logic [3:0] strb = 4'hF);
    logic [2:0] prot;
    prot = pick_prot();
    drv.write(addr, data, err, strb, prot);
    note(1, addr, prot, err);
  endtask

  // The register an address reaches (this end's or, through the window, the far end's).
  function c2c_reg target(logic [15:0] addr);
    if (addr >= 16'h8000) begin
      if (far_end == null) $fatal(1, "%s: remote access without a far end", name);
      return far_end.model.find(addr - 16'h8000);
    end
    return model.find(addr);
  endfunction

  // Read and compare with the model: PSLVERR exactly on an unmapped address; the predicted
  // value for a register that is not live; zeros outside the bits that may be set.
  task automatic check_rd(logic [15:0] addr, output logic [31:0] data);
    c2c_reg r;
    logic err;
    logic [31:0] want;
    r = target(addr);
    // LAST_ACCESS reads the access before this one.
    want = (r != null) ? r.read_value() : 0;
    rd(addr, data, err);
    if (r == null) begin
      n_errors_expected++;
      if (err !== 1'b1) $fatal(1, "%s: read of unmapped 0x%04h without PSLVERR", name, addr);
      return;
    end
    if (err !== 1'b0) $fatal(1, "%s: read at 0x%04h (%s) gave PSLVERR", name, addr, r.sprint());
    if ((data & ~r.rmask) != 0) begin
      $fatal(1, "%s: %s reads 0x%08h: bits outside 0x%08h set", name, r.sprint(), data, r.rmask);
    end
    if (!r.live && (data !== want)) begin
      $fatal(1, "%s: read at 0x%04h (%s) gives 0x%08h, the model predicts 0x%08h", name, addr,
             r.sprint(), data, want);
    end
  endtask

  // Write and predict: PSLVERR exactly on an unmapped address or a RO register (with a byte
  // enabled); the model's mirror follows the access type.
  task automatic check_wr(logic [15:0] addr, logic [31:0] data, input logic [3:0] strb = 4'hF);
    c2c_reg r;
    logic err;
    bit want_err;
    r = target(addr);
    want_err = (r == null) || ((strb != 0) && r.write_errs());
    wr(addr, data, err, strb);
    if (want_err) n_errors_expected++;
    if (err !== want_err) begin
      $fatal(1, "%s: write 0x%08h strb %b at 0x%04h (%s): PSLVERR %b, the model predicts %b", name,
             data, strb, addr, (r != null) ? r.sprint() : "unmapped", err, want_err);
    end
    if (r != null && !want_err) r.predict_write(data, strb);
  endtask

  // APPLY.GO, then APPLY_STATUS until BUSY falls; the applies count advances by one and
  // IGNORED is clear. Returns the APB cycles BUSY was seen high.
  task automatic apply(output int unsigned busy_reads);
    logic [31:0] st;
    c2c_reg as;
    as = model.find(16'h0014);
    check_wr(16'h0010, 32'h1);
    as.mirror[15:8] = as.mirror[15:8] + 8'd1;
    as.mirror[1] = 1'b0;
    busy_reads = 0;
    forever begin
      logic err;
      rd(16'h0014, st, err);
      if (err !== 1'b0) $fatal(1, "%s: APPLY_STATUS read gave PSLVERR", name);
      if (!st[0]) break;
      busy_reads++;
      if (busy_reads > 10_000) $fatal(1, "%s: APPLY_STATUS.BUSY stuck", name);
    end
    if (st !== as.mirror) begin
      $fatal(1, "%s: APPLY_STATUS 0x%08h after the apply, the model predicts 0x%08h", name, st,
             as.mirror);
    end
  endtask

  // INJ_CTRL then INJ_CMD.GO: one injection request (INJ_COUNT advances by one).
  task automatic inject(logic [31:0] ctrl);
    check_wr(16'h0600, ctrl);
    check_wr(16'h0608, 32'h1);
    model.regs[16'h060C].mirror++;
    if (ctrl[31]) inj_repeat++;
    else inj_kinds[ctrl[3:0]]++;
  endtask

  // Scoreboard of the port: every call seen once by the monitor, no more and no less.
  function void check_counts();
    if (mon.n_xfers != n_calls) begin
      $fatal(1, "%s: %0d transfers made, the monitor saw %0d", name, n_calls, mon.n_xfers);
    end
    if (drv.n_xfers != n_calls) begin
      $fatal(1, "%s: %0d calls, the driver completed %0d", name, n_calls, drv.n_xfers);
    end
    if (mon.n_errors != n_errors_seen) begin
      $fatal(1, "%s: %0d PSLVERR responses returned, the monitor saw %0d", name, n_errors_seen,
             mon.n_errors);
    end
  endfunction
endclass
