rtl/pkg/gys_cfg_pkg.sv
rtl/pkg/gys_pkg.sv
rtl/common/gys_fifo.sv
rtl/common/gys_ram_pkg.sv
rtl/common/gys_ram_1r1w.sv
-f rtl/fec/gys_fec.f
+incdir+dv/unit/fec
dv/unit/fec/fec_ref_pkg.sv
dv/unit/fec/fec_tb_pkg.sv
dv/unit/fec/tb_fec.sv
