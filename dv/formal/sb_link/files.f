gys_sb_pkg.sv
gys_sb_link.sv
fv_sb_link.sv
