# Unit test of wk_rename and wk_dispatch (see doc/rename.rst, unit test), one per configuration,
# so that both configurations are tested whatever CFG is.
UNIT_TESTS += rename_edge rename_sensor

RENAME_TB_SOURCES = rtl/pkg/wk_pkg.sv $(COMMON_TB_SOURCES) \
                    rtl/dec/wk_freelist.sv rtl/dec/wk_rename_map.sv rtl/dec/wk_ren_ckpt.sv \
                    rtl/dec/wk_rename.sv rtl/dec/wk_dispatch.sv \
                    dv/assertions/dec/wk_rename_sva.sv dv/assertions/dec/wk_freelist_sva.sv \
                    dv/assertions/dec/wk_dispatch_sva.sv dv/assertions/dec/wk_dec_bind.sv \
                    +incdir+dv/unit/rename dv/unit/rename/wk_ren_tb_pkg.sv \
                    dv/unit/rename/tb_rename.sv

test-rename_edge:
	@$(call verilator_test,rename_edge,tb_rename,rtl/pkg/wk_cfg_pkg_edge.sv \
	  $(RENAME_TB_SOURCES),+verilator+seed+21)

test-rename_sensor:
	@$(call verilator_test,rename_sensor,tb_rename,rtl/pkg/wk_cfg_pkg_sensor.sv \
	  $(RENAME_TB_SOURCES),+verilator+seed+22)
