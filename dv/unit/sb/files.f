rtl/pkg/gys_cfg_pkg.sv
rtl/pkg/gys_pkg.sv
rtl/pkg/gys_reg_pkg.sv
rtl/common/gys_sync.sv
rtl/common/gys_fifo.sv
-f rtl/sb/sb.f
+incdir+dv/unit/sb
dv/unit/sb/sb_if.sv
dv/unit/sb/sb_tb_pkg.sv
dv/unit/sb/tb_sb.sv
