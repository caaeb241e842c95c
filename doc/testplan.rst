Test plan
=========

Each feature and requirement figure maps to the program, cover point and make target that
check it. A top-level test exists for both configurations: ``test-top_edge_<test>`` and
``test-top_sensor_<test>``; every one compares every retired instruction with Spike
(``doc/testbench.rst``), so each test checks correct execution as well as its own feature.

Correct execution
-----------------

The requirement: every test program retires the same sequence as Spike ``--log-commits``.
Lockstep comparison in every top-level test; ``test-top_<cfg>_spike_xcheck`` compares the
retire logs of the deterministic programs with standalone Spike.

================================ ============================================= ===============
feature                          program (top-level test)                      cover point
================================ ============================================= ===============
RV64I register and immediate     ``isa_alu``                                   class alu,
arithmetic, shifts, compares,                                                  alu_imm,
lui, auipc                                                                     lui_auipc
word instructions                ``isa_word``                                  class word
loads and stores, every size     ``isa_ldst``, ``axi_stress_ldst`` (stress     mem kind x size
and sign, offsets                profile)
M extension, division by zero,   ``isa_muldiv``                                class mul, div
overflow
every RV64C instruction          ``isa_rvc``                                   rvc quadrants,
                                                                               class compressed
A extension: AMOs, LR/SC         ``isa_amo``                                   class amo, lr_sc
AMOs and LR/SC in U and S mode,  ``priv_amo_sys`` (every AMO of both widths    class amo,
system instructions in U mode    and LR/SC in U mode, LR/SC and an AMO in S,   lr_sc x priv;
                                 ecall, ebreak, wfi, sret, mret, sfence.vma    trap ecall_u,
                                 in U mode, each trapping to M)                breakpoint,
                                                                               illegal x u
decode-time resteer of a         ``bpu_redirect_kinds`` (a trained ``beq``     flush resteer
conditional branch, indirect     rewritten with a new target, a trained        cond,
calls with changing targets      jump rewritten as a branch not taken; an      mispredict
                                 indirect call alternating between two         icall
                                 targets, then in runs of four)
branches, jumps, loops, indirect ``br_patterns`` (24-deep call chain beyond    class branch,
jumps, returns                   the 16-entry return stack, recursion, a       jal, jalr
                                 mispredicted return)
CSR access, read-only and        ``csr_access``                                class csr;
lower-privilege violations,                                                    trap illegal x
counter enables                                                                priv
every synchronous exception      ``trap_sync``, ``axi_err``, ``dev_access``    trap cause x
                                                                               priv
delegation, mret/sret, M/S/U     ``trap_deleg``                                trap cause x
                                                                               priv (S, U)
interrupts of all four lines,    ``irq_tbdev``                                 interrupt
masking, priority, delegation                                                  causes
interrupt latency in loops of    ``irq_store_loop`` (two stores hitting in the interrupt
stores: taken before the next    D-cache, ``addi``, ``bnez``, 700 iterations),  mei
store that reaches the ROB       ``irq_dev_loop`` (one device byte store to
head, never between a started    the testbench device's WCOUNT, ``addi``,
device store and its commit      ``bnez``, 250 iterations; WCOUNT must grow
                                 by exactly 250); the line rises 200 cycles
                                 into the loop and the handler's latency
                                 (mcycle, from the rise to its first
                                 instruction) must not exceed 400 core
                                 cycles: the synchronizer and the interrupt
                                 register, at most one head op the LSU had
                                 started (a D-cache hit, or one device
                                 write), trap and flush, the handler's
                                 I-cache miss and the IRQ_SET write's own
                                 way to the device, which the figure
                                 includes; core only (mcycle, WCOUNT).
                                 Measured: 40 and 84 cycles on
                                 edge-application, 43 and 128 on
                                 sensor-gateway (9,583 and 11,775 on
                                 edge-application while the commit unit
                                 took interrupts only before a head op
                                 other than ``FU_LSU``)
WFI wake with and without trap   ``irq_wfi``                                   interrupt mti,
                                                                               mei
WFI light idle and wake from     ``pm_wfi_wake`` (wake monitor judges the      interrupt
each line; Q-Channel accept with worst latency against 12), ``pm_qch_accept``  causes
dirty lines and from WFI, deny   (memory image compared with Spike at every
on a pending interrupt, the race acceptance), ``pm_qch_deny``,
of a request with a wake,        ``qch_traffic`` (``rand_mem_1`` with a
quiesce under traffic, reset in  quiesce every 2500 cycles), ``qch_reset_a``,
Q-Channel states                 ``qch_reset_b`` (resets while quiesces come
                                 every 500-700 cycles); bound checkers:
                                 ``wk_pmu_sva`` (gates closed in idle and
                                 stopped, LPI rules), ``wk_core_pmu_sva`` (no
                                 LQ/SQ write on a blocked edge, no work in a
                                 gated unit while gated, a prefetch trigger
                                 held at the prefetcher's input taken at the
                                 wake); ``pm_idle_trig`` (48 rounds of light
                                 idle entered while the front end still
                                 predicts; fails below one held trigger)
store-to-load forwarding,        ``lsu_forward``, ``rand_mem_*``,              mem kind x size
partial overlap                  ``axi_stress_mem``
memory-ordering violations and   ``lsu_order_replay`` (ordering replays with   -
the load-wait predictor          the predictor on and off, mhpmcounter3 on
                                 event 10; fails unless the run without the
                                 predictor replays in half of its 64
                                 iterations and the predictor removes three
                                 quarters of them), ``rand_alias_1`` (stores
                                 whose address waits for a divide, loads of
                                 the same bytes, on 128 bytes),
                                 ``rand_lsq_1``, ``rand_lsq_2`` (mixed widths
                                 on four lines: late store addresses and data,
                                 partial overlaps, AMOs)
forwarded store that faults      ``lsu_fwd_fault`` (whole, part, a load        trap store
                                 speculating past the late store address, a    access
                                 forwarded value feeding a branch and a load)
store dropped at its drain       ``lsu_store_err`` (a transient SLVERR of one  -
after a refill error             read burst armed through the testbench
                                 device; wkbuserr, wkbuserraddr, the
                                 interrupt level, later stores drain)
bus-error read-and-clear         ``buserr_swap`` (``csrrw`` on wkbuserr in a   -
against an error between the     loop with a device store, one write-back
read and the write; the          error per round swept over 24 AXI cycles
driver's take                    after the store's response: every error read
                                 once, fields and address), ``buserr_take``
                                 (the driver's take, two errors per round, the
                                 second swept against the take of the first)
AXI SLVERR/DECERR on fills and   ``axi_err``, ``axi_slow_err`` (slow profile), trap load/store
stores, device DECERR            ``trap_sync``                                 access
device accesses of every size,   ``dev_access``                                mem kind x size
atomics and fetch on device
fence.i and modified code        ``fencei_smc``                                class fence
custom CSRs: wkctrl mask and     ``csr_custom`` (every access executed and     class csr
reset, bus-error registers,      compared by Spike, which models wkctrl)
illegal custom addresses
prediction unit, directed        ``bpu_fencei_pf``, ``bpu_hist_repair``,       class branch,
(below)                          ``bpu_jalr_kind``, ``bpu_nonbranch``          jalr, fence
F and D arithmetic: FMA family,  ``isa_fp_arith`` (hard-operand table, five    -
add, sub, mul, div, sqrt, every  modes through frm, every static mode, flags
rounding mode, flags             after every op, a full-rate FMA block)
F and D conversions, compares,   ``isa_fp_misc``                               -
min/max, sign injection, class,
moves, NaN-boxing, FP loads and
stores (also compressed)
mstatus.FS states, FP CSRs,      ``fp_state``                                  trap illegal x
reserved frm, illegal FP ops                                                   priv
under FS Off, context switch of
the FP registers with a trap
random streams (fixed seeds)     ``rand_int_1``, ``rand_int_2``,               all
                                 ``rand_br_1``, ``rand_br_2``,
                                 ``rand_mem_1``, ``rand_mem_2``,
                                 ``rand_csr_1``, ``rand_mix_1``,
                                 ``rand_mix_2``, ``rand_alias_1``,
                                 ``rand_fp_1``, ``rand_fp_2`` (FP mixed with
                                 integer, branch and memory code),
                                 ``rand_lsq_1``, ``rand_lsq_2``,
                                 ``rand_mmu_1`` to ``rand_mmu_3``
every trap cause, delegation,    ``trap_fetch``, ``trap_edge``,                trap cause x
mret/sret with MPRV, CSR rules,  ``trap_illegal``, ``trap_tvm``, ``trap_mem``, priv,
interrupt priority, WFI with TW, ``trap_xret``, ``csr_rules``, ``irq_prio``,   interrupt
fences, exact counters           ``irq_wfi_tw``, ``irq_storm``,                causes
                                 ``fence_order``, ``csr_counters`` (table in
                                 the ROB section)
Sv39 in S and U with 1 GiB,      ``mmu_sv39``, ``mmu_fault``, ``mmu_sum``,     trap cause x
2 MiB and 4 KiB pages; every     ``rand_mmu_1`` to ``rand_mmu_3`` (random      priv
page-fault cause; SUM, MXR, MPRV tables of two ASIDs, faults checked by the
                                 handler, sfence.vma forms, satp switches)
ASIDs, global pages, every       ``mmu_sfence``                                -
``sfence.vma`` form, satp switch
PMP: NA4, TOR, NAPOT, priority,  ``mmu_pmp``                                   trap load/store
lock, fetch/load/store/walk                                                    /fetch access
faults
Debug Module window outside      ``dbg_win_fault`` (no AXI read of the         trap load/store
debug mode: fetch, load, store,  window: ``+axi_ar_forbid``)                   /fetch access
LR, SC, AMO faults in M, MPRV
and U mode
TLB thrashing, both TLBs and     ``mmu_thrash``                                -
walkers busy
A/D bits: Svade faults with      ``mmu_ad``                                    trap load/store
``menvcfg.ADUE`` 0, hardware                                                   /fetch page
update with ADUE 1 (load, store,
AMO, LR/SC, fetch), no A on a
permission fault, PTE rewritten
and fenced, dirty PTE line
PTE stores seen by the walk      ``mmu_ptstore``                               -
right after ``sfence.vma`` (no
D-cache clean): data, code and
2 MiB remaps
PMP boundary inside a fetch      ``mmu_pmp_fetch``                             trap fetch
access: instructions before it                                                 access
run, the first with a parcel in
it faults (also straddling)
selectivity of each              ``mmu_sfence_sel`` (core only: it counts      -
``sfence.vma`` form (address,    TLB misses with the event counters)
ASID, both, all; global pages
kept)
D set only for stores that       ``mmu_dirty_irq`` (timer interrupts; the      -
perform, under interrupts        handler reads the PTEs)
TLB miss events: a DTLB miss     ``mmu_tlb_events`` (core only: Spike does not -
counted for each new data page   model the events)
(M mode, MPRV), none in the
ITLB from untranslated M-mode
fetches, an ITLB miss for each
new code page (S mode); a
hardware D update replaces the
entry that hit (no other page
misses afterwards)
a walk started by a wrong-path   ``mmu_stale_walk`` (core only: it reads the   -
load and held on AXI across a    testbench's count of held reads; AXI reads
``satp`` write to a second table of the first table held 700 AXI cycles by
of the same ASID and 7, then 15  ``+axi_rhold``)
``sfence.vma``: the load after
them reads the second table's
page
reset under traffic              ``reset_traffic`` (``rand_mem_2``, resets     -
                                 at core cycle 3000)
