rtl/pkg/gys_cfg_pkg.sv
rtl/pkg/gys_pkg.sv
rtl/pkg/gys_evt_pkg.sv
rtl/pkg/gys_reg_pkg.sv
rtl/common/gys_sync.sv
rtl/common/gys_async_fifo.sv
rtl/common/gys_fifo.sv
rtl/common/gys_ram_pkg.sv
rtl/common/gys_ram_sp.sv
-f rtl/dbg/dbg.f
+incdir+dv/unit/dbg
dv/unit/dbg/dbg_core_if.sv
dv/unit/dbg/dbg_lane_if.sv
dv/unit/dbg/dbg_tb_pkg.sv
dv/unit/dbg/tb_dbg.sv
