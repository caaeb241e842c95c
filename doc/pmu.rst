Power controller
================

The power controller (``rtl/pmu``, top ``wk_pmu``) owns every clock gate of the core, runs
WFI light idle and implements the AMBA LPI Q-Channel. It runs on the free-running core clock
with the interrupt synchronizers, the bus interface and the core side of the AXI crossing;
everything else runs on a gated clock.

.. contents::
   :local:

Parts
-----

============== =================================================================================
module         function
============== =================================================================================
``wk_pmu``     top: request synchronizer, light-idle and Q-Channel sequencer, gate enables,
               the seven ``wk_clock_gate`` instances, ``QACTIVE``
``wk_pmu_seq`` the sequencer: states, drain conditions, clean request, dispatch stop
============== =================================================================================

Clock gates
-----------

Every gate is a ``wk_clock_gate`` (latch-based, glitch-free, ``test_en_i`` forces it on) fed
by the free-running core clock; nested domains AND their enables instead of cascading gates,
so every gated clock has the same insertion depth. Enables are computed in the cycle before
the edge they open: the gate's latch is transparent while the clock is low, so an enable that
is high in cycle *t* lets the rising edge that ends cycle *t* through.

============ ======================================= =============================================
gated clock  units                                   enable
============ ======================================= =============================================
``clk_fe``   prediction unit, FTQ, fetch unit,       ``main_en``: not in light idle and not
             decode, the prefetcher's buffer and     stopped (a wake or a quiesce request opens it
             shadow tags                             at once)
``clk_be``   rename, dispatch, issue, execution,     ``main_en``
             ROB and CSR file (its interrupt
             synchronizers stay on the free clock)
``clk_mem``  LSU pipeline, D-cache, MMU (TLBs, L2    ``main_en``
             TLB, walk cache)
``clk_fpu``  FPU                                     ``main_en`` and ``fpu_pmu_busy``
``clk_pf``   L1-BTB prefetcher: triggers, chain      ``main_en`` and ``pf_pmu_busy``
             table, queue, engine
``clk_walk`` page-table walkers                      ``main_en`` and ``mmu_pmu_busy``
``clk_lsq``  load and store queues                   ``main_en`` and ``lsu_pmu_lsq_busy``
============ ======================================= =============================================

While the core reset is asserted every gate is open, so that every gated register sees clock
edges during its reset (a synchronous-reset cell needs them; an asynchronous reset needs none,
but a simulator that starts with the reset already low applies it only on a clock edge). The
gates are held open by a flop that the reset sets asynchronously and the first clock edge after
the release clears (so they stay open in that first cycle too): the core's reset net ends at an
asynchronous pin there, never at a clock-gate enable latch through logic, which would put the
whole reset distribution on a latch's setup path.

Each fine-grained unit computes its own ``*_pmu_busy`` so that it is high at least a cycle
before work reaches the unit's first register, from the request that brings the work (an
FP op in the FP issue queue or being dispatched into it, a prefetch trigger, a TLB miss, a
memory op being dispatched), and low when the unit holds no work. A unit whose clock is off
holds its state, so ``busy`` from its own registers stays what it was when the clock stopped
(low, since the clock only stops when it is low). The bound checker
(``dv/assertions/pmu``) asserts that no unit receives work on an edge its gate blocked, that
every enable is low in every cycle of light idle and of the stopped state, and that no gated
unit holds work there (Light idle gives the one exception, a held prefetch trigger).

Every fine-grained enable comes from its unit's real idle condition; none is tied high.

Light idle
----------

WFI is a serializing op: it reaches the ROB head alone and waits there until ``mip & mie`` is
non-zero (``csr_pmu_wake``), when the ROB commits it (an enabled interrupt is then taken at
the next op). While it waits the ROB raises ``rob_pmu_wfi_idle``. The sequencer enters light
idle when, in the same cycle:

* ``rob_pmu_wfi_idle`` (the WFI is the only op in the ROB, dispatch holds everything after
  it) and no wake;
* the issue queues and execution units are idle (``isu_pmu_idle``, ``exu_pmu_idle``), the LSU
  holds no op and no committed store (``lsu_pmu_busy`` low), the D-cache has no MSHR,
  write-back or clean in progress (``dc_pmu_busy`` low), the fetch unit has no I-cache miss
  outstanding (``ifu_pmu_idle``), the bus interface has no transaction outstanding on either
  side of the crossing (``biu_pmu_idle``), no system bus request of the Debug Module waits
  for its grant, and the FPU, prefetcher and walkers are not busy.

