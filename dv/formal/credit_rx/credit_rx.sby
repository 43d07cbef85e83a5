# gys_credit_rx: NUM_VCS = 2 at TESTCHIP's row and buffer (ROW_W 128, one slot per page, 128
# pages), and at a 512-bit row (four slots per page, 32 pages), where the page rounding counts.
# Proved by k-induction at depth 1 (the harness's assertions are immediate, so each step is
# checked in its own cycle) with the invariants a_h_* of the harness; bitwuzla closes the step
# in about 40 s of CPU; yices (depth 1 to 3) and abc pdr were stopped after five minutes
# without a result.
[tasks]
prove_tc prove tc
prove_s4 prove spr4
cover_tc cover tc
cover_s4 cover spr4

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
tc: read_slang -D SYNTHESIS -f files.f --top fv_credit_rx
spr4: read_slang -D SYNTHESIS -G ROW_W=512 -f files.f --top fv_credit_rx
prep -top fv_credit_rx

[files]
../../../rtl/pkg/gys_cfg_pkg.sv
../../../rtl/pkg/gys_pkg.sv
../../../rtl/common/gys_rr_arb.sv
../../../rtl/credit/gys_credit_rx.sv
fv_credit_rx.sv
files.f
