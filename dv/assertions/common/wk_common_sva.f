// Checkers of the common cells and the file that binds them into every instance (compile with
// the RTL).
dv/assertions/common/wk_ram_1p_sva.sv
dv/assertions/common/wk_ram_1r1w_sva.sv
dv/assertions/common/wk_clock_gate_sva.sv
dv/assertions/common/wk_sync_sva.sv
dv/assertions/common/wk_rst_sync_sva.sv
dv/assertions/common/wk_rst_gen_sva.sv
dv/assertions/common/wk_cdc_fifo_sva.sv
dv/assertions/common/wk_fifo_sva.sv
dv/assertions/common/wk_arb_rr_sva.sv
dv/assertions/common/wk_arb_fixed_sva.sv
dv/assertions/common/wk_onehot_to_bin_sva.sv
dv/assertions/common/wk_prio_enc_sva.sv
dv/assertions/common/wk_find_first_n_sva.sv
dv/assertions/common/wk_common_bind.sv
