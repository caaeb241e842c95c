Architecture
============

Wicklow-CPU is a three-wide out-of-order RV64GC application core with Sv39 translation, M, S and
U privilege modes, 32 KiB non-blocking L1 caches, a two-level branch target buffer with an
alternate-path L1-BTB prefetcher and one 128-bit AXI4 master. This section gives the block
structure; each unit's section gives its microarchitecture, and ``interfaces.rst`` fixes the
messages between units.

Block diagram
-------------

::

                  +--------------------------- front end ---------------------------+
                  |  wk_bpu: L1-BTB (P1) -- bimodal -- return stack -- next PC       |
                  |          L2-BTB (P2-P4 override) -- TAGE (P3)  -- wk_btbpf        |
                  |                   |  one block per cycle                          |
                  |                   v                                               |
                  |  wk_ftq (16 blocks) --probe--> I-cache tags (fetch-directed PF)   |
                  |                   |  fetch request                                |
                  |                   v                                               |
                  |  wk_ifu: ITLB, I-cache 32 KiB 4-way, 2 MSHRs, 16 B/cycle,         |
                  |          alignment, RVC expansion, pre-decode --resteer--> bpu    |
                  +-------------------|-----------------------------------------------+
                                      v  3 instructions
           wk_decode (D1) -> wk_rename (R1: maps, free lists, 8 checkpoints)
                                      |
                                      v
                          wk_dispatch (S1) ---------> wk_rob (64, 3 commits/cycle)
                           |        |        |                 wk_csr, traps, counters
                           v        v        v
                       int IQ    mem IQ    FP IQ        (wk_isu: wakeup/select, register
                      20, x3     12, x1    12, x1        files, bypass network)
                        |          |         |
             ALU0/CSR ALU1/MUL/DIV BRU     LSU (AGU, LQ 16, SQ 12) ---- FPU
                        |          |                |
                        +-- result buses / bypass --+
                                                    |
                                      wk_dcache: 32 KiB 4-way, 8 banks, 4 MSHRs,
                                      write-back buffer, clean engine
                                                    |
              I-cache fills, D-cache fills and write-backs, device, walkers
                                                    v
                                  wk_biu (core clock) -- wk_axi_cdc -- AXI4 master
                                                                        (AXI clock)

          wk_pmu: clock-gate enables, WFI light idle, Q-Channel quiesce

Units
-----

============ ============================================================ ===================
folder       unit                                                         section
============ ============================================================ ===================
rtl/pkg      shared definitions (wk_pkg, wk_cfg_pkg per configuration)    ``interfaces.rst``
rtl/common   RAM wrappers, clock gate, synchronizers, FIFOs, arbiters     ``common.rst``
rtl/bpu      prediction unit                                              ``bpu.rst``
rtl/btbpf    L1-BTB prefetcher                                            ``btbpf.rst``
rtl/ifu      FTQ, fetch unit, I-cache, alignment, decode-time resteer     ``ftq.rst``,
                                                                          ``ifu.rst``
rtl/dec      decoder, rename, dispatch                                    ``decode.rst``,
                                                                          ``rename.rst``
rtl/isu      issue queues, register files, bypass network                 ``isu.rst``
rtl/exu      ALUs, branch unit, multiplier, divider                       ``exu.rst``
rtl/fpu      FMA pipeline, short FP ops, divide and square root           ``fpu.rst``
rtl/lsu      load-store unit                                              ``lsu.rst``
rtl/dcache   L1 data cache                                                ``dcache.rst``
rtl/mmu      ITLB, DTLB, L2 TLB, walkers, walk cache, PMP                 ``mmu.rst``
rtl/rob      ROB, commit, CSR file, traps, interrupts                     ``rob.rst``,
                                                                          ``registers.rst``
rtl/biu      bus interface and AXI clock-domain crossing                  ``biu.rst``
rtl/pmu      power controller: clock gates, WFI light idle, Q-Channel     ``pmu.rst``
rtl/top      wk_core                                                      ``integration.rst``
============ ============================================================ ===================

Configurations
--------------

A configuration is one file of the package ``wk_cfg_pkg`` (``rtl/pkg/wk_cfg_pkg_edge.sv`` or
``rtl/pkg/wk_cfg_pkg_sensor.sv``) and a file list (``rtl/wk_edge.f``, ``rtl/wk_sensor.f``) that
names it and then the shared list ``rtl/wk_common.f``. Every module takes its sizes as
parameters that default from the package and are checked at elaboration.

=============================== ======================== ========================
parameter                       edge-application (main)  sensor-gateway
=============================== ======================== ========================
decode / rename / commit width  3                        2
ROB                             64                       24
int / FP physical registers     96 / 64                  64 / 48
rename checkpoints              8                        4
LQ / SQ                         16 / 12                  8 / 6
int / mem / FP issue queue      20 / 12 / 12             10 / 6 / 6
L1 I and D                      32 KiB 4-way, 2 I-MSHR,  4 KiB 2-way, 1 MSHR each
                                4 D-MSHR
L1-BTB / L2-BTB                 64 4-way / 2K 4-way      16 / 256
prefetch queue / buffer / slots 8 / 16 / 4               4 / 4 / 2
ITLB / DTLB / L2 TLB / walkers  32 / 32 / 512 / 2        8 / 8 / 64 / 1
return stack                    16                       8
=============================== ======================== ========================

Clocks and timing
-----------------

Two asynchronous clocks on ASAP7 at the slow corner: the core clock at 400 MHz (2.5 ns) and the
AXI clock at 200 MHz (5 ns). Only ``wk_axi_cdc`` touches both. The stage budget at 2.5 ns is one
64-bit add and a bypass multiplexer; an SRAM read has its own stage, with tag compare and way
selection in the next; the 64x64 multiply takes three stages. Each unit section states the
critical path of each of its stages.
