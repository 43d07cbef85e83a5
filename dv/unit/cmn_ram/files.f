rtl/pkg/gys_cfg_pkg.sv
rtl/pkg/gys_pkg.sv
rtl/common/gys_ram_pkg.sv
rtl/common/gys_ram_sp.sv
rtl/common/gys_ram_1r1w.sv
dv/unit/cmn_ram/ram_model.sv
dv/unit/cmn_ram/ram_sp_env.sv
dv/unit/cmn_ram/ram_1r1w_env.sv
dv/unit/cmn_ram/tb_cmn_ram.sv
