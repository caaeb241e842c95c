# wk_btbpf_pfq: k-induction proof of the harness wk_btbpf_pfq_formal in the configuration of each
# core configuration: edge-application (PFQ_ENTRIES 8, chain tag 3 bits) and sensor-gateway
# (PFQ_ENTRIES 4, chain tag 2 bits), three candidates per cycle, each with its configuration
# package. The task tagged cover checks that the harness's cover statements are reachable
# (mode cover). Run from the repository root (the [files] paths start there).
[tasks]
edge
sensor
cover_edge cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -formal wk_formal_free.sv
edge: read_slang -G PFQ_ENTRIES=8 -G CHAIN_W=3 -G NCAND=3 wk_cfg_pkg_edge.sv -f wk_btbpf_pfq.f
sensor: read_slang -G PFQ_ENTRIES=4 -G CHAIN_W=2 -G NCAND=3 wk_cfg_pkg_sensor.sv -f wk_btbpf_pfq.f
cover_edge: read_slang -G PFQ_ENTRIES=8 -G CHAIN_W=3 -G NCAND=3 wk_cfg_pkg_edge.sv -f wk_btbpf_pfq.f
prep -top wk_btbpf_pfq

[files]
wk_formal_free.sv dv/formal/wk_formal_free.sv
wk_cfg_pkg_edge.sv rtl/pkg/wk_cfg_pkg_edge.sv
wk_cfg_pkg_sensor.sv rtl/pkg/wk_cfg_pkg_sensor.sv
wk_pkg.sv rtl/pkg/wk_pkg.sv
wk_btbpf_pkg.sv rtl/btbpf/wk_btbpf_pkg.sv
wk_btbpf_pfq.sv rtl/btbpf/wk_btbpf_pfq.sv
wk_btbpf_pfq_formal.sv dv/formal/btbpf_pfq/wk_btbpf_pfq_formal.sv
wk_btbpf_pfq_formal_bind.sv dv/formal/btbpf_pfq/wk_btbpf_pfq_formal_bind.sv

[file wk_btbpf_pfq.f]
--top wk_btbpf_pfq
wk_pkg.sv
wk_btbpf_pkg.sv
wk_btbpf_pfq.sv
wk_btbpf_pfq_formal.sv
wk_btbpf_pfq_formal_bind.sv
