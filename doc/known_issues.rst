Known issues
============

Every check that fails, every feature of the specification that is not built yet, every
missed requirement figure and every weakness found by review, a line and a reason each.
``make summary`` (and ``.ci/run``) counts a failing check listed in the first table as failed
but does not fail the run on it; any other failure fails the run.

Failing checks
--------------

The first word of each line is the check's make name (``make test-<name>``). No check fails in
the last full run (``make lint test elab``).

Features not built yet
----------------------

=================================== ===========================================================
feature                             what the core does instead
=================================== ===========================================================
TAGE-class predictor (P3 override)  The P3 override input of the prediction unit is tied to "no
                                    override"; directions come from the bimodal table only.
indirect target predictor           Indirect jumps and calls predict the last target held in
                                    the BTB entry; returns use the return stack.
L1-BTB prefetcher (``wk_btbpf``)    Not instantiated: no alternate-path prefetch and no prefetch
                                    buffer, so the 25 % demand-miss reduction on the
                                    region-transition kernel cannot be measured.
MMU (``wk_mmu``)                    Fetch and the LSU translate in Bare mode (physical address =
                                    virtual bits 55:0) in every privilege. ``satp`` accepts
                                    MODE Sv39 with its WARL rules, but translation stays Bare:
                                    software that enables Sv39 paging runs with wrong addresses.
                                    No TLBs, walkers, A/D update, PMP checks (pmpcfg and pmpaddr
                                    are stored only) or sfence.vma effect; no page faults.
FPU                                 Not instantiated: F and D encodings raise illegal
                                    instruction and misa has F and D clear.
power controller (``wk_pmu``)       Not instantiated: every unit runs on the ungated core
                                    clock, WFI waits at commit without light idle, and the
                                    Q-Channel never accepts (QACCEPTn high, QDENY low, QACTIVE
                                    high). The WFI wake latency and idle clock-enable figures
                                    cannot be measured.
trace port                          ``trace_o`` of the ROB is unconnected at the top level; the
                                    testbench reads the retire trace through its bound monitor.
memory-ordering violation replay    A load waits in the LQ until every older store address is
                                    known instead of issuing speculatively and replaying.
D-cache stream prefetcher           Not in the architecture's first release: a load stream that
                                    reads every word gets 30 % of the AXI read bandwidth
                                    (``make test-dcache``, ``dc_stream_dw_rd_bw_pct``).
counter events                      mhpmevent selects only the events of landed units; the
                                    prefetch-buffer hit counter of the requirements counts
                                    nothing until the prefetcher lands.
closure targets                     ``make coverage``, ``formal``, ``mutants``, ``pnr`` and
                                    ``synth`` of the requirements are not in the Makefile yet;
                                    none of them has been run. ``make coverage-top`` lists the
                                    covergroup bins of the top-level tests only.
=================================== ===========================================================

Requirement figures not met or not measured
-------------------------------------------

=================================== ===========================================================
figure                              status
=================================== ===========================================================
L2-BTB hit costs at most three      Met on edge-application (2.995). Sensor-gateway measures
bubbles                             3.002 (``make test-top_sensor_perf_l2btb``): two of 95
                                    iterations take 1 and 4 cycles more, when the L2-BTB's
                                    replacement pointer, shared by all sets, evicts a block of
                                    the chain.
prefetcher removes 25 % of L1-BTB   Not measured: the prefetcher is not built.
demand misses
fetch within 12 cycles of a wake    Not measured: the power controller is not built.
interrupt after WFI; clock enables
low in idle
streaming read: four misses in      Met on edge-application at the top level with an always-
flight at 80 % of AXI read          ready slave at 200 MHz (``make test-top_edge_perf_stream_fast``).
bandwidth                           The D-cache unit test shows the figure falls with slave
                                    latency: 80 % holds up to about 4 AXI cycles of latency and
                                    is 51 % at 16 (``make test-dcache``,
                                    ``dc_stream_rd_bw_pct``); about 19 of the 31 core cycles an
                                    MSHR is held are spent in the core (crossing, fill, install,
                                    re-allocation). The requirement names no memory latency.
                                    Sensor-gateway, with one MSHR, reaches about 28 %.
timing at 2.5 ns                    Not signed off: ``make synth`` and ``make pnr`` do not exist
                                    yet. An exploratory synthesis of the whole sensor-gateway
                                    core (Yosys with the flow's abc speed script, OpenROAD
                                    buffering before placement, OpenSTA, slow corner, no wires)
                                    failed only the EX1 multiplier path, by 118 ps; the
                                    multiplier now registers carry-save products (that stage
                                    alone: -23 -> +740 ps; the whole core was not run again).
                                    Timed as their own tops with 1 ns port budgets, the ROB's
                                    event register, rename's ready and the instruction-buffer
                                    write were fixed (+659, +284, +692 ps now); still failing
                                    as own tops: the fetch unit's squash path into the
                                    instruction buffer (-220 ps), the FTQ's flush redirect to
                                    the prediction unit (-149 ps, input to output), the LSU's
                                    M1 cache request after the branch kill (-128 ps, input to
                                    output) and the CSR response of the ROB (-133 ps). Slack
                                    left before placement is small on the divider operand and
                                    result-bus paths from the registered branch kill (+357 to
                                    +585 ps in the whole core).
=================================== ===========================================================

Weaknesses found by review
--------------------------

=================================== ===========================================================
where                               weakness
=================================== ===========================================================
LSU store drain                     If a committed store's line was evicted and its refill
                                    then returns an error, the drain retries the store for ever
                                    (a hang); production behaviour would drop the store and
                                    raise the imprecise bus-error interrupt.
LR/SC after a trap                  An SC at the reserved address after a trap succeeds, as in
                                    the co-simulation's Spike; standalone ``spike
                                    --log-commits`` fails it (both are allowed). No program
                                    does LR, trap, SC.
SC without a reservation            An SC with no reservation to an error window fails without
                                    a bus access; Spike raises a store access fault.
fences                              Every fence waits for the store queue to drain, whatever
                                    its predecessor and successor bits (stronger than needed).
CSR differences from Spike          The core treats ``tselect`` as illegal (no trigger module),
                                    stores mhpmevent selectors and reports ``marchid`` 0;
                                    Spike reads ``tselect`` as 0, keeps mhpmevent at 0 and
                                    reports ``marchid`` 5. The programs avoid these.
decode-time resteer                 A ``jalr`` predicted with another indirect type (a return
                                    predicted as an indirect jump) is not corrected at decode,
                                    and a not-taken prediction at a non-branch leaves the bad
                                    BTB entry in place until it is replaced.
fetch unit                          No MMU port group on ``wk_ifu`` yet (it comes with the
                                    MMU); no PMP check of fetches.
branch recovery                     A mispredict costs seven cycles from resolution to the
                                    first dispatch of the correct path (FTQ, fetch, buffer,
                                    decode, rename), measured on the Fletcher kernel.
serializing CSR reads               Every SYSTEM instruction, including counter reads, waits
                                    for an empty ROB.
scoreboard interrupts               At an interrupt the scoreboard tells Spike only about the
                                    line the core took, so interrupt priority is checked by the
                                    self-checking handlers (``irq_prio``), not by Spike.
AXI checkers                        The top-level AXI agent has no per-beat error injection
                                    and writes no data before its address; the D-cache unit
                                    test has its own slave for those cases.
=================================== ===========================================================
