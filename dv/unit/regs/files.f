rtl/pkg/gys_cfg_pkg.sv
rtl/pkg/gys_pkg.sv
rtl/pkg/gys_evt_pkg.sv
rtl/pkg/gys_reg_pkg.sv
rtl/common/gys_sync.sv
rtl/common/gys_rst_sync.sv
rtl/common/gys_pulse_sync.sv
rtl/common/gys_bus_sync.sv
-f rtl/regs/regs.f
dv/unit/regs/regs_if.sv
dv/unit/regs/regs_log.sv
dv/unit/regs/regs_model.sv
dv/unit/regs/regs_env.sv
dv/unit/regs/regs_test_base.sv
dv/unit/regs/regs_test_map.sv
dv/unit/regs/regs_test_apply.sv
dv/unit/regs/regs_test_irq.sv
dv/unit/regs/regs_test_remote.sv
dv/unit/regs/regs_test_inj.sv
dv/unit/regs/regs_test_status.sv
dv/unit/regs/regs_test_wr_rd.sv
dv/unit/regs/tb_regs.sv
