rtl/pkg/gys_cfg_pkg.sv
rtl/pkg/gys_pkg.sv
-f rtl/common/common.f
-f rtl/pcs/pcs.f
rtl/fec/gys_fec_pkg.sv
-f rtl/mlane/mlane.f
-f rtl/train/train.f
+incdir+dv/unit/lane
dv/unit/lane/lane_clk_if.sv
dv/unit/lane/lane_tb_pkg.sv
dv/unit/lane/tb_lane.sv
