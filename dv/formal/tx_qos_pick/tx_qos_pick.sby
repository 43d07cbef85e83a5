# gys_tx_qos_pick: NUM_VCS = 2 (TESTCHIP), 4 and 8 (SOCKET); every legal value but 1.
# Proved by k-induction (depth 4) with the age-order invariant; bitwuzla closes the step at
# 8 VCs in seconds, where yices takes minutes.
[tasks]
prove_v2 prove v2
prove_v4 prove v4
prove_v8 prove v8
cover_v2 cover v2
cover_v4 cover v4
cover_v8 cover v8

[options]
prove: mode prove
cover: mode cover
cover: depth 8
prove: depth 4
timeout 120

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
v2: read_slang -D SYNTHESIS -G NUM_VCS=2 -f files.f --top fv_tx_qos_pick
v4: read_slang -D SYNTHESIS -G NUM_VCS=4 -f files.f --top fv_tx_qos_pick
v8: read_slang -D SYNTHESIS -G NUM_VCS=8 -f files.f --top fv_tx_qos_pick
prep -top fv_tx_qos_pick

[files]
../../../rtl/pkg/gys_cfg_pkg.sv
../../../rtl/pkg/gys_pkg.sv
../../../rtl/tx_qos/gys_tx_qos_pick.sv
fv_tx_qos_pick.sv
files.f
