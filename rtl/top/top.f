rtl/top/gys_c2c_port_chk.sv
rtl/top/gys_c2c_fabric.sv
rtl/top/gys_c2c_link.sv
rtl/top/gys_c2c_phy.sv
rtl/top/gys_c2c_mgmt.sv
rtl/top/gys_c2c.sv