reset of the core alone under    ``core_reset_a``, ``_b``, ``_c``              -
traffic: every AXI4 rule kept at (``core_reset_traffic``, ``rst_core_ni`` low
the port (protocol checker),     5 to 34 core cycles from core cycle 2,500,
answers of older transactions    4,000 or 6,000 with two AXI transactions
dropped, no ID reused before its outstanding, ``rst_axi_ni`` high); the
answer (``wk_biu_sva``), the     program runs again from the reset vector
second pass as Spike's           against Spike; ``core_reset_d``
                                 (sensor-gateway: from core cycle 5,000,
                                 held 3 core cycles)
signals between the core         bound checker ``wk_core_rst_sva`` in every    -
clock's reset domains (core,     top-level test; a reset between core edges:
bus interface and core side of   ``core_reset_<a|b|c|d>``,
the AXI crossing, Debug Module)  ``dbg_sba_reset_<d>`` (``dbg_sba_reset_3``
change only at a core clock      on sensor-gateway: 3 core edges after the
edge, except at power-on (all    system bus read's R beat, held 3 core
three reset ports low): each     cycles), ``reset_traffic``, ``qch_reset_a``,
request, answer and payload      ``qch_reset_b`` (core and Debug Module
(judged with its valid), the     resets together); the hart reset at a core
AXI channels, the window         edge under line traffic: ``dbg_hartreset``,
accesses and system bus answers  ``dbg_resethalt``, ``dbg_ndmreset``; not
into the Debug Module, its       covered: a reset between edges during window
window ready and payloads (its   accesses or device accesses (no program
valids: ``wk_dbg_dm_sva``), the  makes them under a reset of the core alone)
resets sampled as data
retire width                     every test                                    records per
                                                                               cycle 1..W
================================ ============================================= ===============

Every test runs from random initial state (``+verilator+rand+reset+2``), with the AXI clock
ratio and phase, reset release times and AXI timing drawn from the test's seed, and with all
assertions on.

Requirement figures
-------------------

Each performance program prints its figure and the requirement's target as
``PERF <name> <figure> <unit> target <relation> <target>`` (``wk_report`` prints ``>=``,
``wk_report_max`` ``<=``; ``target none`` is a figure printed only). Every top-level run goes
through ``dv/tests/wk_progs.py top``, which echoes the run and then judges each PERF line: on
edge-application a figure that misses its target fails the test, and so does a PERF line it
cannot read; on sensor-gateway, for which the specification sets no target, the figures are
printed only. The rule is in the test flow, not in the programs, so a new program is judged
as soon as it prints its PERF lines. The targets are typed into the programs from the
requirements. The unit tests judge their FIGURE lines themselves (``test-iq``, ``test-bpu``).
The prediction-unit programs of the second table also judge themselves: each is built twice,
``<prog>_judged`` (``-DWK_JUDGE``, run by ``test-top_edge_<prog>``) also fails with its own fail
code when the figure misses the target typed into the program, and ``<prog>``
(``test-top_sensor_<prog>`` and the reference-core run of ``test-sb_programs``) only prints.
They set the control register ``wkctrl`` (``sw/wk_csr.h``) and count events with
``mhpmcounter3`` upward (``doc/registers.rst``).

======================================== ================== ================= =============
requirement                              program            figure            target
======================================== ================== ================= =============
IPC on an L1-resident integer checksum   ``perf_fletcher``  ipc x1000         >= 1600
kernel (Fletcher-64, 4 KiB, C at -O2)
one prediction per cycle, no bubble on   ``perf_branch``    cycles per taken  <= 1000
L1-BTB taken hits                                           branch x1000
load-to-use on a hit                     ``perf_ptrchase``  cycles per load   <= 3000
                                                            x1000
L1-BTB miss hitting the L2-BTB: at most  ``perf_l2btb``     bubbles per       <= 3000
three bubbles                                               L2-BTB hit x1000
prefetcher removes 25 % of L1-BTB demand ``perf_region``    miss reduction    >= 25 %
misses on the region-transition kernel   (judged, below)    in percent
four misses in flight at 80 % of AXI     ``perf_stream``    read bandwidth    >= 800;
read bandwidth (streaming read)          (``lat8``)         use x1000; mean   >= 3500
                                                            busy read MSHRs
                                                            x1000
fetch within 12 core cycles of a wake    ``pm_wfi_wake``    core cycles from  <= 12
interrupt after WFI                      (wake monitor)     the line's edge
                                                            to the I-cache
                                                            read (worst)
======================================== ================== ================= =============

L2-BTB hit (``perf_l2btb``): a chain of 128 jumps and a loop branch, 129 blocks of their own
per iteration, every one an L1-BTB miss and an L2-BTB hit once warm; the figure is the
difference of a timed run of 24 and one of 48 iterations, so each iteration should cost 516
cycles (four per block). Both timed runs go through one function called from one loop, whose
counter reads wait behind four dependent divides, so that the front end, which runs ahead of
the serializing reads, has stopped on a full FTQ with the same blocks and prediction state
when mcycle is read. Timed from different call sites, right after the previous run's reads,
the two runs started with the front end 29 and 25 cycles into the chain (a cold call found
by a decode-time resteer, a partial-tag alias of a block of the calling code), and the
difference reported 3.001 bubbles although every iteration cost 516 cycles (traced on
edge-application; sensor-gateway read 2.998). Measured now: 12384 cycles for 24 iterations,
3.000 bubbles, one demand miss and one override per block on both configurations, and the
same with other test seeds (three on edge-application, two on sensor-gateway).

