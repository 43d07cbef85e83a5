rtl/dbg/gys_dbg_pkg.sv
rtl/dbg/gys_dbg_regs.sv
rtl/dbg/gys_dbg_cnt.sv
rtl/dbg/gys_dbg_hist.sv
rtl/dbg/gys_dbg_trace.sv
rtl/dbg/gys_dbg_drain.sv
rtl/dbg/gys_dbg.sv
