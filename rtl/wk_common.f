// Wicklow-CPU shared file list, in dependency order (packages before their users).
// Included by each configuration's list (wk_edge.f, wk_sensor.f) after its wk_cfg_pkg.
// Paths are relative to the repository root.

// Shared definitions
rtl/pkg/wk_pkg.sv
rtl/pkg/wk_dbg_pkg.sv

// Common cells: RAM macro table, then cells used by other cells before their users
rtl/common/wk_ram_macro_pkg.sv
rtl/common/wk_sync.sv
rtl/common/wk_rst_sync.sv
rtl/common/wk_rst_gen.sv
rtl/common/wk_clock_gate.sv
rtl/common/wk_arb_fixed.sv
rtl/common/wk_arb_rr.sv
rtl/common/wk_onehot_to_bin.sv
rtl/common/wk_prio_enc.sv
rtl/common/wk_find_first_n.sv
rtl/common/wk_fifo.sv
rtl/common/wk_cdc_fifo.sv
rtl/common/wk_ram_1p_macro.sv
rtl/common/wk_ram_1r1w_macro.sv
rtl/common/wk_ram_1p.sv
rtl/common/wk_ram_1r1w.sv

// Simulation models of the ASAP7 RAM macros (synthesis uses their liberty views instead)
rtl/common/asap7/wk_sram_1p_model.sv
rtl/common/asap7/wk_regfile_model.sv
rtl/common/asap7/fakeram7_64x21.sv
rtl/common/asap7/fakeram7_64x25.sv
rtl/common/asap7/fakeram7_64x28.sv
rtl/common/asap7/fakeram7_64x256.sv
rtl/common/asap7/fakeram7_128x64.sv
rtl/common/asap7/fakeram7_256x32.sv
rtl/common/asap7/fakeram7_256x34.sv
rtl/common/asap7/fakeram7_256x256.sv
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeram_32x46.sv
rtl/common/asap7/fakeram_64x20.sv
rtl/common/asap7/fakeram_64x22.sv
rtl/common/asap7/fakeram_256x64.sv
rtl/common/asap7/fakeram_256x128.sv
rtl/common/asap7/fakeram_512x8.sv
rtl/common/asap7/fakeregfile_32x46.sv
rtl/common/asap7/fakeregfile_64x64.sv
rtl/common/asap7/fakeregfile_128x64.sv

// Unit packages
rtl/bpu/wk_bpu_pkg.sv
rtl/btbpf/wk_btbpf_pkg.sv
rtl/isu/wk_isu_pkg.sv
rtl/exu/wk_exu_pkg.sv
rtl/dcache/wk_dc_pkg.sv
rtl/lsu/wk_lsu_pkg.sv
rtl/rob/wk_rob_pkg.sv
rtl/rob/wk_csr_pkg.sv
rtl/mmu/wk_mmu_pkg.sv
rtl/fpu/wk_fpu_pkg.sv

// Prediction unit and FTQ
rtl/bpu/wk_bpu_bimodal.sv
rtl/bpu/wk_bpu_l1btb.sv
rtl/bpu/wk_bpu_l2btb_repl.sv
rtl/bpu/wk_bpu_btb_wq.sv
rtl/bpu/wk_bpu_l2btb.sv
rtl/bpu/wk_bpu_l2.sv
rtl/bpu/wk_bpu_l3btb.sv
rtl/bpu/wk_bpu_p5.sv
rtl/bpu/wk_bpu_l3.sv
rtl/bpu/wk_bpu_ras.sv
rtl/bpu/wk_bpu_upd.sv
rtl/bpu/wk_bpu_l1.sv
rtl/bpu/wk_bpu_hist.sv
rtl/bpu/wk_bpu_tage.sv
rtl/bpu/wk_bpu_ittage.sv
rtl/bpu/wk_bpu_p3.sv
rtl/bpu/wk_bpu_spec.sv
rtl/bpu/wk_bpu.sv
rtl/ifu/wk_ftq.sv

// L1-BTB prefetcher
rtl/btbpf/wk_btbpf_chain.sv
rtl/btbpf/wk_btbpf_trig.sv
rtl/btbpf/wk_btbpf_pfq.sv
rtl/btbpf/wk_btbpf_shadow_l1.sv
rtl/btbpf/wk_btbpf_shadow_pb.sv
rtl/btbpf/wk_btbpf_pfb.sv
rtl/btbpf/wk_btbpf_supp.sv
rtl/btbpf/wk_btbpf_engine.sv
rtl/btbpf/wk_btbpf.sv

// Debug support: transport, Debug Module, triggers (the CSR file, decode and the LSU use the
// trigger unit's modules)
-f rtl/dbg/wk_dbg.f