Streaming read (``perf_stream``): the kernel loads every 8-byte word of a 128 KiB buffer
(four times the edge-application D-cache) in address order and sums it (the sum is checked);
the last 1920 of its 2048 lines are timed. It runs with the AXI agent's ``lat8`` profile: a
fixed first-beat read latency of 8 AXI cycles from the AR handshake (40 ns at 200 MHz, a
short DRAM path), the slave always ready, and the AXI clock at half the core clock
(``+axi_period_ps=5000``). The bandwidth figure is the buffer's bytes per core cycle over the
8 bytes per core cycle the 128-bit port carries at that ratio; the misses in flight are the
mean of the D-cache's occupancy event ``EVT_DC_MSHR_OCC`` (busy read MSHRs summed each cycle
by an hpm counter) over the timed cycles. ``top_edge_perf_stream`` judges both against the
requirement (the test flow's PERF judge: at least 800 and 3500 x1000);
``top_sensor_perf_stream`` prints them only; ``top_<cfg>_perf_stream_fast`` runs the same
kernel with the always-ready ``fast`` profile as a second figure, judged the same way. In the
full run: 60.9 % and 2.60 busy MSHRs (``lat8``), 61.7 % and 1.88 (``fast``), both below the
targets and in the known issues; the D-cache unit test measures the same kernel shape at the
same latency (``dc_stream_pf_lat8_rd_bw_pct``, 74 %).

Prediction-unit programs (``dv/tests/cases``), judged on edge-application:

===================== ============================================================= ==============
program               what it runs and measures                                     target
===================== ============================================================= ==============
``perf_region``       region-transition kernel: a loop of 24 calls, one per 4-byte  at least 25 %
                      slot, to 24 small functions, each a three-iteration loop      fewer L1-BTB
                      (loop exit) and a branch that alternates with the outer       demand misses
                      iteration: about 120 block lookups over 144 blocks per        with the
                      iteration, more than the L1-BTB holds. Eight measured         prefetcher
                      iterations with ``wkctrl.BTB_PREFETCH`` clear, then set;      than without
                      ``EVT_L1BTB_DEMAND_MISS`` of each, the reduction in percent
                      (``EVT_PFB_HIT`` and ``EVT_BTB_PF_ISSUE`` printed)
``perf_tage``         four branches with periods 2, 3, 4 and 6, a branch on a       mispredicts
                      xorshift bit and a branch repeating it, each the last         with the
                      instruction of its 32-byte region; 192 measured iterations    predictor at
                      with ``wkctrl.TAGE`` clear, then set; ``EVT_BR_MISPREDICT``   most half of
                      per 1000 conditional branches of each and their ratio         those without
``perf_indirect``     interpreter loop: one ``jr`` to 8 handlers in the repeating   at least 900
                      16-step sequence 0..7, 7 5 3 1 6 4 2 0; 512 dispatches after  of 1000
                      256 of warm-up, every mispredict of the window charged to     dispatches
                      the dispatch; also run with ``wkctrl.ITTAGE`` clear           predicted
                      (printed)                                                     right
``bpu_hist_repair``   B1 (period 3, overridden by the TAGE-class predictor at P3),  at most 650
                      B2 (xorshift bit: mispredicted right after B1's override),    mispredicts
                      B3 repeating B1 two history bits later: B3 is predicted       per 1000
                      right only if B2's mispredict restores the history with       iterations;
                      B1's overridden bit. 384 iterations, predictor on (judged)    overrides at
                      and off (printed)                                             least 1 per 8
===================== ============================================================= ==============

Directed prediction-unit programs, self-checking on the path taken, with exact event counts
(both configurations; on the core only, as the reference core perturbs counters):

===================== ===========================================================================
program               checks
===================== ===========================================================================
``bpu_fencei_pf``     fence.i racing stale prefetched entries: block X (``j X_old``) is the return
                      point of call C; a chain of jumps in the L1-BTB sets of C and X evicts both
                      to the L2-BTB; the next call of C hits the L2-BTB and triggers a prefetch of
                      X; the callee waits 0 to 32 iterations (the prefetch queued, reserved, in
                      flight or arrived), rewrites X into ``j X_new`` and executes fence.i, then
                      returns to X. Every trial must take X_new, and no prefetch-buffer hit
                      (``EVT_PFB_HIT``) may be counted from after the fence to the end of X_new
``bpu_jalr_kind``     one block address holds ``jr t0`` rewritten into ``ret`` (a return predicted
                      as an indirect jump), then ``ret`` rewritten into ``jr t0`` (the reverse):
                      the first call after each rewrite has exactly one decode-time resteer
                      (``EVT_RESTEER``) and at most one mispredict, the six calls after it none,
                      counted up to the return of F's caller (return-stack repair)
``bpu_nonbranch``     a conditional branch replaced by a nop, predicted taken (``beq zero,
                      zero``) and predicted not taken (taken once, then not): four rounds of the
                      block and a chain of six jumps that evicts its L1-BTB set; exactly one
                      resteer in the rounds (the entry is removed from the L1-BTB and, through
                      its way hint, from the L2-BTB); demand misses of the rounds printed
===================== ===========================================================================

Results of the full run (``make test-top_<cfg>_<prog>``), edge-application: ``perf_region``
passes, 44 % fewer demand misses with the prefetcher; ``perf_tage`` passes, mispredict ratio
on/off 0.245; ``bpu_hist_repair`` passes (557 per 1000 iterations, at most 650);
``bpu_nonbranch``, ``bpu_fencei_pf`` and ``csr_custom`` pass; ``perf_indirect`` fails with
306 of 1000 dispatches right (target 900) and ``bpu_jalr_kind`` fails with code 0x65 (the
repeated calls after the rewrite); both are in the known issues. Sensor-gateway (printed):
``perf_region`` 24 %, ``perf_tage`` ratio 0.249, ``perf_indirect`` 373 of 1000.
Corner cases of the requirements
--------------------------------

================================================ =============================================
corner case                                      test
================================================ =============================================
prefetch-buffer reservation in flight with a     not yet written (needs the prefetcher and its
demand miss for the same block and a mispredict  counters; unit testbench of the prediction
flush                                            unit)
satp write or sfence.vma during a walk           generation rule checked by the MMU's bound
                                                 checkers (``a_ans_fresh``, ``a_wc_fresh``,
                                                 ``a_no_ans_on_adv``) in every program;
                                                 forced at every cycle of a walk, from the
                                                 first lookup to one cycle after the fill,
                                                 for the DTLB and the ITLB, each fence form
                                                 and a ``satp`` write, with the PTEs read
                                                 from memory, from the D-cache, and with the
                                                 walk ending in an A/D update:
                                                 ``test-mmu_edge``, ``test-mmu_sensor``
                                                 (directed trials); a walk held by the
                                                 memory across 1 to 24 advances (held-walk
                                                 trials of the same tests, and
                                                 ``mmu_stale_walk`` on the core)
prefetch-buffer reservation in flight with a     ``test-btbpf``/``test-btbpf_sensor`` phase
demand miss for the same block and a mispredict  "corner": the P1 probe of a block granted one
flush                                            or two cycles before (reserved), its P3 check
                                                 two cycles later, with trap and replay flushes
                                                 in the same and adjacent cycles (the
                                                 prefetcher must ignore them); the check must
                                                 hit (``testplan_bpu.rst``). At the prediction
                                                 unit's ports (wait, P4 use) not yet covered
satp write or sfence.vma during a walk           ``test-mmu_edge``, ``test-mmu_sensor``
                                                 (directed trials, see above)
forwarded store that later faults                ``axi_err`` (store to an error window with a
                                                 younger load of the same address),
                                                 ``lsu_fwd_fault`` (four forms, eight lines);
                                                 ``test-lsu_edge``/``test-lsu_sensor``: a load
                                                 forwarded from a store whose line fails to
                                                 fill (identity map and a translated window),
                                                 flushed by the store's trap (LSU unit test)
Q-Channel request in the cycle of a wake         ``pm_qch_deny`` (top level: a dirty line
interrupt with a write-back on AXI               evicted while the memory agent holds write
                                                 responses, then QREQ_IRQ raises the request
                                                 and the interrupt in one core cycle; denied,
                                                 interrupt taken, the line reads back), and
                                                 ``test-pmu``/``test-pmu_sensor`` (a wake
                                                 aimed at the cycle the synchronized request
                                                 reaches the sequencer, bus interface busy)
fence.i racing stale prefetched BTB entries      ``bpu_fencei_pf`` (top level, 13 race
                                                 distances), ``fencei_smc``, and the
                                                 "fence racing" phase of ``test-btbpf``
                                                 (fence.i with the request queued, in E2, in
                                                 R1 and R2)
================================================ =============================================

Debug at the top level
----------------------

Programs ``dbg_*`` (``dv/tests/cases``, ``WK_DBG_PROGS`` in ``dv/tests/test.mk``), every one
on sensor-gateway and ``dbg_examine``, ``dbg_step``, ``dbg_bkpt``, ``dbg_ebreak`` and
``dbg_halt_loop`` also on edge-application (``WK_DBG_PROGS_edge``: the sessions take 50 to
300 s of CPU each, and CI must end within its two-processor limit;
``make test-top_<cfg>_dbg_<name>``), ask the testbench's debugger for sequences through the
device register ``DBG_SEQ`` and check their effects after
``DBG_DONE`` counts them finished (``testbench.rst``, Debugger). The debugger drives the core's
JTAG port through the JTAG agent, with the DTM's protocol; its sequences (``dv/tests/dbg/seq``)
check every DM register value against the model of the specification in
``wk_dbg_tb_pkg`` and every hart value (GPR, FPR, CSR, dpc, memory) against the Spike hart at
the halt point. Spike stays on: records of debug mode are not compared, the debugger's writes
are applied to Spike before the resume, and every record after it is compared as in every
other program.

``dbg_examine`` (sequence 1)
    IDCODE, dtmcs, activation, havereset 1 after the DM's reset and its acknowledgement; hartinfo,
    abstractcs, sbcs, authdata, abstractauto, dmstatus and haltsum0 against the model; hart 1
    nonexistent (hartsel reads back); cmderr 4 for a command while running; three halts and resumes
    while the program counts and checks memory (dcsr cause 3, dpc, ra, sp, a0, s2, mstatus against
    Spike); cmderr 2 for aarsize 128, aarpostincrement, quick access, access memory and regno
    0x1040; a command ignored while cmderr is set; haltreq while halted
``dbg_gpr`` (sequence 2)
    every GPR read (64 and 32 bits) against Spike, written and read back with 64 and with 32 bits,
    x0 stays 0; s2 to s11 keep patterns, the program checks them
``dbg_fpr`` (sequence 3)
    every FPR read (64 and 32 bits) against Spike, written and read back; the program checks the 32
    patterns and ``mstatus.FS`` Dirty
``dbg_csr`` (sequence 4)
    mstatus, misa, mtvec, mepc, mscratch, mcause, mtval (64 and 32 bits) against Spike, misa against
    ``registers.rst`` and read-only; mepc, mscratch, mstatus written (the program checks them);
    dscratch0 holds s0; dcsr fields, stoptime and stopcount bits, ``stoptime_o``; an unmapped CSR
    gives cmderr 3 and leaves mcause, mepc, mtval; dpc read and moved to ``dbg_csr_resume``, where
    the program goes on
``dbg_progbuf`` (sequence 5)
    program-buffer loads of every size (against Spike's memory), stores of every size (applied to
    Spike; the program checks them), a faulting load (DECERR) and an illegal instruction (cmderr 3,
    no CSR changed, still halted), eight instructions with the implicit ebreak, autoexecdata with a
    store command (four doublewords)
``dbg_sba`` (sequence 6)
    system bus reads of every size against Spike's memory, writes of every size into memory the hart
    never touched (the program checks them), sbautoincrement writes, sbreadondata reads, the
    device's SCRATCH register, DECERR (sberror 2), SLVERR (7), misaligned (3), 128 bits (4); halted:
    fence.i in the program buffer, then the hart's own writes read
``dbg_step`` (sequence 7)
    dpc moved into a region stepped one instruction at a time: taken and not-taken branches, a load,
    a store, a jump, an ecall (cause 4, one record per step, dpc = Spike's PC, the trap's step halts
    at the handler)
``dbg_bkpt`` (sequence 10)
    triggers with action 1 set in debug mode (dmode): an execute trigger   8, halts before the
    instruction (cause 2), a load/store trigger before the load (the debugger steps over it with the
    trigger off and sets it again) and before the store; a program-buffer load of the watched
    address does not fire
``dbg_ebreak`` (sequence 10)
    dcsr.ebreakm/s/u set: ebreak and c.ebreak in M, ebreak in S and in U   9, halt with cause 1 in
    that privilege, dpc moved past them; cleared: ebreak is a breakpoint exception
``dbg_hartreset`` (sequence 12)
    dmcontrol.hartreset while the program streams over 64 KiB (misses and write-backs): havereset,
    the hart restarts; the program's second pass finds its mark in the device's SCRATCH register
``dbg_ndmreset`` (sequence 11)
    ndmreset (and ``ndmreset_o``) with resethaltreq under the same traffic: the hart halts before
    its first instruction (cause 5, dpc the boot address, mstatus and misa at reset), resumes,
    second pass
``dbg_resethalt`` (sequence 11)
    hartreset with resethaltreq, as ``dbg_ndmreset``
``dbg_wfi`` (sequence 13)
    haltreq while the hart waits in wfi (the commit unit's wfi wait high): halt with cause 3 after
    the wfi, resume
``dbg_qch`` (sequence 14)
    a quiesce request while halted is denied; a quiesce and a halt request together are answered
    once and the hart halts; a further request while halted is denied; the program checks QCOUNT
``dbg_sba_reset_<d>`` (sequence 15, program ``dbg_sba_reset``)
    the hart waits in wfi with nothing of its own on AXI; a 64-bit system bus read with
    sbreadonaddr, and ``rst_core_ni`` low for 20 core cycles from d = 0, 1 or 2 core edges after
    its R beat was taken on AXI (for 3 core cycles from d = 3 on sensor-gateway): sbcs reads sbbusy clear within 10,000 core cycles of the
    access's start, no error bit, sbdata Spike's word; a write and two reads afterwards work; the
    program's second pass finds its mark
``dbg_sba_busreset_<r|w>_<d>`` (sequence 19, program ``dbg_sba_busreset``)
    the hart waits in wfi with nothing of its own on AXI; a 64-bit system bus read with
    sbreadonaddr (r) or write (w), its answer held 300 AXI cycles by the memory agent, and
    ``rst_core_ni`` and ``rst_axi_ni`` low together for 20 core cycles from d core edges after
    its AR or AW handshake (d = 0 and 5 on sensor-gateway, 2 on edge-application),
    ``rst_dm_ni`` high: one bus reset seen; sbcs reads sbbusy clear within 20,000 core cycles
    of the access's start, with sberror 7, sbbusyerror clear and the other fields as written;
    sberror clears when 1s are written to it; a 64-bit read afterwards returns Spike's word of
    the image; after the write, its address reads as in Spike and a write and read-back of the
    next line work; the program's second pass (found from ``DBG_REQS``) waits for the sequence.
    All six fail at the poll bound (``make test-top_<cfg>_dbg_sba_busreset_<r|w>_<d>``): sbcs
    reads 0x2036070f after the read and 0x2026070f after the write, sbbusy set, 20,900 core
    cycles after the access's start, the access discarded by the memory agent at the reset;
    the Debug Module does not end an access lost at a bus reset yet (``known_issues.rst``)
``dbg_dmreset`` (sequence 16)
    rst_dm_ni low for 20 core cycles (a pulse of the debugger, ANDed into the port) with the hart
    parked at an ebreak, once at a time unrelated to the window accesses and once while the entry's
    line read of the ROM is in flight: with dmactive set again dmstatus shows the hart halted
    (havereset set), GPRs, mstatus and dpc read by abstract commands equal Spike's, dpc moved past
    the ebreak, resume; the program checks its registers (sensor-gateway only, for CI time)
``dbg_halt_loop`` (sequence 17)
    haltreq while the hart runs a loop of two stores, ``addi`` and ``bnez`` (3,000 iterations,
    about 40,000 cycles): from the rise of the DM's halt request at the core's port to the rise
    of the debug-mode flag at most 200 core cycles (the request's register, the commit of at
    most one store the LSU had been given at the head, a D-cache hit, and the entry's TRAP
    cycle); dcsr cause 3, dpc and the loop count against Spike; resume; the program checks that
    the loop ran to its end with its stores done. Measured 8 cycles on edge-application and 3
    on sensor-gateway (41,037 on edge-application while the commit unit took a halt request
    only before a head op other than ``FU_LSU``, with the same seed)
``dbg_qch_sba`` (sequence 18)
    the hart waits in wfi; a quiesce is accepted; the debugger asks for a 64-bit system bus read
    and then a write while the core is in Q_STOPPED: QACTIVE rises, nothing reaches AXI while
    stopped (``wk_pmu_sva`` ``a_stopped_bus_idle``), the sequence raises QREQn on QACTIVE and each
    access completes after the exit with Spike's data (the write read back); edge-application
    and sensor-gateway

Run on sensor-gateway (``make test-top_sensor_dbg_<name>``, each with its own seed, TCK
50 ns, the SDC's fastest) on the tree with every debug unit integrated; core cycles and CPU
time of the simulation: ``dbg_examine`` 305,476 (91 s), ``dbg_gpr`` 987,592 (287 s),
``dbg_fpr`` 671,610 (203 s), ``dbg_csr`` 249,846 (74 s), ``dbg_progbuf`` 457,308 (142 s),
``dbg_step`` 299,334 (88 s), ``dbg_bkpt`` 329,701 (103 s), ``dbg_ebreak`` 196,193 (57 s) and
``dbg_qch`` 47,807 (14 s) and ``dbg_sba`` 406,194 (132 s) pass, every record outside debug
mode compared with Spike. The programs now run at TCK 20 ns, apart from ``dbg_examine``,
``dbg_wfi`` and ``dbg_qch`` at 50 ns (``dv/tests/test.mk``; ``dbg_gpr`` 395,706 core cycles).
``dbg_hartreset``, ``dbg_resethalt`` and ``dbg_ndmreset`` failed on the hart reset under AXI
traffic on that tree; with the bus interface in the AXI reset domain (doc/biu.rst, Reset
domains) they pass on sensor-gateway. ``dbg_wfi`` and ``pm_wfi_wake`` failed at 1 ns on that
tree (a Debug Module reset flop that powered up set hid the reset port's edge from the core's
reset synchronizer); with the hart reset made a synchronous request into that synchronizer
both pass. On the final integration tree (``make test-top_<cfg>_dbg_<name>``, run once each):
sensor-gateway ``dbg_examine``, ``dbg_gpr``, ``dbg_fpr``, ``dbg_csr``, ``dbg_progbuf``,
``dbg_sba``, ``dbg_step``, ``dbg_bkpt``, ``dbg_ebreak``, ``dbg_wfi``, ``dbg_qch`` pass and the
three hart-reset programs fail as above; edge-application ``dbg_examine``, ``dbg_step``,
``dbg_bkpt`` and ``dbg_ebreak`` pass. Also run on the earlier tree, passing: ``isa_alu``,
``trap_sync``, ``irq_wfi``, ``pm_qch_deny``, ``pm_qch_accept``, ``dbg_trig_exec``,
``dbg_win_fault`` (sensor-gateway), ``sb_selftest`` and ``monitor_selftest_sensor``.

Reset of the core alone (``make test-top_<cfg>_core_reset_<a|b|c>`` and
``test-top_<cfg>_dbg_sba_reset_<d>``; the AXI protocol checker, ``wk_biu_sva`` and the
scoreboard on). On the tree with the AXI crossing reset by ``rst_axi_ni`` alone but the bus
interface still in the core's reset, ``top_sensor_core_reset_a`` (seed 50861, reset at core
cycle 3,682 for 5 cycles with two transactions outstanding) fails with ``a_r_outstanding`` (an
R beat of a read issued before the reset) at 9,304,000 ps; the system bus read across the reset
passes there (``dbg_sba_reset_0``, seed 56140), since the crossing's R FIFO already keeps the
beat, and fails on the tree before, whose core reset also emptied the crossing's core side
(sensor-gateway, built without line coverage, same seed, reset at core cycle 17,147): sbcs
still reads 0x2036070f (sbbusy) 11,400 core cycles after the access's start. After the bus reset domain, sensor-gateway: ``core_reset_a``, ``_b`` and ``_c`` pass
(resets at core cycles 3,682, 4,001 and 6,045, held 5, 28 and 23 core cycles, each with two
transactions outstanding; 1,030 to 1,057 write bursts and 2,139 to 2,176 read bursts all
answered, the second pass compared with Spike), ``dbg_sba_reset_0``, ``_1`` and ``_2`` pass
(resets at core cycles 17,147, 17,246 and 17,194), and ``dbg_hartreset``, ``dbg_resethalt``
and ``dbg_ndmreset`` pass. Also passing after it on sensor-gateway: ``reset_traffic``,
``qch_reset_a``, ``qch_reset_b``, ``pm_qch_accept``, ``pm_qch_deny``, ``pm_wfi_wake``,
``axi_err``, ``axi_slow_err``, ``axi_stress_mem``, ``dev_access``, ``perf_stream``,
``rand_mem_1``, ``rand_mix_1``, ``rand_mmu_1``, ``rand_int_1``, ``mmu_ad``, ``dbg_sba``,
``dbg_qch``, and the unit tests ``biu``, ``dcache`` and ``dcache_sensor``. Not run after it:
every edge-application top-level test (``core_reset_<a|b|c>``, ``dbg_sba_reset_1``, the three
hart-reset programs on edge-application, ``perf_stream``: its testbench build did not finish
on the shared machine) and the unit tests of the MMU and the LSU, whose walker and device
access changed (``mmu_ad``, ``rand_mmu_1`` and ``dev_access`` pass at the top level).

Power-controller unit test
--------------------------

``test-pmu`` (edge-application package, seed 11) and ``test-pmu_sensor`` (sensor-gateway
package, seed 29; ``wk_pmu`` has no configuration-dependent parameter), 2,000,000 cycles each
(``dv/unit/pmu``). ``wk_pmu`` alone, with its bound checker (``dv/assertions/pmu``, the
``wk_pmu`` part), driven by the project's Q-Channel controller agent with its protocol checker
bound to it; the testbench queues requests and releases at random delays (0 to 400 cycles,
holds 0 to 300 cycles) through the agent's command queue.

* Units: a model of the core's units drives every input, each part advancing only on an edge
  of its own gated clock (``clk_be``: dispatch, issue queues, execution, ROB commit, WFI;
  ``clk_fe``: I-cache misses, prefetch triggers; ``clk_mem``: LSU pipeline, D-cache misses,
  store drain, the clean engine; ``clk_fpu``, ``clk_pf``, ``clk_walk``, ``clk_lsq``: their
  units). Work drains for random cycles after dispatch stops; a busy flag rises a cycle
  before its work (an FP or memory op being dispatched, a prefetch trigger, a TLB miss) and
  handing work to a unit on an edge its gate blocked fails. The clean takes 0 to 600 cycles
  (one in six longer than 100), answers done once while requested, and leaves write-backs
  on AXI (bus interface busy) for up to 30 cycles after done. Interrupt lines rise at random
  and pass a two-flop synchronizer into the wake; further wakes are aimed at STOP, CLEAN and
  QUIET and at the request: in three of eight requests the wake rises in the cycle the
  synchronized request reaches the sequencer, in one of eight a cycle before or after.
  The Debug Module's halt request rises at random (more often while a WFI waits) and is also
  aimed at STOP, CLEAN and QUIET, and the hart's debug-mode flag is held high at random in
  RUN, STOP, CLEAN and QUIET (``doc/debug.rst``, power controller).
* Reference model (``doc/pmu.rst``, with the halt request a wake and, with debug mode, a
  reason to deny): the two-flop QREQn synchronizer, the nine states and the
  transitions of the sequencer table (a request takes precedence over entering light idle in
  RUN; a wake takes precedence over a request in IDLE and over the drain and quiet conditions
  in STOP and QUIET). Every cycle it checks QACCEPTn (low in STOPPED and EXIT), QDENY (high
  in DENY_WAIT and DENY), dispatch stop (STOP, CLEAN, QUIET, STOPPED, DENY_WAIT; EXIT is not
  checked: "dispatch resumes: RUN" does not say whether in EXIT), the clean request (CLEAN
  and DENY_WAIT), QACTIVE (flop low in IDLE and STOPPED, ORed with the raw lines and their
  mie bits and with the halt request), and at every edge whether each of the seven gated clocks ticked against its
  enable rule (main: not IDLE without a wake and not STOPPED; fine-grained: main and busy).
  CLEAN with done and a wake in the same cycle may go to QUIET or DENY (the table gives
  both); the model follows QDENY.
* Independent checks: edges of the gated clocks in light idle without a wake and in STOPPED
  are counted (must be zero); QACCEPTn falls only after the inputs showed the core drained,
  the clean done and the quiet condition since the synchronized request; a request that
  reaches RUN with a wake pending must be denied; a reset at a random time within the cycle,
  aimed at each state in turn, must give QACCEPTn high and QDENY low during reset and RUN
  after it (the agent resets with the device).
* The test prints the transition counts, the cycles and resets per state, the edge counts in
  light idle and STOPPED, the accepts, denials and races, and the mismatches by kind; it fails
  on any mismatch, on a transition of the table never seen, on a state never reset, or if no
  race with the bus interface busy, accept, denial, light idle, denial for debug mode or a
  halt request alone, or light-idle cycle with a halt request alone occurred.

Three differences between the first RTL and its specification were found by this test: the
QACTIVE flop followed the state a cycle late (the RTL now registers it from the next state),
a quiesce request in light idle opened the main gates in its cycle, and STOP did not wait for
the LSU but QUIET did; the specification now states the last two as intended (the units run
on the edge that enters STOP, which the clean needs; committed stores drain in CLEAN). Before
the fix the model, switched to those readings, passed seeds 1 to 5, 11 and 29 with every
transition of the table seen (seed 11, 2,000,000 cycles: RUN -> DENY 5378, IDLE -> STOP 1931,
CLEAN -> DENY_WAIT 1444, QUIET -> DENY 325, STOPPED -> EXIT 1886, 34 resets in each state but
DENY 33, 2257 same-cycle races of which 2105 with the bus interface busy, no gated edge in
520588 light-idle and 193144 stopped cycles), and two faults planted in a copy of ``wk_pmu``
(the bus-interface term dropped from the quiet condition; the FPU gate without its busy term)
failed within the first 3000 cycles.

MMU unit tests
--------------

Unit testbenches of the MMU's protection logic (``dv/unit/mmu``), each against its own model
written from the privileged specification and ``mmu.rst`` / ``registers.rst``; the expected
results never come from the RTL.

================= ===========================================================================
target            checks
================= ===========================================================================
``test-mmu_pmp``  ``wk_pmp`` (decode, registered) and one ``wk_pmp_check`` against a byte-wise
                  model: 8 entries, 4-byte granularity, OFF/TOR/NA4/NAPOT, lowest-numbered
                  entry decides, a partial match fails, L binds M mode, no match passes M and
                  fails S and U, R/W/X by access kind, sizes 1, 2, 4, 8 aligned. 1500 random
                  legal configurations (W only with R) biased to TOR with pmpaddr[i-1] >=
                  pmpaddr[i], entry 0 TOR from 0, NAPOT of every size up to the whole space,
                  entries on each other's bounds, locked entries; 24 addresses per
                  configuration near the entries' bounds (accesses straddling them), each in
                  every size, kind and privilege: 1 296 000 checks on seed 31. Fails on a
                  mismatch (printed with the configuration, access, expected and got) and when
                  a decision case (partial match, no match in M and in S/U, unlocked M,
                  permission bits, M by a locked entry, whole-space NAPOT, entry 0 TOR,
                  inverted TOR) is never reached
``test-mmu_tlb``  the lookup result of ``wk_tlb`` (8 entries) in the DTLB form (one
                  combinational port) and the ITLB form (two ports registered to the next
                  cycle; port 1 looks the same address up as a fetch), both answered by the
                  same walk, against a model of the Sv39 rules: 3000 trials, each a flush
                  (``sfence.vma`` x0, x0 and a generation advance), a miss whose walk request
                  is checked (VPN) and answered with a random legal leaf (4 KiB, 2 MiB, 1 GiB;
                  R/W/X with W only with R; U, G, A, D; ASID) or, one trial in four, a page or
                  access fault (the fault register), and a random PMP configuration,
                  then 24 lookups in and around the page: kind, size, S or U, SUM, MXR, ASID
                  random; other pages, non-canonical addresses and Bare mode (also M) among
                  them. Checked: miss, page fault (X, R or X with MXR, W; U page from S
                  without SUM, S page from U, U page never executable from S; A clear; D clear
                  on a store), access fault (PMP of the physical address with the access's
                  privilege, fetch outside cacheable memory 0x8000_0000 to 0xFFFF_FFFF, Bare
                  VA[63:56] non-zero), the fault register (the faulting page reports its fault
                  with no walk until a flush or a generation advance clears it, then misses),
                  the physical address, and last an ``sfence.vma`` with random operands (x0 or
                  not for each, the page's VA or another, its ASID or another) after which the
                  page misses exactly when the specification's rule selects the entry (global
                  entries kept by ASID fences): 225 000 checks on seed 37. Fails on a mismatch
                  (printed with entry, context, access, expected and got) or when one of its
                  20 decision cases is never reached
``test-mmu_edge`` and ``test-mmu_sensor`` (the same testbench on sensor-gateway): ``wk_mmu``
                  as the core connects it (both TLBs, L2 TLB, walkers, walk cache, merging,
                  PMP, ``sfence.vma``, generation; walker clock gated by
                  ``mmu_pmu_busy_o``) with agents for fetch, probes, loads and stores (MPRV,
                  SUM, MXR), the CSR state (three ASIDs and Bare), ``sfence.vma`` (all four
                  forms, flush before, with or after the pulse, two in flight), flushes and the
                  walkers' memory (backpressure, random latency, out-of-order answers,
                  SLVERR/DECERR by range) and the D-cache's walker port (``tb_mmu_dc.svh``: a
                  model of the cache's lines over the same memory image, every outcome the
                  interface defines at random: ``DCW_DATA``, ``DCW_MEM``, ``DCW_ALIAS`` (edge),
                  ``DCW_RETRY``, ``DCW_WAIT`` with a later wake-up, ``DCW_FAULT`` (also a
                  directed one on the first read of each walker in every ADUE 0 phase that
                  is not memory only); for the Svadu update ``DCW_DONE``, ``DCW_CHANGED``,
                  ``DCW_WAIT``, ``DCW_RETRY`` and ``DCW_FAULT`` of the update offered again
                  after a failed fill; random ready and result latency, both walkers),
                  against the reference model ``tb_mmu_ref.svh``: the set of results a TLB
                  may give from any PTE value held since the last fence that covers it, Svade
                  or Svadu by ``menvcfg.ADUE`` (``mmu.rst``, Unit testbench). Eight random
                  phases of 40 000 requests in all over random tables (all page sizes,
                  reserved and misaligned encodings, A/D states, global pages), ADUE 0 or 1
                  per phase, PTE rewrites, fences and ``satp`` writes at random; every A/D
                  update checked (``tb_mmu_adchk.svh``: a clear bit set, PMP lets S write the
                  PTE, some missed access's walk reaches that leaf and passes its
                  permissions, D only for the oldest store) and the image of updated PTEs
                  after each phase (only A and D added to the software value); directed
                  trials of a ``satp`` write and each fence form at every cycle of a walk up
                  to one after its answer, DTLB and ITLB, each over the memory path, the
                  D-cache path and a walk that ends in an A/D update; an A/D update fault
                  trial per TLB (the first answer after ``DCW_FAULT`` of the retried update
                  must be an access fault); held-walk trials per TLB (the level-2 read held
                  across 1 to 24 generation advances, by a ``satp`` write to a second root of
                  the ASID and fences or by a PTE rewrite and fences: every answer the new
                  page's, the held read answered after the last advance); an overlap trial
                  per TLB (a 1 GiB leaf filled over a held 4 KiB entry after a PTE rewrite
                  without a fence).
                  Fails on a result the model does not allow, a miss in Bare mode or for a
                  non-canonical VA, a request unanswered for 4000 cycles, a clock enable low
                  with a read or D-cache op outstanding or stuck high, a walker-port rule
                  (syn toggled after ``DCW_ALIAS``, no offer before the wake-up after
                  ``DCW_WAIT``, no update offered again after its ``DCW_FAULT``), an A/D
                  update or updated PTE the checker refuses, a bound checker, or a coverage
                  bin never reached (the D-cache outcomes by op, walker and ADUE phase among
                  them, printed as ``COVER dcache`` counts). Results: see below
================= ===========================================================================

``test-mmu_edge`` (seed 41) and ``test-mmu_sensor`` (seed 43) pass: no result outside the
model's set, no walker-port or A/D checker error, every coverage bin reached (``mmu.rst``,
Unit testbench, for the figures). Their first runs, before the D-cache port
was modelled, found two TLB entries matching one lookup after a 1 GiB fill over a held 4 KiB
entry (``a_hit_onehot``); a fill now invalidates the entries its page overlaps.

Also run by hand on seeds 1 to 6 with ``+configs=3000`` and ``+trials=6000`` (2 592 000 and
450 000 checks each): no mismatch. The models' sensitivity was checked once by hand on copies
of the models with a planted fault each (PMP: partial match ignored, NAPOT one size too small,
L ignored in M mode; TLB: SUM ignored, MXR ignored, D ignored, canonical check ignored, G
ignored by an ASID fence): each copy reports mismatches (tens to thousands). AMOs are checked
as the ``ACC_STORE`` kind, which needs W; with legal configurations W implies R, so both bits
an AMO needs are checked. The effective privilege of loads and stores under ``mstatus.MPRV``
(MPP) is formed by the CSR file (``ld_st_priv``) and enters ``wk_tlb`` as its context's
privilege: ``test-mmu_tlb`` checks S and U there, not the MPRV selection itself (the top-level
``mmu_sum`` program covers MPRV). ``test-mmu_tlb`` compiles the MMU's bound checkers
(``dv/assertions/mmu``) with the design. Not covered by these tests: a registered ITLB result
held over cycles without a lookup, replacement with several entries, the L2 TLB, walks, the
walk cache and the stale-walk corner case, which the unit testbench ``test-mmu_<cfg>`` below
covers.

LSU unit test
-------------

``test-lsu_edge`` (edge-application, seed 11) and ``test-lsu_sensor`` (sensor-gateway, seed 12),
``dv/unit/lsu``: ``wk_lsu`` with the real ``wk_dcache``, a memory model with random latency,
backpressure and out-of-order fills, a DTLB model with translated windows and injected faults,
and a reference model of the LQ/SQ rules written from ``lsu.rst`` (unit test section there).
60,000 ops per run, random initial state, the LSU and D-cache bound checkers on.

=================================== ================================================== ==========
feature                             check                                              cover point
=================================== ================================================== ==========
load values, every size, sign, FP   every committed load and its bus 3 value against   load src x
word, forwarding (from uncommitted  the program-order memory; source classified at     size, src x
and committed stores)               commit                                             map
partial-overlap stall               a load whose youngest older overlapping store does stall size
                                    not cover it completes after that store's cache
                                    write
ordering violations                 each store's search: a request required for the    replay kind
                                    oldest load that certainly executed without seeing
                                    it, allowed only for loads the executed flag can
                                    name, never spurious; the event output
two stores against executed loads   directed: store addresses resolving in consecutive -
                                    cycles (one AGU: never in the same cycle)
load completing in the search cycle directed: load M1 one and two cycles before the    -
                                    store's
load in a full SQ                   directed: a load whose ``sq_ptr`` is SQ_ENTRIES    -
                                    past the oldest store, completed before that
                                    store's late address
load-wait predictor                 a load trained before its first pass (predictor    -
                                    on, no clear) waits for every older store address
                                    and is never a victim
DTLB misses and page faults         a miss replayed through the ROB and never          replay dtlb
                                    completed; page and access faults of the windows
drain order                         every cache write is the next committed store, its store size x
                                    word equals the drained image; atomics at the head map
store drop at the drain             directed: line evicted after the probe, refill     store
                                    error armed, store dropped, address reported,      dropped
                                    memory unchanged, later stores drain
forwarded store that faults         directed: the store's trap flushes the forwarded   -
                                    load (counted)
fences                              PW/SR fences wait for the SQ, the others commit at fence kind
                                    once; later loads and device accesses ordered
memory image                        line memory at every quiesce and the final clean,  -
                                    device memory, device access count
=================================== ================================================== ==========

Results: both pass (``lsu.rst``, unit test). Their first runs found a data-corrupting
difference, fixed in the LSU: the store-address search missed a younger load dispatched into a
full SQ (its ``sq_ptr`` SQ_ENTRIES past the oldest store), which then committed a stale value.
The unit test replaces the earlier bring-up test of the LSU.

Coverage
--------

The requirement: 90 % of the RTL's lines and branches, every exclusion with a reason, and the
test plan's cover points. ``make coverage`` (the check ``coverage``, counted by ``make
summary``; how it collects and merges: ``testbench.rst``, Coverage) runs every unit and
top-level test; every unit-test build and both top-level builds collect Verilator's line and
branch coverage of the RTL they elaborate (and their covergroups), and every run writes its data
file into its check folder. The check merges all of them and fails when:

