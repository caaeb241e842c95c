// Checker of the FTQ and the file that binds it (compile with the RTL).
dv/assertions/ftq/wk_ftq_sva.sv
dv/assertions/ftq/wk_ftq_bind.sv
