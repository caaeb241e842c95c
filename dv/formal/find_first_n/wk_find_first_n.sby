# wk_find_first_n: proof of the combinational harness wk_find_first_n_formal (one step: no
# state) for every (N, K) the core instantiates ((8, 3), (12, 3), (20, 3) in edge-application;
# (4, 2), (6, 2), (10, 2) in sensor-gateway) and the corner cases (1, 1) and (5, 5). Run from the
# repository root (the [files] paths start there).
[tasks]
n1_k1
n4_k2
n5_k5
n6_k2
n8_k3
n10_k2
n12_k3
n20_k3

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
n1_k1: read_slang -G N=1 -G K=1 -f wk_find_first_n.f
n4_k2: read_slang -G N=4 -G K=2 -f wk_find_first_n.f
n5_k5: read_slang -G N=5 -G K=5 -f wk_find_first_n.f
n6_k2: read_slang -G N=6 -G K=2 -f wk_find_first_n.f
n8_k3: read_slang -G N=8 -G K=3 -f wk_find_first_n.f
n10_k2: read_slang -G N=10 -G K=2 -f wk_find_first_n.f
n12_k3: read_slang -G N=12 -G K=3 -f wk_find_first_n.f
n20_k3: read_slang -G N=20 -G K=3 -f wk_find_first_n.f
prep -top wk_find_first_n

[files]
wk_arb_fixed.sv rtl/common/wk_arb_fixed.sv
wk_find_first_n.sv rtl/common/wk_find_first_n.sv
wk_find_first_n_formal.sv dv/formal/find_first_n/wk_find_first_n_formal.sv
wk_find_first_n_formal_bind.sv dv/formal/find_first_n/wk_find_first_n_formal_bind.sv

[file wk_find_first_n.f]
--top wk_find_first_n
wk_arb_fixed.sv
wk_find_first_n.sv
wk_find_first_n_formal.sv
wk_find_first_n_formal_bind.sv