* the lines or the branches of ``rtl/``, in total after exclusions, are below 90 %, the points
  of both configurations, of every instance and every test merged by source location (a
  point is hit if any run hit it); per unit folder and per file the figures are reported, not
  judged;
* a file under ``rtl/`` has no point in the data and is not excluded as a whole with its reason
  (a file without procedural code and without ``?:`` has no point: Verilator places line points
  in procedural blocks and branch points on ``?:``; nor do package functions);
* a bin of a covergroup below was never hit, or a covergroup below has no bin in the data;
* an exclusion (``dv/coverage/wk_cov_exclude.txt``: a line range or a bin, each with its
  reason) matches no point or was reached by a run;
* a check that passed left no data file, or there is no data at all.

Cover points: every bin of these covergroups must be hit, in either configuration.

============================================ ======================================================
covergroup                                   bins
============================================ ======================================================
``dv/coverage/wk_retire_cov.sv:cg_insn``     instruction class (ALU, immediate, word, mul, div,
                                             lui/auipc, load, store, branch, jal, jalr, CSR,
                                             system, fence, AMO, LR/SC, compressed) by privilege
``dv/coverage/wk_retire_cov.sv:cg_rvc``      compressed quadrant 0 to 2
``dv/coverage/wk_retire_cov.sv:cg_trap``     exception cause by privilege, interrupt cause
``dv/coverage/wk_retire_cov.sv:cg_mem``      memory access kind (load, store) by size
``dv/coverage/wk_retire_cov.sv:cg_group``    records retired per cycle, 1 to COMMIT_W
``dv/coverage/wk_pipe_cov.sv:cg_issue``      integer issue ports used per cycle (0 to 3) by
                                             memory issue, each issue port, divider busy
