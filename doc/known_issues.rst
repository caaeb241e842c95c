Known issues
============

Every check that fails, every feature of the specification that is not built yet, every
missed requirement figure and every weakness found by review, a line and a reason each.
``make summary`` (and ``.ci/run``) counts a failing check listed in the first table as failed
but does not fail the run on it; any other failure fails the run.

Failing checks
--------------

The first word of each line is the check's make name (``make test-<name>``). These checks
fail in the last full run of ``make lint test elab``; each is a figure below its requirement
target (judged by the test flow, ``dv/tests/wk_progs.py``) or a test that finds a real
difference, kept in the suite.

================================= =============================================================
check                             reason
================================= =============================================================
top_edge_perf_l2btb               Bubbles per L1-BTB miss that hits the L2-BTB: 3.001 against
                                  at most 3 (it read 2.995 before this landing; the prediction
                                  unit's own test measures exactly 3, ``bpu_l2_hit_bubbles``).
                                  The figure is the difference of a run of N and one of 2N and
                                  carries a few cycles of noise; the extra cycle was not traced.
top_edge_perf_indirect            Interpreter loop through one ``jr`` to 8 handlers in a
                                  16-step sequence: 306 of 1000 dispatches predicted right with
                                  the indirect target predictor (target at least 900; 0
                                  without it). The tagged target table indexed by PC and path
                                  history does not yet learn this sequence.
top_edge_bpu_jalr_kind            A jalr whose kind changes by self-modifying code: the first
                                  call after the rewrite resteers as specified, but the
                                  repeated calls after it still count a resteer or a mispredict
                                  (fail code 0x65); not traced.
top_edge_perf_stream              Streaming read with an 8-cycle first-beat AXI latency: 60.9 %
                                  of the AXI read bandwidth and 2.60 read MSHRs busy on average
                                  (targets at least 80 % and 3.5). The LSU's M2 slot (eight
                                  loads, the fill install and the prefetch op per line) limits
                                  it; the D-cache unit test reaches 74 % on the same shape.
top_edge_perf_stream_fast         The same kernel with an always-ready slave: 61.7 % and 1.88
                                  MSHRs busy (targets 80 % and 3.5). The kernel now loads every
                                  word; the figure was 90.8 % with the earlier kernel, which
                                  loaded one word per line, and was printed, not judged.
================================= =============================================================

Features not built yet
----------------------

=================================== ===========================================================
feature                             what the core does instead
=================================== ===========================================================
hardware A/D update (Svadu)         The walker does not set A or D: a leaf PTE with A clear,
                                    or D clear for a store, raises the page fault (Svade
                                    behaviour); ``menvcfg.ADUE`` reads zero. The co-simulation
                                    runs Spike without ``_svadu``, so it faults the same way
                                    and every access is still compared.
PTE reads through the D-cache       Walkers read PTEs over AXI only, never from the D-cache; to
                                    see the stored tables, ``sfence.vma`` and ``satp`` writes
                                    first clean the whole D-cache (the fence.i handshake), so
                                    each costs a full clean.
PMP on a whole fetch access         Fetch PMP is checked on the first 4-byte word of a fetch
                                    access: a region boundary inside an access (up to 16
                                    bytes) is not seen.
MMU unit testbench                  Only the PMP and TLB permission checks have a unit test
                                    (``test-mmu_pmp`` and ``test-mmu_tlb`` where present); the
                                    walkers, walk cache, merging and the satp/sfence.vma race
                                    forced at every cycle of a walk have no unit testbench
                                    (the top-level programs ``mmu_*`` and the bound checkers
                                    cover them). The random generator has no MMU mode.
LSU unit testbench                  ``test-lsu_smoke_<cfg>`` (a bring-up test with replays and
                                    flushes) stands where a testbench with its own reference
                                    model of the LQ/SQ rules is specified.
closure targets                     ``make coverage``, ``formal``, ``mutants`` and ``pnr`` are
                                    not in the Makefile; ``make synth`` exists but has not
                                    completed on edge-application (see timing below).
                                    ``make coverage-top`` lists the covergroup bins of the
                                    top-level tests only.
=================================== ===========================================================

Requirement figures not met or not measured
-------------------------------------------

=================================== ===========================================================
figure                              status
=================================== ===========================================================
L2-BTB hit costs at most three      Missed by 0.001 on edge-application: 3.001
bubbles                             (``make test-top_edge_perf_l2btb``, failing check above);
                                    sensor-gateway 3.001 (printed).
prefetcher removes 25 % of L1-BTB   Met on edge-application: 44 % fewer
demand misses                       (``make test-top_edge_perf_region``); sensor-gateway 24 %
                                    (printed; two chain slots, a 16-entry L1-BTB).
indirect jumps of an interpreter    Missed: 306 of 1000 (target 900,
loop predicted (90 %)               ``make test-top_edge_perf_indirect``).
streaming read: four misses in      Missed: 60.9 % of the AXI read bandwidth and 2.60 read MSHRs
flight at 80 % of AXI read          busy at an 8-cycle first-beat latency
bandwidth                           (``make test-top_edge_perf_stream``); 61.7 % and 1.88 with an
                                    always-ready slave (``perf_stream_fast``). Sensor-gateway,
                                    one MSHR: 22.1 % and 33.3 % (printed).
