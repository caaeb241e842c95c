# wk_fifo: k-induction proof of the harness wk_fifo_formal, in the configuration the core
# instantiates (DEPTH 4 with the data width of each core configuration) and in the unit test's
# other depths (1 and 3). Run from the repository root (the [files] paths start there).
# The task tagged cover checks that the harness's cover statements are reachable (mode cover).
[tasks]
depth4_w93
depth4_w90
depth3_w8
depth1_w8
cover_depth4_w93 cover

[options]
~cover: mode prove
~cover: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_verilog -sv -formal wk_formal_free.sv
depth4_w93: read_slang -G WIDTH=93 -G DEPTH=4 -f wk_fifo.f
cover_depth4_w93: read_slang -G WIDTH=93 -G DEPTH=4 -f wk_fifo.f
depth4_w90: read_slang -G WIDTH=90 -G DEPTH=4 -f wk_fifo.f
depth3_w8: read_slang -G WIDTH=8 -G DEPTH=3 -f wk_fifo.f
depth1_w8: read_slang -G WIDTH=8 -G DEPTH=1 -f wk_fifo.f
prep -top wk_fifo

[files]
wk_formal_free.sv dv/formal/wk_formal_free.sv
wk_fifo.sv rtl/common/wk_fifo.sv
wk_fifo_formal.sv dv/formal/fifo/wk_fifo_formal.sv
wk_fifo_formal_bind.sv dv/formal/fifo/wk_fifo_formal_bind.sv

[file wk_fifo.f]
--top wk_fifo
wk_fifo.sv
wk_fifo_formal.sv
wk_fifo_formal_bind.sv