``dv/coverage/wk_pipe_cov.sv:cg_flush``      flush kind (trap, xret, replay, refetch, fence.i),
                                             mispredict by branch type, decode-time resteer by
                                             branch type, override squash
``dv/coverage/wk_pipe_cov.sv:cg_load``       load speculation hit and cancel
``dv/coverage/wk_pipe_cov.sv:cg_occupancy``  occupancy of ROB, integer and memory issue
                                             queues, LQ and SQ in six levels, empty to full
``dv/unit/lsu/lsu_tb_cov.sv:cg_load``        LSU unit test: load source (cache, forwarded,
                                             forwarded from a committed store, covered while
                                             waiting, stalled) by size, kind and map
``dv/unit/lsu/lsu_tb_cov.sv:cg_replay``      LSU unit test: replay kind (ordering, late kill,
                                             DTLB)
``dv/unit/lsu/lsu_tb_cov.sv:cg_store``       LSU unit test: store size by map, dropped or written
``dv/unit/lsu/lsu_tb_cov.sv:cg_fence``       LSU unit test: fence kind
``dv/unit/mmu/tb_mmu_cov.sv:cg_result``      MMU unit test: port by result kind, result reason
``dv/unit/mmu/tb_mmu_cov.sv:cg_size``        MMU unit test: page size of a fill
``dv/unit/mmu/tb_mmu_cov.sv:cg_walk``        MMU unit test: PTE reads per walk, walk-cache hit
``dv/unit/mmu/tb_mmu_cov.sv:cg_event``       MMU unit test: walk merge, generation drop, both
                                             walkers busy, out-of-order fill, bus error,
                                             walk-cache hit, each sfence.vma form, satp write,
                                             second fence during a walk
============================================ ======================================================

