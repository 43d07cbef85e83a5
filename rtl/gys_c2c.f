rtl/pkg/gys_cfg_pkg.sv
rtl/pkg/gys_pkg.sv
rtl/pkg/gys_evt_pkg.sv
rtl/pkg/gys_reg_pkg.sv
-f rtl/common/common.f
-f rtl/fec/gys_fec.f
-f rtl/tx_qos/tx_qos.f
-f rtl/flit_pack/flit_pack.f
-f rtl/replay/replay.f
-f rtl/rx_check/rx_check.f
-f rtl/credit/credit.f
-f rtl/rx_buf/rx_buf.f
-f rtl/train/train.f
-f rtl/mlane/mlane.f
-f rtl/pcs/pcs.f
-f rtl/sb/sb.f
-f rtl/regs/regs.f
-f rtl/dbg/dbg.f
-f rtl/top/top.f
