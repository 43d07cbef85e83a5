# gys_rr_arb: N = 2 (TESTCHIP VCs), 3 (not a power of two, the unit bench) and 8 (SOCKET VCs).
[tasks]
prove_n2 prove n2
prove_n3 prove n3
prove_n8 prove n8
cover_n2 cover n2
cover_n3 cover n3
cover_n8 cover n8

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n2: read_slang -D SYNTHESIS -G N=2 gys_rr_arb.sv fv_rr_arb.sv --top fv_rr_arb
n3: read_slang -D SYNTHESIS -G N=3 gys_rr_arb.sv fv_rr_arb.sv --top fv_rr_arb
n8: read_slang -D SYNTHESIS -G N=8 gys_rr_arb.sv fv_rr_arb.sv --top fv_rr_arb
prep -top fv_rr_arb

[files]
../../../rtl/common/gys_rr_arb.sv
fv_rr_arb.sv
