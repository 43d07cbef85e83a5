# gys_rx_buf_free: two banks of 4 pages, proved; two banks of 8 pages, bounded (TESTCHIP has
# four banks of 32). The banks share no state, so two banks show their independence; the logic
# of a bank (fresh counter, queue of freed pages) is the same at every power-of-two depth.
# At 8 pages abc pdr does not converge within the time budget, and k-induction would need
# invariants over the queue's storage, which the Yosys frontend cannot reference from the
# harness (a memory); so 8 pages are checked by BMC to 16 cycles, enough to allocate every page
# of a bank, then free them all and allocate each again from the queue.
[tasks]
prove_b4 prove b4
bmc_b8 bmc b8
cover_b4 cover b4
cover_b8 cover b8

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20
timeout 120

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
b4: read_slang -D SYNTHESIS -G BANK_DEPTH=4 -f files.f --top fv_rx_buf_free
b8: read_slang -D SYNTHESIS -G BANK_DEPTH=8 -f files.f --top fv_rx_buf_free
prep -top fv_rx_buf_free

[files]
../../../rtl/pkg/gys_cfg_pkg.sv
../../../rtl/common/gys_fifo.sv
../../../rtl/rx_buf/gys_rx_buf_free.sv
fv_rx_buf_free.sv
files.f
