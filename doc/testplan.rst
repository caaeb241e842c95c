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
WFI wake with and without trap   ``irq_wfi``                                   interrupt mti,
                                                                               mei
store-to-load forwarding,        ``lsu_forward``, ``rand_mem_*``,              mem kind x size
partial overlap                  ``axi_stress_mem``
AXI SLVERR/DECERR on fills and   ``axi_err``, ``axi_slow_err`` (slow profile), trap load/store
stores, device DECERR            ``trap_sync``                                 access
device accesses of every size,   ``dev_access``                                mem kind x size
atomics and fetch on device
fence.i and modified code        ``fencei_smc``                                class fence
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
                                 ``rand_mix_2``, ``rand_fp_1``, ``rand_fp_2``
                                 (FP mixed with integer, branch and memory
                                 code)
every trap cause, delegation,    ``trap_fetch``, ``trap_edge``,                trap cause x
mret/sret with MPRV, CSR rules,  ``trap_illegal``, ``trap_tvm``, ``trap_mem``, priv,
interrupt priority, WFI with TW, ``trap_xret``, ``csr_rules``, ``irq_prio``,   interrupt
fences, exact counters           ``irq_wfi_tw``, ``irq_storm``,                causes
                                 ``fence_order``, ``csr_counters`` (table in
                                 the ROB section)
reset under traffic              ``reset_traffic`` (``rand_mem_2``, resets     -
                                 at core cycle 3000)
retire width                     every test                                    records per
                                                                               cycle 1..W
================================ ============================================= ===============

Every test runs from random initial state (``+verilator+rand+reset+2``), with the AXI clock
ratio and phase, reset release times and AXI timing drawn from the test's seed, and with all
assertions on.

Requirement figures
-------------------

Each performance program prints its figure and the requirement's target as
``PERF <name> <figure> <unit> target <target>``; the figure is printed, not judged against
the design.

======================================== ================== ================= =============
requirement                              program            figure            target
======================================== ================== ================= =============
IPC on an L1-resident integer checksum   ``perf_fletcher``  ipc x1000         1600
kernel (Fletcher-64, 4 KiB, C at -O2)
one prediction per cycle, no bubble on   ``perf_branch``    cycles per taken  1000
L1-BTB taken hits                                           branch x1000
load-to-use on a hit                     ``perf_ptrchase``  cycles per load   3000
                                                            x1000
L1-BTB miss hitting the L2-BTB: at most  ``perf_l2btb``     bubbles per       3000
three bubbles                                               L2-BTB hit x1000
prefetcher removes 25 % of L1-BTB demand not yet written    miss reduction    25 %
misses on the region-transition kernel
four misses in flight at 80 % of AXI     ``perf_stream``    read bandwidth    800; 4000
read bandwidth (streaming read)          (fast AXI profile) use x1000; misses
                                                            in flight x1000
fetch within 12 core cycles of a wake    ``irq_wfi``        functional only;  12 cycles
interrupt after WFI                                         figure not yet
======================================== ================== ================= =============

Corner cases of the requirements
--------------------------------

================================================ =============================================
corner case                                      test
================================================ =============================================
prefetch-buffer reservation in flight with a     not yet written (needs the prefetcher and its
demand miss for the same block and a mispredict  counters; unit testbench of the prediction
flush                                            unit)
satp write or sfence.vma during a walk           not yet written (MMU programs come with Sv39)
forwarded store that later faults                ``axi_err`` (store to an error window with a
                                                 younger load of the same address)
Q-Channel request in the cycle of a wake         not yet written (Q-Channel agent and checker
interrupt with a write-back on AXI               are in place; needs the power controller)
fence.i racing stale prefetched BTB entries      ``fencei_smc``
================================================ =============================================

Cover points
------------

Defined now on the retire trace (``dv/coverage/wk_retire_cov.sv``): instruction class by
privilege, compressed quadrant, exception cause by privilege, interrupt cause, memory access
kind by size, records retired per cycle. Built in with ``--coverage-user``; Verilator writes
``coverage.dat``.

On the pipeline (``dv/coverage/wk_pipe_cov.sv``, bound into ``wk_core``): integer issue
ports used per cycle (0 to 3) crossed with memory issue, each issue port, divider busy; flush
kind (trap, xret, replay, refetch, fence.i); mispredict by branch type; decode-time resteer by
branch type; override squash; load speculation hit and cancel; occupancy of ROB, integer and
memory issue queues, LQ and SQ in six levels from empty to full. Every top-level test writes
``$(BUILD_DIR)/top_<cfg>_<test>/coverage.dat``; ``make coverage-top`` merges them and lists
every bin with its count and the bins never hit.

Not yet covered (they come with their units or with more probes): FTQ, prefetch queue and
buffer, MSHRs in use, store-to-load forwarding and partial-overlap stalls, memory-ordering
replays, chain-table slots, walker concurrency, clock-gate enables during idle, Q-Channel
states.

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

What ran
--------

``make test`` runs every test above; the results of the last full run, and the failing
checks with their reasons, are in ``known_issues.rst`` and the README.
