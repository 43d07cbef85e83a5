# gys_credit_tx: NUM_VCS = 2 (TESTCHIP); the VCs share no state (each has its R and C), so two
# VCs show their independence and stand for eight. The counts are the shipped 11 bits; the
# wrap of R past 2047 takes over 200 cycles of consumption, beyond the cover depth, and is
# covered by the unbounded proof.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 120

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f files.f --top fv_credit_tx
prep -top fv_credit_tx

[files]
../../../rtl/pkg/gys_cfg_pkg.sv
../../../rtl/pkg/gys_pkg.sv
../../../rtl/credit/gys_credit_tx.sv
fv_credit_tx.sv
files.f
