// Checkers of the L1-BTB prefetcher and the file that binds them (compile with the RTL, after
// the common-cell checkers).
dv/assertions/btbpf/wk_btbpf_sva.sv
dv/assertions/btbpf/wk_btbpf_pfq_sva.sv
dv/assertions/btbpf/wk_btbpf_pfb_sva.sv
dv/assertions/btbpf/wk_btbpf_bind.sv
