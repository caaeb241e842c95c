Power controller
================

The power controller (``rtl/pmu``, top ``wk_pmu``) owns every clock gate of the core, runs
WFI light idle and implements the AMBA LPI Q-Channel. Status: specified; the RTL is not built
yet (see ``known_issues.rst``). Until it lands every unit runs on the ungated core clock,
``qaccept_no`` is held high (never accepts), ``qdeny_o`` low and ``qactive_o`` high.

Clock gates
-----------

Every gate is a ``wk_clock_gate`` in ``wk_pmu``, with ``test_en_i`` forcing it on. Each gated
unit tells the controller it has work (``<unit>_pmu_busy``) and the controller raises the
enable a cycle before work arrives (from the request that brings it: an issue into the FP
queue, a trigger of the prefetcher, a TLB miss, a dispatch of a memory op):

================= ====================================================================
gate              enable
================= ====================================================================
FPU               FS not Off, and an FP op in the FP queue or the FPU pipelines
L1-BTB prefetcher prefetcher enabled and a trigger, queue entry or request in flight
walkers           a TLB miss pending or a walk in flight
LSQ               an entry in the LQ or SQ, or a memory op being dispatched
front end         not in light idle or quiesce
back end, caches  not in light idle or quiesce
================= ====================================================================

Only the power controller, the interrupt synchronizers and the bus interface stay on the
ungated clock.

WFI light idle
--------------

When WFI commits with no enabled interrupt pending, the ROB raises ``rob_pmu_wfi_idle``. The
controller waits until the core has drained (the ROB empty, no LQ or SQ entry, no MSHR or
write-back busy, ``biu_pmu_idle_o``), then lowers the front-end, back-end and cache enables;
every gated unit's enable stays low throughout idle (requirement). A pending enabled
interrupt (from the synchronizers, before the gated CSR logic) raises the enables again and
the fetch unit requests the next instruction within 12 core cycles of the interrupt line's
change (requirement): two cycles of synchronizer, one to raise the enables, one for the gates,
then the redirect to the trap vector and the I-cache access.

Q-Channel
---------

States follow the AMBA LPI specification: Q_RUN, Q_REQUEST, Q_STOPPED, Q_EXIT, Q_DENIED.
``QREQn`` falls (synchronized): the controller asks the fetch unit to stop at an instruction
boundary, waits for the ROB to empty, asks the LSU to drain the SQ, starts the D-cache clean
engine, waits for it and for ``biu_pmu_idle_o`` (every outstanding AXI transaction, including
a write-back already on AXI, completes and is accounted), gates the clocks and drives
``QACCEPTn`` low (Q_STOPPED). An enabled interrupt pending at any point before acceptance
denies: ``QDENY`` rises (Q_DENIED), the core resumes fetch, and ``QDENY`` falls after ``QREQn``
rises. From Q_STOPPED, ``QREQn`` rising ungates the clocks, raises ``QACCEPTn`` and resumes
fetch (Q_EXIT to Q_RUN). ``QACTIVE`` is high while the core has work or an interrupt line is
high; it is computed from the ungated clock domain and the raw interrupt lines so that it
stays valid while the core clock is gated. The race of a request with a wake interrupt and a
write-back still on AXI resolves as deny: the write-back completes, the interrupt is taken.
