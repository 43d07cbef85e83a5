# gys_fifo: DEPTH 1 (the smallest), 4 (a power of two: pointers wrap by overflow) and 5 (not a
# power of two: pointers wrap by compare, the depth of the unit bench), WIDTH 4.
[tasks]
prove_d1 prove d1
prove_d4 prove d4
prove_d5 prove d5
cover_d1 cover d1
cover_d4 cover d4
cover_d5 cover d5

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d1: read_slang -D SYNTHESIS -G DEPTH=1 gys_fifo.sv fv_fifo.sv --top fv_fifo
d4: read_slang -D SYNTHESIS -G DEPTH=4 gys_fifo.sv fv_fifo.sv --top fv_fifo
d5: read_slang -D SYNTHESIS -G DEPTH=5 gys_fifo.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo

[files]
../../../rtl/common/gys_fifo.sv
fv_fifo.sv
