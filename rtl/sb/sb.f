rtl/sb/gys_sb_pkg.sv
rtl/sb/gys_sb_phy_tx.sv
rtl/sb/gys_sb_phy_rx.sv
rtl/sb/gys_sb_link.sv
rtl/sb/gys_sb_rmt.sv
rtl/sb/gys_sb_msg.sv
rtl/sb/gys_sb_regs.sv
rtl/sb/gys_sb.sv
