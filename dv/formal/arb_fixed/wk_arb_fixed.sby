# wk_arb_fixed: proof of the combinational harness wk_arb_fixed_formal (one step: no state) for
# every N the core instantiates (2, 4, 5, 6, 8, 10, 12, 16, 20, 32, 128) and the unit test's 1
# and 3. Run from the repository root (the [files] paths start there).
[tasks]
n1
n2
n3
n4
n5
n6
n8
n10
n12
n16
n20
n32
n128

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
n1: read_slang -G N=1 -f wk_arb_fixed.f
n2: read_slang -G N=2 -f wk_arb_fixed.f
n3: read_slang -G N=3 -f wk_arb_fixed.f
n4: read_slang -G N=4 -f wk_arb_fixed.f
n5: read_slang -G N=5 -f wk_arb_fixed.f
n6: read_slang -G N=6 -f wk_arb_fixed.f
n8: read_slang -G N=8 -f wk_arb_fixed.f
n10: read_slang -G N=10 -f wk_arb_fixed.f
n12: read_slang -G N=12 -f wk_arb_fixed.f
n16: read_slang -G N=16 -f wk_arb_fixed.f
n20: read_slang -G N=20 -f wk_arb_fixed.f
n32: read_slang -G N=32 -f wk_arb_fixed.f
n128: read_slang -G N=128 -f wk_arb_fixed.f
prep -top wk_arb_fixed

[files]
wk_arb_fixed.sv rtl/common/wk_arb_fixed.sv
wk_arb_fixed_formal.sv dv/formal/arb_fixed/wk_arb_fixed_formal.sv
wk_arb_fixed_formal_bind.sv dv/formal/arb_fixed/wk_arb_fixed_formal_bind.sv

[file wk_arb_fixed.f]
--top wk_arb_fixed
wk_arb_fixed.sv
wk_arb_fixed_formal.sv
wk_arb_fixed_formal_bind.sv