``dv/coverage/wk_retire_cov.sv`` is sampled by the retire monitor, ``wk_pipe_cov.sv`` is bound
into ``wk_core``; both are in every top-level test. The prefetcher's queue, chain table, engine
and buffer events, the prediction unit's and the D-cache's cover points are counters of their
unit tests, each with a minimum that the test itself judges (``testplan_bpu.rst``,
``testplan_dcache.rst``). Not yet covered (they come with their units or with more probes):
FTQ, MSHRs in use, walker concurrency, clock-gate enables during idle, Q-Channel states.

What ran last: ``make coverage`` inside ``.ci/run`` on the tree at commit 074ddb0 (every unit
test and every top-level test of both configurations, the top-level builds instrumented):
223 data files; judged again with the two stale whole-file exclusions fixed (``wk_pmu.sv``,
which has points now, out; ``wk_bpu_l3.sv``, instances and continuous assignments only, in):
lines 99.3 %, branches 98.8 % over every file of ``rtl/`` (target 90 %), 358 of 358 bins hit,
PASS. Six checks of that run left no data (they had failed on a checker fault fixed since;
``top_edge_perf_region`` fails on its figure). Files below 95 % of lines or 90 % of branches
in it: ``wk_mul.sv`` 73.8 % / 100 %, ``wk_pmp_check.sv`` 83.3 % / 70.0 %, ``wk_lsu_dev.sv``
90.9 % / 90.0 %, ``wk_lsu_amo.sv`` 92.6 % / 96.2 %, ``wk_ram_macro_pkg.sv`` 92.9 % / 66.7 %,
``wk_dc_walk.sv`` 93.6 % / 77.8 %.

The earlier partial figures:

