rtl/regs/gys_regs_pkg.sv
rtl/regs/gys_regs_store.sv
rtl/regs/gys_regs_apb.sv
rtl/regs/gys_regs_apply.sv
rtl/regs/gys_regs_inj.sv
rtl/regs/gys_regs_ctrl.sv
rtl/regs/gys_regs_lsnap.sv
rtl/regs/gys_regs_irq.sv
rtl/regs/gys_regs_stat.sv
rtl/regs/gys_regs_core.sv
rtl/regs/gys_regs.sv
