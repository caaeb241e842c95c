# wk_onehot_to_bin: proof of the combinational harness wk_onehot_to_bin_formal (one step: no
# state) for every N the core instantiates (4, 8, 16, 32, 128) and the small sizes 1, 2, 3 and
# 5. Run from the repository root (the [files] paths start there).
[tasks]
n1
n2
n3
n4
n5
n8
n16
n32
n128

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
n1: read_slang -G N=1 -f wk_onehot_to_bin.f
n2: read_slang -G N=2 -f wk_onehot_to_bin.f
n3: read_slang -G N=3 -f wk_onehot_to_bin.f
n4: read_slang -G N=4 -f wk_onehot_to_bin.f
n5: read_slang -G N=5 -f wk_onehot_to_bin.f
n8: read_slang -G N=8 -f wk_onehot_to_bin.f
n16: read_slang -G N=16 -f wk_onehot_to_bin.f
n32: read_slang -G N=32 -f wk_onehot_to_bin.f
n128: read_slang -G N=128 -f wk_onehot_to_bin.f
prep -top wk_onehot_to_bin

[files]
wk_onehot_to_bin.sv rtl/common/wk_onehot_to_bin.sv
wk_onehot_to_bin_formal.sv dv/formal/onehot_to_bin/wk_onehot_to_bin_formal.sv
wk_onehot_to_bin_formal_bind.sv dv/formal/onehot_to_bin/wk_onehot_to_bin_formal_bind.sv

[file wk_onehot_to_bin.f]
--top wk_onehot_to_bin
wk_onehot_to_bin.sv
wk_onehot_to_bin_formal.sv
wk_onehot_to_bin_formal_bind.sv
