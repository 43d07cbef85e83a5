rtl/common/gys_sync.sv
rtl/common/gys_rst_sync.sv
rtl/common/gys_pulse_sync.sv
rtl/common/gys_bus_sync.sv
rtl/common/gys_async_fifo.sv
rtl/common/gys_fifo.sv
rtl/common/gys_ram_pkg.sv
rtl/common/gys_ram_sp.sv
rtl/common/gys_ram_1r1w.sv
rtl/common/gys_clk_mux.sv
rtl/common/gys_clk_gate.sv
rtl/common/gys_crc32_row.sv
rtl/common/gys_rr_arb.sv
