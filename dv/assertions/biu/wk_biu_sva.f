// Checker of the bus interface and the file that binds it (compile with the RTL).
dv/assertions/biu/wk_biu_sva.sv
dv/assertions/biu/wk_biu_bind.sv
