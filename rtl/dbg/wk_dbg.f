// Debug support: the JTAG debug transport module, the Debug Module and the trigger unit with
// its match modules, in dependency order.
// Included by the configuration lists after the shared packages and the common cells (it
// uses wk_sync, wk_rst_sync, wk_fifo and wk_cdc_fifo). Paths are relative to the repository
// root.
rtl/dbg/wk_dbg_dm_pkg.sv
rtl/dbg/wk_dbg_tap.sv
rtl/dbg/wk_dbg_dtm.sv
rtl/dbg/wk_dbg_dm_regs.sv
rtl/dbg/wk_dbg_dm_abs.sv
rtl/dbg/wk_dbg_dm_win.sv
rtl/dbg/wk_dbg_dm_sba.sv
rtl/dbg/wk_dbg_dm.sv
rtl/dbg/wk_dbg_trig.sv
rtl/dbg/wk_dbg_trig_exec.sv
rtl/dbg/wk_dbg_trig_lsu.sv
