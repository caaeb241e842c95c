// Checkers of rename and dispatch and the file that binds them (compile with the RTL).
dv/assertions/dec/wk_rename_sva.sv
dv/assertions/dec/wk_freelist_sva.sv
dv/assertions/dec/wk_dispatch_sva.sv
dv/assertions/dec/wk_dec_bind.sv
