# wk_arb_rr: k-induction proof of the harness wk_arb_rr_formal for every N the core
# instantiates (2 and 5 in edge-application, 2 and 4 in sensor-gateway) and the unit test's 3
# and 8. Run from the repository root (the [files] paths start there).
# The task tagged cover checks that the harness's cover statement is reachable (mode cover).
[tasks]
n2
n3
n4
n5
n8
cover_n5 cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_verilog -sv -formal wk_formal_free.sv
n2: read_slang -G N=2 -f wk_arb_rr.f
n3: read_slang -G N=3 -f wk_arb_rr.f
n4: read_slang -G N=4 -f wk_arb_rr.f
n5: read_slang -G N=5 -f wk_arb_rr.f
cover_n5: read_slang -G N=5 -f wk_arb_rr.f
n8: read_slang -G N=8 -f wk_arb_rr.f
prep -top wk_arb_rr

[files]
wk_formal_free.sv dv/formal/wk_formal_free.sv
wk_arb_fixed.sv rtl/common/wk_arb_fixed.sv
wk_arb_rr.sv rtl/common/wk_arb_rr.sv
wk_arb_rr_formal.sv dv/formal/arb_rr/wk_arb_rr_formal.sv
wk_arb_rr_formal_bind.sv dv/formal/arb_rr/wk_arb_rr_formal_bind.sv

[file wk_arb_rr.f]
--top wk_arb_rr
wk_arb_fixed.sv
wk_arb_rr.sv
wk_arb_rr_formal.sv
wk_arb_rr_formal_bind.sv