// Units
// Decode (the RVC expander is also used by the fetch unit) and the fetch unit
rtl/dec/wk_rvc_expand.sv
rtl/dec/wk_decoder.sv
rtl/dec/wk_decode.sv
rtl/ifu/wk_ifu_pkg.sv
rtl/ifu/wk_icache_mshr.sv
rtl/ifu/wk_icache.sv
rtl/ifu/wk_ifu_seq.sv
rtl/ifu/wk_ifu_align.sv
rtl/ifu/wk_ifu_resteer.sv
rtl/ifu/wk_ifu_ibuf.sv
rtl/ifu/wk_ifu.sv


// Rename and dispatch
rtl/dec/wk_rename_map.sv
rtl/dec/wk_freelist.sv
rtl/dec/wk_ren_ckpt.sv
rtl/dec/wk_rename.sv
rtl/dec/wk_dispatch.sv

// Issue and execution
rtl/isu/wk_iq_age.sv
rtl/isu/wk_iq_alloc.sv
rtl/isu/wk_issue_queue.sv
rtl/isu/wk_isu_busy.sv
rtl/isu/wk_isu_ldtrack.sv
rtl/isu/wk_isu_pipe.sv
rtl/isu/wk_isu_regfile.sv
rtl/isu/wk_isu_rf.sv
rtl/isu/wk_isu.sv
rtl/exu/wk_alu.sv
rtl/exu/wk_bru.sv
rtl/exu/wk_mul.sv
rtl/exu/wk_div.sv
rtl/exu/wk_exu.sv
rtl/fpu/wk_fpu_fma.sv
rtl/fpu/wk_fpu_misc.sv
rtl/fpu/wk_fpu_div.sv
rtl/fpu/wk_fpu.sv

// Load-store unit and D-cache
rtl/lsu/wk_lsu_dtlb.sv
rtl/lsu/wk_lsu_sq_search.sv
rtl/lsu/wk_lsu_lwp.sv
rtl/lsu/wk_lsu_viol.sv
rtl/lsu/wk_lsu_sq.sv
rtl/lsu/wk_lsu_lq.sv
rtl/lsu/wk_lsu_m1.sv
rtl/lsu/wk_lsu_m2.sv
rtl/lsu/wk_lsu_m3.sv
rtl/lsu/wk_lsu_touch.sv
rtl/lsu/wk_lsu_pipe.sv
rtl/lsu/wk_lsu_late.sv
rtl/lsu/wk_lsu_dev.sv
rtl/lsu/wk_lsu_amo.sv
rtl/lsu/wk_lsu_evt.sv
rtl/lsu/wk_lsu.sv
rtl/dcache/wk_dc_tag.sv
rtl/dcache/wk_dc_data.sv
rtl/dcache/wk_dc_fillsel.sv
rtl/dcache/wk_dc_mshr.sv
rtl/dcache/wk_dc_pf.sv
rtl/dcache/wk_dc_pfchk.sv
rtl/dcache/wk_dc_wbb.sv
rtl/dcache/wk_dc_clean.sv
rtl/dcache/wk_dc_amo.sv
rtl/dcache/wk_dc_slot.sv
rtl/dcache/wk_dc_walk.sv
rtl/dcache/wk_dc_wbuf.sv
rtl/dcache/wk_dc_pipe.sv
rtl/dcache/wk_dcache.sv

// ROB, commit, CSR file
rtl/rob/wk_csr_irq.sv
rtl/rob/wk_csr_counters.sv
rtl/rob/wk_csr_pmp.sv
rtl/rob/wk_csr_status.sv
rtl/rob/wk_csr_regs.sv
rtl/rob/wk_csr_buserr.sv
rtl/rob/wk_csr_debug.sv
rtl/rob/wk_csr.sv
rtl/rob/wk_rob_entries.sv
rtl/rob/wk_rob_event.sv
rtl/rob/wk_rob_commit.sv
rtl/rob/wk_rob.sv

// MMU
rtl/mmu/wk_pmp.sv
rtl/mmu/wk_pmp_check.sv
rtl/mmu/wk_tlb_plru.sv
rtl/mmu/wk_tlb.sv
rtl/mmu/wk_mmu_wcache.sv
rtl/mmu/wk_mmu_l2tlb.sv
rtl/mmu/wk_mmu_ptw.sv
rtl/mmu/wk_mmu.sv
// Power controller
rtl/pmu/wk_pmu_seq.sv
rtl/pmu/wk_pmu.sv

// Bus interface and AXI clock-domain crossing
rtl/biu/wk_biu_rd.sv
rtl/biu/wk_biu_wr.sv
rtl/biu/wk_biu.sv
rtl/biu/wk_axi_cdc.sv


// Top level
rtl/top/wk_core.sv
