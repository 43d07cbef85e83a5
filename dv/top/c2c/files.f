-f rtl/gys_c2c.f
+incdir+dv/env
dv/env/c2c_vc_if.sv
dv/env/c2c_lane_if.sv
dv/env/c2c_probe_if.sv
dv/env/c2c_ctrl_if.sv
dv/env/apb/c2c_apb_if.sv
dv/env/axi/c2c_axi_if.sv
dv/env/sb/c2c_sb_if.sv
dv/env/sb/c2c_sb_channel.sv
dv/env/c2c_tune_if.sv
dv/unit/fec/fec_ref_pkg.sv
dv/env/c2c_cov_pkg.sv
dv/env/c2c_cov_if.sv
dv/env/c2c_lane_channel.sv
dv/env/c2c_env_pkg.sv
dv/top/c2c/c2c_end.sv
dv/top/c2c/c2c_lat_stages.sv
dv/top/c2c/tb_c2c.sv
