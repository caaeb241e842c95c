# wk_prio_enc: proof of the combinational harness wk_prio_enc_formal (one step: no state) for
# every N the core instantiates (4, 16, 32, 128) and the unit test's small sizes 1, 2, 3 and 5.
# Run from the repository root (the [files] paths start there).
[tasks]
n1
n2
n3
n4
n5
n16
n32
n128

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
n1: read_slang -G N=1 -f wk_prio_enc.f
n2: read_slang -G N=2 -f wk_prio_enc.f
n3: read_slang -G N=3 -f wk_prio_enc.f
n4: read_slang -G N=4 -f wk_prio_enc.f
n5: read_slang -G N=5 -f wk_prio_enc.f
n16: read_slang -G N=16 -f wk_prio_enc.f
n32: read_slang -G N=32 -f wk_prio_enc.f
n128: read_slang -G N=128 -f wk_prio_enc.f
prep -top wk_prio_enc

[files]
wk_arb_fixed.sv rtl/common/wk_arb_fixed.sv
wk_onehot_to_bin.sv rtl/common/wk_onehot_to_bin.sv
wk_prio_enc.sv rtl/common/wk_prio_enc.sv
wk_prio_enc_formal.sv dv/formal/prio_enc/wk_prio_enc_formal.sv
wk_prio_enc_formal_bind.sv dv/formal/prio_enc/wk_prio_enc_formal_bind.sv

[file wk_prio_enc.f]
--top wk_prio_enc
wk_arb_fixed.sv
wk_onehot_to_bin.sv
wk_prio_enc.sv
wk_prio_enc_formal.sv
wk_prio_enc_formal_bind.sv