timing at 2.5 ns and 5 ns           Not measured. ``make synth`` runs the stock flow's
                                    synthesis and OpenSTA on edge-application; both runs made
                                    were stopped by the machine's out-of-memory killer during
                                    ABC mapping (speed script after 60 minutes, area script
                                    after 16 minutes at 7 GB, with other builds running), so
                                    there is no cell count, slack or worst path for the core.
                                    The clock-crossing exceptions of ``syn/wk_core.sdc`` were
                                    checked on ``wk_axi_cdc`` alone (no failing endpoint, every
                                    path between the clocks under an exception). Stage depths
                                    of the FPU, the TAGE-class and indirect predictors, the
                                    P1 prefetch-buffer probe (about 1.95 ns estimated) and the
                                    DTLB M2 path are estimates from cell delays. Known from
                                    an earlier exploratory run, units timed as their own tops
                                    with 1 ns port budgets: the fetch unit's squash into the
                                    instruction buffer (-220 ps), the FTQ's flush redirect
                                    (-149 ps), the LSU's M1 cache request after the branch kill
                                    (-128 ps), the ROB's CSR response (-133 ps); not fixed.
=================================== ===========================================================

Weaknesses found by review
--------------------------

=================================== ===========================================================
where                               weakness
=================================== ===========================================================
DTLB miss                           A DTLB miss replays the op from the ROB (a full flush from
                                    that op) and replays again if the walk has not answered.
L2 TLB                              Any ``sfence.vma`` flushes the whole L2 TLB (tags in RAM);
                                    superpages are stored once per 4 KiB page walked.
store dropped on a drain error      A committed store whose drain refill fails is dropped
                                    (imprecise, ``wkbuserr.DRAIN``); loads that had forwarded
                                    from it keep the forwarded value.
stream prefetch and PMP             A stream prefetch reads lines of the page of a demand
                                    access without a PMP check narrower than a page.
clock-domain crossing               The two-flop synchronizers of ``wk_cdc_fifo`` cost about 8
                                    core cycles per D-cache miss (AR and R), the largest
                                    in-core share of a miss.
prefetch-buffer promotion           A buffer-hit promotion is lost when a resteer correction or
                                    a P4 copy takes the L1-BTB update stage in the same cycle;
                                    the entry stays in the buffer. A reserved entry is not
                                    invalidated by an L1-BTB write of the same block (its
                                    answer is in flight; the L1-BTB wins).
prefetch read wait bound            A prefetch read waits at most ``PORT_WAIT`` + 1 cycles not
                                    counting cycles with a full victim write queue (a full
                                    queue always wins so that no victim is dropped).
decode-time alias removal           The L2-BTB copy of an alias is removed only while the L1
                                    entry still has its L2 way hint.
TAGE-class predictor                The bimodal table trains on every resolved conditional;
                                    the alternate rule is a fixed "weak provider with useful
                                    count 0" test, not an adaptive counter. A return predicted
                                    as an indirect jump is corrected at decode to the BTB
                                    target, so the branch unit still corrects the target once.
FPU                                 The FMA pipeline has 6 stages (the architecture's starting
                                    point is 4 to 5), argued per stage in ``doc/fpu.rst``;
                                    divide and square root have a fixed latency (19 single, 34
                                    double cycles), no early finish for special operands.
LSU file sizes                      ``wk_lsu_pipe.sv`` (about 750 lines) and ``wk_lsu.sv``
                                    (about 800, mostly wiring) are past the coding standard's
                                    600 lines and are not split.
LR/SC after a trap                  An SC at the reserved address after a trap succeeds, as in
                                    the co-simulation's Spike; standalone ``spike
                                    --log-commits`` fails it (both are allowed). No program
                                    does LR, trap, SC.
SC without a reservation            An SC with no reservation to an error window fails without
                                    a bus access; Spike raises a store access fault.
CSR differences from Spike          The core treats ``tselect`` as illegal (no trigger module),
                                    stores mhpmevent selectors and reports ``marchid`` 0;
                                    Spike reads ``tselect`` as 0, keeps mhpmevent at 0 and
                                    reports ``marchid`` 5. The programs avoid these.
branch recovery                     A mispredict costs seven cycles from resolution to the
                                    first dispatch of the correct path (FTQ, fetch, buffer,
                                    decode, rename), measured on the Fletcher kernel.
scoreboard interrupts               At an interrupt the scoreboard tells Spike only about the
                                    line the core took, so interrupt priority is checked by the
                                    self-checking handlers (``irq_prio``), not by Spike.
AXI checkers                        The top-level AXI agent has no per-beat error injection
                                    and writes no data before its address; the D-cache unit
                                    test has its own slave for those cases.
testbench build time                A top-level testbench build takes over 30 minutes on a
                                    heavily loaded machine (the checks' default time limit,
                                    ``CHECK_TIMEOUT``); on an idle machine it takes about 10.
=================================== ===========================================================