These are the flags of the cycle before the edge that closes the gates, and the front end is
still clocked at that edge: the prediction unit keeps predicting past the WFI, so it can raise
a prefetch trigger (``bpu_pf_trig``, which makes ``pf_pmu_busy`` high) at that very edge. Such
a trigger is held, not lost: the frozen prediction unit keeps it unchanged at the prefetcher's
input, the prefetcher's enable (``main_en`` and ``pf_pmu_busy``) stays low, since ``main_en``
is low, and in the cycle the gates open again the enable is high with the trigger still there,
so the edge that ends that cycle takes it, together with the first edge of the prediction unit.
The same holds for the stopped state, whose last front-end edge is the one that enters STOPPED.
So the rule is: in light idle and in STOPPED every enable is low; no gated unit holds work in
its own registers (the prefetcher's stages, queue and engine are empty, and the FPU, walkers
and LSQ idle); the only work allowed is a trigger held at the prefetcher's input, unchanged
until the wake and taken at the wake edge. The bound checker ``wk_core_pmu_sva`` asserts
exactly this (``a_idle_no_work``, ``a_idle_trig_held``, ``a_wake_takes_trig``), and also that
no gated requester holds a request toward the bus interface (``a_idle_no_bus_req``).

The front end keeps fetching past the WFI until the FTQ and the instruction buffer are full
(the ops after a WFI are on the correct path); it is idle once its misses return. In light
idle ``main_en`` is low: every gated clock stops and every enable is low.

Wake: ``csr_pmu_wake`` is computed from the interrupt synchronizer flops (free clock) and
the static ``mie``/software-pending flops, so it changes in light idle. It opens ``main_en``
combinationally and clears the idle state at the next edge. A quiesce request (the
synchronized ``QREQn`` low) in light idle also opens ``main_en`` in its cycle: the edge that
moves the sequencer to STOP already runs the units, which the clean needs. Light idle ends
with that cycle; every enable is low in every earlier cycle of it.

Wake latency, from the interrupt line's edge at the port to the I-cache read of the code the
wake resumes, in core cycles as the wake monitor counts them (the edge the line follows is 0,
a step is counted at the clock edge that registers it): the two synchronizer flops, then the
CSR file's wake at 3; the sequencer leaves light idle at 4 and the gated clocks run; the ROB
commits the WFI at 5; the interrupt is taken at the next op at 8 (the ROB's flush, and the FTQ's
redirect of the prediction unit in the same cycle); P1 enqueues the trap vector's block into
the FTQ at 9, the FTQ sends the fetch request at 10 and the fetch unit reads the I-cache at 11.
Both configurations take 11 cycles on every wake of the WFI program, within the requirement of
12. Before the flush the fetch unit reads the WFI's fall-through (from 5 to 7 cycles); those
reads are flushed, even where their window holds the vector's address, and are not the wake's
fetch. The monitor (``dv/monitor/wk_wake_monitor.sv``) finds the resumed code from the retire
trace (the trap vector, or the instruction after the WFI when the interrupt is not taken) and
counts the first read of it after the trap; the test flow judges the worst against 12
(``make test-top_edge_pm_wfi_wake``; on sensor-gateway the figure is printed).

``mcycle`` and the other counters run on ``clk_be``: they do not count the cycles of light
idle or of the stopped state.

Q-Channel
---------

The core is an AMBA LPI Q-Channel device. ``QREQn`` passes a two-stage synchronizer. States
(``{QREQn, QACCEPTn, QDENY}``): Q_RUN 110, Q_REQUEST 010, Q_STOPPED 000, Q_EXIT 100,
Q_DENIED 011, Q_CONTINUE 111. ``QACCEPTn`` and ``QDENY`` are driven from flops.

Sequencer states:

============ ===================================================================================
state        action, and the next state
============ ===================================================================================
RUN          normal operation; ``QREQn`` low: DENY if a wake is pending or the hart is
             halted (below), else STOP
IDLE         light idle (gated); a wake returns to RUN, ``QREQn`` low goes to STOP (ungated)
STOP         dispatch holds (``pmu_dis_stop``); wait until the ROB is empty or holds only a
             waiting WFI and the issue queues and execution units are idle (the LSU then holds
             no uncommitted op; its committed stores drain in CLEAN); then CLEAN. A wake
             denies (DENY).
CLEAN        ``pmu_lsu_dclean_req`` high: the LSU drains the SQ and the D-cache clean engine
             writes back every dirty line; on ``lsu_pmu_dclean_done`` go to QUIET. A wake
             goes to DENY_WAIT (the clean is not aborted).
QUIET        wait until the LSU, fetch unit, D-cache, bus interface, FPU, prefetcher and
             walkers are idle (every write-back, including one already on AXI, has its
             response) and no system bus request waits for its grant (one that arrives now
             is granted and its response awaited); then gate every clock and drive
             ``QACCEPTn`` low: STOPPED. A wake denies.
STOPPED      every gated clock off, ``QACCEPTn`` low. A system bus request is not granted
             (``pmu_biu_sba_hold``) and raises ``QACTIVE``. ``QREQn`` high: EXIT.
EXIT         clocks on; ``QACCEPTn`` high at the next edge; dispatch resumes: RUN. A
             system bus request held in STOPPED is granted from RUN on.
