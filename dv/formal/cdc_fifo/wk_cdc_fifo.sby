# wk_cdc_fifo: k-induction proof of the harness wk_cdc_fifo_formal with two free clocks
# (multiclock: each step is any change of either clock, so every ratio and phase is covered),
# for every configuration the core instantiates: DEPTH 8 with WIDTH 135 and 145, DEPTH 4 with
# WIDTH 6 and 85. Run from the repository root (the [files] paths start there).
# The task tagged cover checks that the harness's cover statements are reachable (mode cover).
[tasks]
depth8_w135
depth8_w145
depth4_w6
depth4_w85
cover_depth8_w135 cover

[options]
~cover: mode prove
~cover: depth 6
cover: mode cover
cover: depth 40
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -formal wk_formal_free.sv
depth8_w135: read_slang -G WIDTH=135 -G DEPTH=8 -f wk_cdc_fifo.f
cover_depth8_w135: read_slang -G WIDTH=135 -G DEPTH=8 -f wk_cdc_fifo.f
depth8_w145: read_slang -G WIDTH=145 -G DEPTH=8 -f wk_cdc_fifo.f
depth4_w6: read_slang -G WIDTH=6 -G DEPTH=4 -f wk_cdc_fifo.f
depth4_w85: read_slang -G WIDTH=85 -G DEPTH=4 -f wk_cdc_fifo.f
prep -top wk_cdc_fifo

[files]
wk_formal_free.sv dv/formal/wk_formal_free.sv
wk_sync.sv rtl/common/wk_sync.sv
wk_rst_sync.sv rtl/common/wk_rst_sync.sv
wk_cdc_fifo.sv rtl/common/wk_cdc_fifo.sv
wk_cdc_fifo_formal.sv dv/formal/cdc_fifo/wk_cdc_fifo_formal.sv
wk_cdc_fifo_formal_bind.sv dv/formal/cdc_fifo/wk_cdc_fifo_formal_bind.sv

[file wk_cdc_fifo.f]
--top wk_cdc_fifo
wk_sync.sv
wk_rst_sync.sv
wk_cdc_fifo.sv
wk_cdc_fifo_formal.sv
wk_cdc_fifo_formal_bind.sv
