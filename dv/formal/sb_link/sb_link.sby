# gys_sb_link: the module has no parameters (WIN = 4 packets, sequence numbers modulo 8, from
# gys_sb_pkg); the proof is of the shipped window.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
timeout 120

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -f files.f --top fv_sb_link
prep -top fv_sb_link

[files]
../../../rtl/sb/gys_sb_pkg.sv
../../../rtl/sb/gys_sb_link.sv
fv_sb_link.sv
files.f