DENY_WAIT    ``QDENY`` high; the clean in progress completes, then DENY.
DENY         ``QDENY`` high; dispatch resumes. ``QREQn`` high: ``QDENY`` low, RUN.
============ ===================================================================================

Debug (``doc/debug.rst``): the sequencer's wake is ``csr_pmu_wake`` OR ``dm_core_haltreq``, so
a halt request ends light idle; its deny condition is the wake OR debug mode OR
``dm_core_haltreq``, used wherever the table says a wake denies (RUN, STOP, CLEAN, QUIET): a
quiesce request is denied while the hart is halted or a halt request is pending, and the core
never reaches STOPPED then. ``QACTIVE`` also rises with ``dm_core_haltreq``.

A system bus access of the Debug Module (``dm_pmu_sba_valid``, the DM's request flop) does not
deny: before the accept it goes to AXI as usual and QUIET waits for its response; the accept
is never made in a cycle with a request waiting, so no grant can coincide with it. From the
accept until ``QACCEPTn`` rises again (STOPPED and EXIT) the bus interface grants no system
bus request (``pmu_biu_sba_hold``, the ``QACCEPTn`` flop), so nothing goes out on AXI while
stopped; the waiting request keeps ``QACTIVE`` high, which asks the controller to raise
``QREQn``, and the access is granted after the exit. A controller that keeps ``QREQn`` low
keeps the access waiting (``sbbusy`` reads 1). The gated requesters (fetch unit, D-cache, LSU
device port, walkers) need no hold: they are idle at the accept and their clocks are off.

A denial leaves no trace: dispatch resumes where it stopped, and lines cleaned before the
denial are simply clean. The corner case of the requirements, a request in the same cycle as
a wake interrupt while a write-back is still on AXI, is a denial from RUN: the write-back is
not touched by the sequencer and completes on its own, the interrupt is taken.

Exit restores the run state without a reset: every register kept its value while its clock
was stopped. A reset in any state returns to RUN with ``QACCEPTn`` high and ``QDENY`` low (the
Q-Channel controller sees Q_RUN after a device reset, as the LPI specification allows while
the controller also resets, or Q_REQUEST, which it then resolves).

``QACTIVE`` is ``active_q | (irq lines & mie) | dm_core_haltreq | dm_pmu_sba_valid``:
``active_q`` is a flop registered from the sequencer's next state, so it is low exactly in
the cycles of light idle and of STOPPED and high otherwise; the second term is a combinational AND of the raw (unsynchronized)
interrupt lines with their ``mie`` bits (MEIE, SEIE, MTIE, MSIE), so ``QACTIVE`` rises for a
pending interrupt even while the core clock is stopped by the SoC. The glitch on an
asynchronous line is acceptable: ``QACTIVE`` is a hint that the controller synchronizes.

Interfaces
----------

============================= ===== =========================================================
signal                        dir   meaning
============================= ===== =========================================================
``clk_i``, ``rst_ni``         in    free-running core clock and its reset
``test_en_i``                 in    scan mode: every gate on
``qreq_ni``                   in    Q-Channel request, asynchronous
``qaccept_no``, ``qdeny_o``   out   Q-Channel answers (flops)
``qactive_o``                 out   see above
``irq_lines_i``               in    raw interrupt lines {MEI, SEI, MTI, MSI}
``csr_pmu_irq_en_i``          in    their ``mie`` bits, same order
``csr_pmu_wake_i``            in    ``mip & mie`` non-zero (from flops)
``dm_core_haltreq_i``         in    Debug Module halt request (a DM flop): a wake, raises
                                    ``QACTIVE``, denies a quiesce request
``csr_pmu_debug_mode_i``      in    the hart is in debug mode (``csr_state.debug_mode``):
                                    denies a quiesce request
``dm_pmu_sba_valid_i``        in    the Debug Module's system bus request waits for its
                                    grant (a DM flop): raises ``QACTIVE``, delays the accept
``pmu_biu_sba_hold_o``        out   the bus interface grants no system bus request: high
                                    while ``QACCEPTn`` is low (STOPPED and EXIT)
``rob_pmu_wfi_idle_i``        in    a WFI waits at the ROB head with no wake
``rob_pmu_empty_i``           in    the ROB is empty
``isu_pmu_idle_i``,
``exu_pmu_idle_i``,
``ifu_pmu_idle_i``,
``biu_pmu_idle_i``            in    unit idle
``lsu_pmu_busy_i``,
``dc_pmu_busy_i``             in    unit busy
``fpu_pmu_busy_i``,
``pf_pmu_busy_i``,
``mmu_pmu_busy_i``,
``lsu_pmu_lsq_busy_i``        in    fine-grained enables (see Clock gates)
``pmu_lsu_dclean_req_o``      out   clean request, held until done
``lsu_pmu_dclean_done_i``     in    the clean finished
``pmu_dis_stop_o``            out   dispatch holds (quiesce)
``clk_*_o``                   out   the gated clocks (the gate enables are internal signals
                                    that the bound checker reads)
============================= ===== =========================================================
