# wk_pmu_seq: k-induction proof of the harness wk_pmu_seq_formal (the sequencer has no
# parameter). Run from the repository root (the [files] paths start there).
# The task cover checks that the harness's cover statements are reachable (mode cover).
[tasks]
prove
cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -f wk_pmu_seq.f
prep -top wk_pmu_seq

[files]
wk_pmu_seq.sv rtl/pmu/wk_pmu_seq.sv
wk_pmu_seq_formal.sv dv/formal/pmu_seq/wk_pmu_seq_formal.sv
wk_pmu_seq_formal_bind.sv dv/formal/pmu_seq/wk_pmu_seq_formal_bind.sv

[file wk_pmu_seq.f]
--top wk_pmu_seq
wk_pmu_seq.sv
wk_pmu_seq_formal.sv
wk_pmu_seq_formal_bind.sv