What ran. The full ``make coverage`` with the top-level builds instrumented has not completed
here: the ``.ci/run`` started for it was stopped unfinished (``testbench.rst``, CI time). The figures below are the coverage judge
(``dv/coverage/wk_cov_report.py --judge``, the check's own command) over the data of 70 checks
that had run: 18 unit tests (``alu_bru``, ``bpu``, ``bpu_sensor``, ``bpu_smoke``, ``btbpf``,
``btbpf_sensor``, the six common-cell tests, ``csr``, ``dc_pf``, ``dc_pf_sensor``, ``decoder``,
``lsu_edge``, ``lsu_sensor``), 46 sensor-gateway top-level tests and six edge-application ones
(``isa_alu``, ``isa_amo``, ``rand_mix_1``, ``perf_fletcher``, ``priv_amo_sys``,
``bpu_redirect_kinds``). Over every file of ``rtl/``: lines 98.3 % (7,083 of 7,202) and
branches 96.7 % (3,044 of 3,149), both configurations merged (target 90 %); 116 files have
points, 41 are excluded as whole files (packages with no point, macro models, combinational
cells and structural modules, each with its reason in the exclusion file), none is left
without a point or an exclusion. Files below 95 % of lines or 90 % of branches in that data:
``wk_mul.sv`` 73.8 % / 100 % (the partial-product rows, ``muldiv`` not among the unit tests
run), ``wk_dc_walk.sv`` 79.7 % / 65.2 % and ``wk_mmu_ptw.sv`` 86.1 % / 75.5 % (the MMU and
D-cache unit tests not among them), ``wk_pmp_check.sv`` 83.3 % / 70.0 %, ``wk_lsu_amo.sv`` 89.6 % /
92.9 %, ``wk_lsu_dev.sv`` 90.9 % / 90.0 %, ``wk_pmu_seq.sv`` 90.2 % / 77.8 %,
``wk_fpu_div.sv`` 92.4 % / 83.1 %, ``wk_fpu_misc.sv`` 95.8 % / 89.7 %, ``wk_ram_macro_pkg.sv``
92.9 % / 66.7 %; every file's figures are in ``<dir>/coverage/files.txt``. Cover points: the
eight bins the last full run left unhit are now hit (``cg_flush`` decode-time resteer of a
conditional branch by ``bpu_redirect_kinds``; AMO and LR/SC in U mode and LR/SC in S mode by
``priv_amo_sys``; the LSU unit test's DTLB replay, by an atomic through the walked window
page, in both configurations) or excluded as unreachable with their reasons (system
instructions in U mode: every SYSTEM instruction of funct3 0 traps there; branch-unit
mispredicts of a jump and a call: a ``jal`` takes no checkpoint and sends no resolution, and
fetch corrects every ``jal``). In the partial data five bins are unhit that the last full run
hit (``cp_resteer.other``, ALU, MUL and DIV in U mode, DIV in S mode), and the MMU unit test's
exclusions match nothing (that test had not run); the indirect calls of ``bpu_redirect_kinds``
add mispredicts of kind ``icall``, which other programs already hit.

FPU unit test
-------------

``make test-fpu`` (edge-application) and ``make test-fpu_sensor`` (sensor-gateway) run
``dv/unit/fpu``: ``wk_fpu`` alone, driven as the FP issue port drives it (``fpu.rst``, ports and
handshakes), with its bound checker ``wk_fpu_sva`` compiled in. Expected results and flags come
from Berkeley SoftFloat as built into the Spike package (``libriscv.so`` and the SoftFloat
headers of the build folder's venv), called through DPI-C from ``wk_fpu_ref.cc``, which adds
the RISC-V rules written from the F and D chapters of the unprivileged ISA manual: NaN-boxing
(an improperly boxed binary32 input is the canonical NaN), the FMA sign forms, FMIN/FMAX of
version 2.2, quiet FEQ and signaling FLT/FLE, FCLASS, FMV and the sign extension of 32-bit
integer results. Nothing is taken from the RTL.

================================ ===========================================================
check                            how
================================ ===========================================================
every op class, both formats     add/sub, mul, the four FMA forms, div, sqrt, int32/uint32/
                                 int64/uint64 to and from both formats, fcvt.s.d/fcvt.d.s,
                                 feq/flt/fle, fmin/fmax, sign injection, fclass, the four
                                 moves; at least 10,000 checked ops per class (div 6,000,
                                 sqrt 4,000); result bits and all five flags
rounding modes                   RNE, RTZ, RDN, RUP, RMM as static fields and the dynamic
                                 field with ``frm`` drawn every cycle
hard operands                    zeros, infinities, quiet and signaling NaNs, subnormals,
                                 the smallest normal, the largest finite value, improperly
                                 boxed binary32 inputs; addends a few exponents apart
                                 (cancellation, halfway and sticky cases); short
                                 significands (exact and halfway products); FMA addends of
                                 minus the rounded product (massive cancellation, exact
                                 cancellation to a signed zero), products far below a small
                                 or subnormal addend (sticky only); products
                                 and quotients within an ULP of the underflow and overflow
                                 boundaries; integers at 0, +-1, the 32- and 64-bit limits
                                 and 2^24+1, 2^53+1; FP values at 2^31, 2^32, 2^63, 2^64 of
                                 both signs +- a few ULPs, half-integers, NaN and infinity
                                 to integer; junk in unused operands and in the upper half
                                 of 32-bit integer sources
corner reach                     the test fails unless every arithmetic class raised each
                                 flag it can raise and produced a subnormal result, and
                                 unless add/sub, mul, FMA and the conversions met exact
                                 ties (counted where the RNE and RMM references differ;
                                 products a x 1.5 with an odd a, exact half-integers)
latency and throughput           2,000 FMA-pipeline ops back to back: every result 6 cycles
                                 after F1, throughput 1 op/cycle (the test fails below
                                 1.0); short ops exactly 2 cycles; div/sqrt exactly 19 (.s)
                                 and 34 (.d) cycles alone, at most 8 more in mixed traffic
issue handshakes                 selections only under ``fpu_isu_fmisc_block_o``,
                                 ``fpu_isu_fdiv_wait_o``, ``fpu_isu_fdiv_busy_o`` and no
                                 divide in RR or F1; busy high exactly from the cycle after
                                 F1 to the cycle before the bus unless killed
result bus                       completion with ``rob_ptr``, data and flags; bus write with
                                 ``pdst`` and ``fp`` for every op with a destination, none
                                 without; a wakeup of the same register two cycles before
kills                            random branch masks, mispredicts and flushes; a killed op
                                 is watched for 80 cycles and must never complete; a reset
                                 under traffic
clock enable                     ``fpu_pmu_busy_o`` high from an op's RR cycle while it is
                                 inside, low two cycles after the FPU empties and while
                                 ``mstatus.FS`` is Off
================================ ===========================================================

It prints ``FIGURE fpu_fma_latency``, ``FIGURE fpu_fma_throughput`` and the divide and
square-root cycle counts, then a line per op class with its checked ops, mismatches, the
flags raised and the subnormal results. Every mismatch is printed with op, format, rounding
field and effective mode, operands, expected and got.

Planted faults, each on a copy of the RTL with this testbench (edge-application, seed 51), all
reported: rounding to nearest with ties away from zero treated as ties to even (mismatches in
add/sub, mul, FMA and every rounding conversion), tininess detected before rounding (mul, FMA,
fcvt.s.d), no NaN-box check on binary32 inputs (every class reading a binary32 operand), the
FMA effective-subtraction carry-in without the sticky correction (add/sub, FMA), the last FMA
stage ignoring a mispredict kill (killed ops completing), the divider ignoring a mispredict
kill (busy and completion errors), the divider's sticky bit taken from the uncorrected
remainder (div, sqrt). Two further planted changes (the lowest shifted-out bit of
a subnormal quotient and of a conversion to integer) proved equivalent: that bit is always
zero by construction.

Formal proofs
-------------

``make formal`` (``dv/formal/formal.mk``) runs one check ``formal-<block>`` per proved block
through ``dv/run_check.sh``, so each writes its ``.pass`` or ``.fail`` and ``make summary``
counts it. A block's check runs every task of ``dv/formal/<block>/wk_<block>.sby``, one task per
configuration, and passes only if, for every task, sby exits 0, its log ends
``DONE (PASS, rc=0)`` and, in ``mode prove``, says ``successful proof by k-induction`` (a
``cover`` task: names every cover statement reached and none unreached). A
failed, undecided (``UNKNOWN``), timed-out or crashed task fails the check; so does a missing
tool. Every proof below is an unbounded proof by k-induction (``mode prove``: a base case and
an induction step of the given depth); none is only a bounded check. The harness is bound into
the proved instance and reads its internal state for the invariants that make the properties
inductive (``doc/testbench.rst``, Formal harnesses). Configurations are those the core
instantiates (both configurations' parameters, read from the elaborated design), plus the sizes
the unit tests use.

===================== ================================ ============== ===== ========
check                 configurations (tasks)           engine         depth time (s)
===================== ================================ ============== ===== ========
formal-fifo           DEPTH 4 with WIDTH 93 and 90     smtbmc yices   8     41
                      (core), DEPTH 3 and 1 (unit
                      test)
formal-arb_rr         N 2, 4, 5 (core), 3, 8           smtbmc yices   4     17
formal-arb_fixed      N 1 to 6, 8, 10, 12, 16, 20, 32, smtbmc yices   1     30
                      128
formal-prio_enc       N 1 to 5, 16, 32, 128            smtbmc yices   1     21
formal-onehot_to_bin  N 1 to 5, 8, 16, 32, 128         smtbmc yices   1     22
formal-find_first_n   (N, K) (8, 3), (12, 3), (20, 3), smtbmc yices   1     22
                      (4, 2), (6, 2), (10, 2) (core),
                      (1, 1), (5, 5)
formal-cdc_fifo       DEPTH 8 with WIDTH 135 and 145,  smtbmc         6     45
                      DEPTH 4 with WIDTH 6 and 85      bitwuzla,
                      (core)                           multiclock
formal-pmu_seq        no parameter                     smtbmc yices   4     5
formal-btbpf_pfq      PFQ_ENTRIES 8, chain tag 3 bits  smtbmc         4     25
                      (edge), PFQ_ENTRIES 4, chain     bitwuzla
                      tag 2 bits (sensor); 3
                      candidates per cycle
===================== ================================ ============== ===== ========

Times are the sum over a check's tasks, its cover task included, in ``make -j2 formal`` on a
shared machine at a load average of about 28 on 8 processors (2 min 3 s for all ten checks,
the planted-bug check included).

The combinational cells (``wk_arb_fixed``, ``wk_prio_enc``, ``wk_onehot_to_bin``,
``wk_find_first_n``) have no state: depth 1 covers every input, so each proof is an
equivalence with the specification's expression written in the harness (lowest set bit as
``req & (~req + 1)``, loops over the bits for the index and the K lowest set bits).

What each harness proves, as pairs of the sby property (``f_<name>`` in
``dv/formal/<block>/wk_<block>_formal.sv``) and its concurrent twin (``a_<name>`` in the bound
checker that the Verilator unit test compiles; Yosys takes only immediate assertions, so every
property is written twice):

``wk_fifo`` (twins in ``wk_fifo_sva``, run by ``test-common_fifo``)
  ``count_range`` (count within 0 to ``DEPTH``), ``empty``, ``full`` (flags agree with the
  count), ``in_ready`` (``!full_o || out_ready_i``: no push accepted when full unless an entry
  leaves), ``count_step`` (push minus pop), ``flush_empties``, ``out_held`` (output stable until
  taken unless flushed), ``trk_order`` (a tracked word comes out in order and unchanged), and
  the inductive invariants ``ptr_range``, ``ptr_count`` (write pointer is the read pointer plus
  the count), ``full_ptrs``, ``trk_inside`` (the tracked word is among the entries),
  ``trk_stored`` (its slot holds it). The harness picks the tracked word with a free input at
  any push; the twin tracks the first word pushed while none is tracked.

``wk_arb_rr`` (twins in ``wk_arb_rr_sva``, run by ``test-common_arb``)
  ``gnt_onehot``, ``gnt_requested``, ``gnt_when_req``, ``gnt_rr`` (the grant is the first
  request at or above the pointer, wrapping), ``ptr_hold`` (no move without accept or without
  a request), ``ptr_move`` (on accept the pointer moves just above the grant), ``wait_bound``
  (a request that stays high sees at most N-1 accepted grants to others before its own), and
  the invariants ``mask_form`` (the pointer mask is well formed) and ``wait_gap`` (the wait so
  far plus the pointer's distance to the request stays below N). The harness watches one
  requester chosen freely for the whole trace; the twin watches every requester.

``wk_arb_fixed`` (twins in ``wk_arb_fixed_sva``, run by ``test-common_arb``)
  ``gnt_onehot``, ``gnt_when_req``, ``gnt_lowest``, ``gnt_spec`` (fixed priority order: the
  grant equals the lowest set bit).

``wk_prio_enc`` (``wk_prio_enc_sva``, ``test-common_enc``)
  ``valid``, ``idx_spec`` (index of the lowest set bit, 0 when none).

``wk_onehot_to_bin`` (``wk_onehot_to_bin_sva``, ``test-common_enc``)
  assumption ``input_onehot`` (the caller's obligation; the twin asserts it at every caller),
  ``bin_spec`` (index of the set bit, 0 for zero).

``wk_find_first_n`` (``wk_find_first_n_sva``, ``test-common_enc``)
  ``gnt_spec`` (select k is the (k+1)-th lowest set bit), ``count`` (``valid_o[k]`` when more
  than k bits are set).

``wk_cdc_fifo`` (twins in ``wk_cdc_fifo_sva`` and ``wk_rst_sync_sva``, ``test-common_cdc_fifo``)
  Two free clocks (sby ``multiclock on``: every ratio and phase, including edges together),
  free reset inputs in functional mode. ``wr_gray_one_bit``, ``rd_gray_one_bit`` (each Gray
  pointer changes by at most one bit per edge of its clock, with the invariants
  ``wr_ptr_step``, ``rd_ptr_step``), ``wr_occupancy``, ``rd_occupancy``, ``occupancy`` (no
  overflow and no underflow as each side sees it and overall), ``wr_not_ready_in_reset``,
  ``rd_not_valid_in_reset``, ``rst_both`` (a reset input resets both sides), ``rd_held``,
  ``trk_order`` (a tracked word is read out in order and unchanged), and the invariants
  ``wr_gray``, ``rd_gray`` (Gray copies match the binary pointers), ``wr_sync_order``,
  ``rd_sync_order`` (each synchronizer stage holds a pointer no newer than the stage before
  it), ``trk_inside``, ``trk_stored``, and ``wr_rst_sync_form``, ``rd_rst_sync_form`` (the reset
  synchronizers hold 00, 01 or 11; twin ``a_sync_form`` in ``wk_rst_sync_sva``, also run by
  ``test-common_clk``). The proof checks its invariants at every step, the twins at the edges
  of the named clock.

``wk_pmu_seq`` (twins in ``wk_pmu_sva``, run by ``test-pmu`` and ``test-pmu_sensor``)
  Assumed (the controller's side of the AMBA Low Power Interface Specification, Q-Channel):
  the synchronized QREQn falls only while QACCEPTn is high and QDENY low, and rises only while
  QACCEPTn is low or QDENY high; the Q-Channel agent's checker holds the testbench's controller
  to these rules. Proved: ``accept_deny`` (QACCEPTn low and QDENY high never together),
  ``accept_fall`` (QACCEPTn falls only with the request low and the core drained and quiet),
  ``accept_rise`` (only after the request rose), ``deny_rise`` (only with the request low),
  ``deny_fall`` (only after the request rose), ``clean_held`` (the D-cache clean request is
  held until done), ``stopped_accepting``, and the invariants ``state_legal``,
  ``accept_state`` (QACCEPTn is low exactly in STOPPED and EXIT), ``deny_state`` (QDENY is high
  exactly in DENY and DENY_WAIT), ``req_held`` (the request stays low from STOP to QUIET).

``wk_btbpf_pfq`` (twins in ``wk_btbpf_pfq_sva``, run by ``test-btbpf`` and ``test-btbpf_sensor``)
  The L1-BTB prefetch queue, a credit-like count with up to three writes and one read per
  cycle and no back-pressure: ``count_bound`` (count within the queue), ``no_overflow`` (count
  plus writes within the queue: writes take free entries only), ``valid_count`` (the valid
  entries are the count), ``no_duplicate`` (no two valid entries hold the same compressed tag),
  ``count_step`` (writes minus pop), ``trk_order`` (a tracked entry reaches the head in order
  with its PC, compressed tag and chain tag unchanged), and the invariants ``ptr_count`` (write
  pointer is the read pointer plus the count), ``trk_inside``, ``trk_stored``. The harness
  tracks one candidate index chosen freely for the trace, taken at a write picked by a free
  input; the twin tracks the lowest candidate written while none is tracked.

Deliberate test bug: ``formal-fifo_mutant`` copies ``wk_fifo`` into the build folder with both
pointers wrapping one slot early (``DEPTH - 2`` for ``DEPTH - 1``, so a full FIFO overwrites
its oldest entry), runs the same harness on that copy in the core's configuration and passes
only if sby reports a failed assertion (``DONE (FAIL``); it fails if the edit did not apply.
The planted bug exists only in that copy.

So that no proof passes for want of a reachable case, each sequential block's file also has a
task tagged ``cover`` (sby ``mode cover``, in the core's configuration) that must reach every
cover statement of the harness, or the check fails: ``wk_fifo`` (DEPTH 4, WIDTH 93, depth 16)
push and pop when full, a word tracked behind three others, the tracked word leaving a full
FIFO; ``wk_arb_rr`` (N 5, depth 16) the watched request granted after N-1 accepted grants to
others; ``wk_cdc_fifo`` (DEPTH 8, WIDTH 135, depth 40) DEPTH entries inside, the tracked word
read out, a write while the read side is still leaving reset; ``wk_pmu_seq`` (depth 16) the
stopped state, a denial, QACCEPTn rising after a stop; ``wk_btbpf_pfq`` (edge, depth 16) a
full queue, three writes in one cycle, the tracked entry leaving a full queue. The cover
statements are reachability checks of the harness, not properties of the design, and have no
SVA twin. Run by hand, not in the Makefile: a bounded check of the round-robin harness with
``wait_bound`` set to N-2 fails (so the bound N-1 is exact), and planted bugs in copies of
``wk_arb_fixed`` (bit 0 never granted), ``wk_onehot_to_bin`` (index 3 drops its bits) and
``wk_btbpf_pfq`` (one write more than the free entries) each make their proof fail.

Not proved, and limits:

- The proofs take the synthesis view of the RTL: a synchronizer flop takes the value present
  at its edge. Metastability (a stage resolving to the old or the new value) is not modelled;
  the proofs show only the condition that makes it harmless (one Gray bit changes per edge).
- ``wk_cdc_fifo`` in scan mode (``test_mode_i`` high) and glitching reset inputs are not
  covered; reset inputs change only between steps.
- Only safety properties: no liveness (an entry written is eventually readable, ``wr_ready_o``
  returns after a reset, a request is eventually granted when accepts keep coming); the unit
  tests measure those.
- Parameters other than those listed are not proved.
- Not proved at all: the RAM wrappers, ``wk_clock_gate``, ``wk_sync`` and ``wk_rst_sync`` on
  their own (only inside ``wk_cdc_fifo``), the checker's ``a_gnt_kept`` of ``wk_arb_rr`` (it
  follows from ``gnt_rr`` and ``ptr_hold`` but has no sby twin), the other checkers of
  ``wk_pmu_sva`` (gates, QACTIVE), ``a_pop_valid`` of ``wk_btbpf_pfq_sva`` (the caller's
  obligation; the queue ignores a pop when empty), and the bus interface's outstanding-request
  tracking.
- The combinational cells' twins are deferred immediate assertions (``assert final``): the
  cells have no clock to sample on.

What ran for these proofs: ``make -j2 formal`` (10 passed, 0 failed) and the unit tests that
run the twins, ``test-common_fifo``, ``test-common_arb``, ``test-common_enc``,
``test-common_cdc_fifo``, ``test-common_clk``, ``test-pmu``, ``test-pmu_sensor``,
``test-btbpf`` and ``test-btbpf_sensor`` (all pass), ``lint-format``, and two top-level tests
with every extended checker bound into the edge-application core, ``test-top_edge_qch_reset_a``
and ``test-top_edge_perf_region`` (both pass). No other top-level test and no sensor-gateway
top-level test was run with them.

Free-list recovery unit test
----------------------------

``make test-freelist`` (edge-application) and ``make test-freelist_sensor`` (sensor-gateway):
``dv/unit/freelist/tb_freelist.sv`` drives ``wk_freelist`` of the integer file against the
rename section ("Mispredict", "Flush"): from reset, two slots allocate with a checkpoint on the
second and two more allocate; then a mispredict alone must hand out the register after the
checkpointed slot next (free count two below full), a flush alone, and a flush together with a
mispredict in the same cycle (the flush wins), must return every register (next 32, list
full). Both pass. A free list that lets the mispredict win passes the rename unit test
(mutant 17 below) and fails this one.

D-cache stream prefetcher unit test
-----------------------------------

``make test-dc_pf`` (edge-application) and ``make test-dc_pf_sensor`` (sensor-gateway):
``dv/unit/dc_pf/tb_dc_pf.sv`` drives ``wk_dc_pf`` alone, with the stream count, distance, sets
and tag width the data cache gives it, against the rules of the data cache section, "Stream
prefetcher". Six streams are trained one after the other in distinct pages (a new miss, then
the next or the previous line), so that the round-robin allocation puts a stream into every
entry; each must then offer exactly its next ``PF_DIST`` lines in its direction, each taken at
once, with the critical offset of its direction and its privilege, and nothing more; the last
descends from line 5 of its page and must stop at line 0 (four offers). Both pass (44 offers
each). Mutant 1 (Mutants, below), planted by hand into a copy of ``wk_dc_pf``, fails it (the
stream in entry 0 offers nothing).

Reset generator unit test
-------------------------

``make test-common_rst``: ``dv/unit/common_rst/tb_common_rst.sv`` drives ``wk_rst_gen`` (the
common cells' section on the edge-asserted reset cell) on a 10 ns clock. ``rst_ni`` and
``rcv_rst_ni`` change at random offsets of 3 ps to 9,997 ps after a rising edge, ``clr_i`` and
``test_mode_i`` just after an edge, as flops of the domain drive them. Expected values come
from a reference model written from that section (``common_rst_model_pkg``): a two-stage
synchronizer of the request, a reset stage that is low from the edge that samples its request
high and high at the second edge that samples it low, and the clear at once while ``rst_ni``
and ``rcv_rst_ni`` are both low (``rst_ni`` alone in test mode). Where the section allows two
edges, the model keeps both: a flop whose input changed since the previous edge may take it
at this edge or the next, and a pulse of ``rst_ni`` shorter than 3 cycles may be lost; it
keeps every state these choices reach and drops those that the output contradicts.

============================== ==============================================================
case                           checks
============================== ==============================================================
every edge and every change    ``rst_no`` against the model 1 ps after each rising edge and
                               after each change of ``rst_ni``, ``rcv_rst_ni`` or
                               ``test_mode_i``; ``rst_no`` changes only in the time step of a
                               rising edge, except falling while ``rst_ni`` and
                               ``rcv_rst_ni`` are both low and in test mode
``rst_ni`` pulses              1 to 6 cycles (each plus or minus half a cycle), 40 each:
                               ``rst_no`` falls at the 3rd or 4th edge after ``rst_ni`` falls
                               and rises at the 4th or 5th after it rises (edges counted by the
                               test); a pulse of 3 cycles or more is always taken
``clr_i`` pulses               1 to 4 edges: ``rst_no`` low from the first edge that samples
                               ``clr_i`` high, high at the 2nd edge that samples it low
``rcv_rst_ni`` alone           low 1 to 10 cycles with ``rst_ni`` high: ``rst_no`` unchanged
both low                       ``rcv_rst_ni`` then ``rst_ni`` and the reverse, released in
                               either order: low at once when the second falls (unless the
                               synchronizer had already taken ``rst_ni``), high at the 4th or
                               5th edge after ``rst_ni`` rises
power-on, clock stopped        both low without a clock edge: low at once; the clock restarts,
                               release in either order
test mode                      ``rst_no`` equals ``rst_ni`` at once through pulses of
                               ``rst_ni``, ``rcv_rst_ni`` and ``clr_i``; high after leaving it
random                         40,000 cycles of overlapping changes of every input, by the
                               model alone
============================== ==============================================================

The simulator has no metastability: an input that changes between two edges is sampled at the
next edge, so only the 3rd-edge fall and the 4th-edge rise occur, and a pulse of ``rst_ni`` is
lost only when no edge falls inside it. The test prints the counts it saw; the 4th-edge fall
and the 5th-edge rise that the model also accepts are not exercised. Eight faults planted by
hand into a model of the cell (a reset stage of one flop, a synchronizer of one flop,
``rcv_rst_ni`` ignored, the clear on either input alone, ``clr_i`` ignored, no test-mode
bypass, the synchronizer cleared to "no request", an output gated by ``rst_ni``) each fail
the test.

Testbench self-tests
--------------------

=========================== ======================================================== =========
target                      checks                                                   status
=========================== ======================================================== =========
``test-sb_selftest``        scoreboard passes a clean run and reports 15 planted     passes
                            faults (rd value, rd, PC, encoding, privilege, store
                            data/address, load address, trap cause/tval, missing and
                            duplicated record, untakeable interrupt)
``test-sb_programs``        every program passes on the reference core with the      passes
                            device modelled; interrupt, counter and device hand-over
``test-spike_programs``     every device-free program passes on standalone Spike     passes
``test-xcheck_selftest``    cross-check matches on the reference core's retire logs  passes
                            and catches three corrupted logs
``test-axi_agent_selftest`` AXI agent under random master stimulus on five seeds and passes
                            all profiles; eight planted faults reported
``test-monitor_selftest_*`` retire monitor of each configuration, 0 to COMMIT_W      passes
                            records per cycle, and a planted divergence
``test-qchannel_selftest``  Q-Channel agent: accept and deny handshakes; two planted  passes
                            device faults reported by the checker
=========================== ======================================================== =========

Mutants
-------

``make mutants`` (``doc/testbench.rst``, Mutants: the draw, the candidate rule, the static check
and the redraw rule, the base check, how one mutant runs and what bounds its run). Thirty
one-line faults, 15 on control lines and 15 on datapath lines, drawn across the units;
``dv/mutants/wk_mutants.tsv`` holds each one's old and new text, check, result and the first
failure message of its run. Every mutant runs on sensor-gateway. Every result below comes from
runs on this tree (the RTL of main as of this landing, before the merge of this landing's other
RTL changes), ``make -k -j8 mutants`` on this branch from an empty build folder (2 h 07 min),
then single runs of mutants 1, 5, 8, 12, 11 and 23 and of the prediction-unit base check with
mutants 20 and 30, and ``wk_mutant.sh judge`` on all the results (problems of the run below):

=== ================= ======== ========================= ============================= =====
id  file              class    check                     result                        time
=== ================= ======== ========================= ============================= =====
1   wk_dc_pf          control  dc_pf_sensor              killed: reference/self-check  54
2   wk_pmp            datapath mmu_pmp                   killed: reference/self-check  176
3   wk_btbpf_pfb      control  btbpf_sensor              killed: reference/self-check  200
4   wk_ram_1r1w       datapath common_ram                killed: checker assertion     257
5   wk_ifu_align      control  ifu_fetch_sensor          killed: reference/self-check  463
6   wk_biu_rd         datapath dcache_sensor             killed: reference/self-check  443
7   wk_lsu_late       datapath lsu_sensor                killed: checker assertion     888
8   wk_ifu_seq        datapath ifu_fetch_sensor          killed: reference/self-check  605
9   wk_fpu_misc       datapath fpu_sensor                killed: reference/self-check  951
10  wk_decoder        control  decoder                   killed: reference/self-check  108
11  wk_sync           control  common_clk                killed: reference/self-check  13
12  wk_ifu_seq        control  ifu_fetch_sensor          killed: reference/self-check  535
13  wk_fpu_fma        datapath fpu_sensor                killed: reference/self-check  944
14  wk_lsu_m3         control  lsu_sensor                killed: reference/self-check  295
15  wk_tlb            datapath top_sensor_mmu_tlb_events killed: program fail code     609
16  wk_decoder        control  decoder                   killed: reference/self-check  143
17  wk_freelist       control  freelist_sensor           killed: reference/self-check  110
18  wk_fpu_div        datapath fpu_sensor                killed: reference/self-check  908
19  wk_freelist       control  rename_sensor             killed: reference/self-check  926
20  wk_bpu_l2btb_repl control  bpu_sensor                killed: reference/self-check  749
21  wk_rob_event      control  csr                       killed: reference/self-check  265
22  wk_decoder        control  decoder                   killed: reference/self-check  159
23  wk_dispatch       control  eqy wk_dispatch_reset.eqy proved equivalent (eqy)       132
24  wk_mmu            control  top_sensor_mmu_tlb_events killed: program fail code     2403
25  wk_dc_mshr        datapath dcache_sensor             killed: reference/self-check  1059
26  wk_mul            datapath muldiv_sensor             killed: reference/self-check  557
27  wk_lsu_sq         datapath lsu_sensor                killed: reference/self-check  261
28  wk_fpu_fma        datapath fpu_sensor                killed: reference/self-check  828
29  wk_lsu_late       datapath lsu_sensor                killed: reference/self-check  261
30  wk_bpu            datapath bpu_sensor                killed: reference/self-check  1584
=== ================= ======== ========================= ============================= =====

Summary. 29 of 30 killed, one (23) proved equivalent by eqy, none waived; ``wk_mutant.sh judge``
passes on these results. Every kill is a run-time failure of a check that had passed on the
unmutated tree in the same run: a reference-model or self-check mismatch, a bound checker's
assertion (4 and 7) or a program's fail code (15 and 24); no build error, wall-clock time-out or
missing testbench counted (each of those is no kill). The times are the wall clock of each
mutant's run at the machine's load (doc/testbench.rst, Mutants); 24's includes 607 s of waiting
for the top-level lock held by 15.

Against the table's earlier results, which came from runs on an older tree:

* 1 (``wk_dc_pf``, the lower bound of the stream loop, so that stream entry 0 is never
  chosen): ``dcache_sensor`` passes with it on this tree (the run's result: survived). Its check
  is now ``dc_pf_sensor``, the unit test of the stream prefetcher, which kills it: round 0 gets
  no offers, 8 expected.
* 23 (``wk_dispatch``, the reset value of the dispatch offset, ``'0`` to ``'1``): proved
  equivalent instead of waived (below).
* 5, 8 and 12 (``ifu_fetch``) and 26 (``muldiv``) now run on sensor-gateway alone
  (``ifu_fetch_sensor``, ``muldiv_sensor``); before, the whole check ran edge-application first.

Mutant 23. In ``wk_core`` dispatch takes its group from the rename output register
(``wk_rename``'s ``out_valid_q``), which has dispatch's clock (``clk_be``) and reset
(``rst_n``) and is reset to empty: no valid op reaches dispatch from a reset until the first
clock edge after its release. A unit test that presented one would test an input the design
never receives, so the mutant is not killed by a test but proved equivalent in that
environment. ``dv/mutants/wk_dispatch_reset.eqy`` compares ``wk_dispatch`` (gold, the tree's
file) with the mutant (gate) inside ``dv/mutants/wk_dispatch_eqy.sv``: the valid bits are held
at zero until the first edge out of reset (the rename register), and compared are the ready,
every valid and each op in the slots whose valid is set, from the first reset on. Dispatch's own
nets are not matched, so both its registers are inside the one partition, which eqy's ``sby``
strategy proves with ``abc pdr`` for every reachable state, not to a bounded depth. In the
first cycle out of reset the group is empty, so dispatch is ready and loads 0 into the offset
whatever its reset value; from then on both designs have the same state. The proof is not
vacuous: by hand, the same configuration reports the two designs not equivalent when the
reset value of ``ser_wait_q`` is changed to 1, and for mutant 23 itself when the environment's
masked valid is matched as a cut point (which removes the assumption).

Problems of this run and what was done: the rule of ``ifu_fetch_sensor`` first lacked the
folder of its object directory, so the build failed and mutants 5, 8 and 12 counted as no kill
("no testbench was built"); after the fix in ``mutants.mk`` the three ran again. The tree's
``bpu_sensor`` compile passed the checks' wall-clock limit (``CHECK_TIMEOUT``, 3600 s) on this
machine at a load average near 50, so 20 and 30 did not run (their base had not passed); the
base and the two mutants ran again afterwards with limits of 7200 s. Mutant 1's row was
changed to its new check and run again.

Cost: see ``doc/testbench.rst``, Mutants.

What ran
--------

``make test`` runs every test above; the results of the last full run, and the failing
checks with their reasons, are in ``known_issues.rst`` and the README.
