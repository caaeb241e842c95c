Issue-queue unit test plan
==========================

The unit test of ``wk_issue_queue`` (``dv/unit/iq``, make targets ``test-iq`` for
edge-application and ``test-iq_sensor`` for sensor-gateway) checks the queue against a reference
scheduler written from the issue-unit section (``isu.rst``: dispatch, select, age matrix, load
speculation, kill and flush) and the issue timing of ``interfaces.rst``. It does not read the
RTL's internals: entries are identified by the op number carried in ``imm``.

.. contents::
   :local:

Structure
---------

The three instances of the configuration run side by side on shared wakeup buses, as in the
issue unit: integer (``IQ_INT_ENTRIES``, three ports, two operands), memory
(``IQ_MEM_ENTRIES``, one port and the store-data port) and FP (``IQ_FP_ENTRIES``, one port,
three operands). The queue checker ``wk_issue_queue_sva`` is bound into each instance.

================================ ===========================================================
class (``dv/unit/iq``)           role
================================ ===========================================================
``wk_iq_ref_queue``,             reference scheduler, one per queue: entries in dispatch
``wk_iq_ref_entry``              order, port binding with the toggle, per-operand ready bit
                                 and shadow, main and data halves, kill, replay
``wk_iq_tb_busy``                busy tables and the readiness given at dispatch
``wk_iq_tb_env``                 the rest of the issue unit: RR and EX1 registers, load
                                 tracker (M1 to M3), multiplier tracker, divider and its
                                 bus-1 slot, LSU and FPU wakeups, branch resolution, the
                                 blocks of the select table
``wk_iq_tb_stim``                registers, checkpoints, random op mix of every class and the
                                 directed programs of the figures
``wk_iq_tb_figures``             throughput figures and their targets
``tb_iq``                        the instances, the cycle loop and the comparison
================================ ===========================================================

Each cycle the environment drives the inputs from its state (dispatch slots with readiness
and shadows, junk in the slots that no queue takes, the six wakeup buses, the load cancel,
the branch resolution, the flush, the blocked classes per port), then every issue port's
valid, op, payload fields, source tags and speculation bit, the store-data port, the free
counts and the empty flags are compared with the models. The environment then advances on
the models' issues.

Checks
------

=============================================== ============================================
property                                        how
=============================================== ============================================
no lost issue                                   every op dispatched and not killed completes
                                                (drains at the end of every phase, with a
                                                limit of 3000 cycles)
no duplicated issue                             a completed op issued once plus once per
                                                replay; cycle-exact comparison
no early issue                                  an issue the model does not make in that
                                                cycle is an error (sources per the model)
oldest-first select                             the granted op per port equals the model's
                                                oldest requester
kill by branch mask and flush in one cycle      no issue of a killed op in its kill cycle;
                                                free count and empty flag the next cycle
load speculation                                speculation bit of every issue, cancel at
                                                select, replay of halves issued in a load's
                                                shadow, ready bits cleared by a cancel
store-data port                                 data half of stores, SC and AMOs apart from
                                                the address; yields to ``sfence.vma``
blocked classes                                 the select-table blocks and random ones
=============================================== ============================================

Phases: four directed programs for the figures, then random traffic ("mixed", "dense
dependences, many misses", a reset under traffic followed by a "kill storm", "full queues")
and a final drain. The test fails if a scenario was never reached: load cancels and hits,
late wakeups in a load's M3 cycle, mispredicts, flushes, RR cancels, divides, multiplies, FP
divides, sources produced in the same dispatch group or woken in the dispatch cycle, and per
queue speculative issues, replays, cancels at select, killed entries and blocked requests,
cycles with several integer issues, the store-data withdrawal, both halves in one cycle.

Figures
-------

Printed as ``FIGURE <name> <value>`` with the target; a missed target fails the test.

============================ ========================================================= ======
figure                       measurement                                               target
============================ ========================================================= ======
``iq_int_indep_ipc``         integer issues per cycle on a stream of independent        3
                             single-cycle ops (ALU, ALU, ``auipc``) fed by dispatch;
                             checked where dispatch is three wide (edge-application),
                             reported only in sensor-gateway (two-wide dispatch)
``iq_int_burst_ipc``         integer issues per cycle when a divide result wakes a      3
                             full queue of independent ALU and branch ops (queue
                             capability, both configurations)
``iq_dep_chain_ipc``         issues per cycle along a chain of dependent ALU ops        1
                             (back-to-back wakeup)
``iq_load_use_cycles``       cycles from a load's select to its dependent's select on   3
                             a hit (average and worst), with the load tracker's timing
                             as the issue-unit section gives it
============================ ========================================================= ======

Planted faults
--------------

Single-line faults, each applied to a copy of the queue RTL (never to the product files) and
run against ``tb_iq`` in edge-application with seed 41 and without the bound checker, so that
the reference model alone is seen to catch it. All nine were caught:

========================================= ===================================== ==========
fault (file: change)                      first failing check                   cycle
========================================= ===================================== ==========
``wk_iq_age``: ops of one dispatch group  memory port issues a younger load     1151
ordered youngest first
``wk_issue_queue``: a grant issues though integer port 2 issues a killed op     1434
the entry is killed
``wk_issue_queue``: a cancelled spec half integer free count one too high       1462
is not replayed
``wk_issue_queue``: a wakeup's shadow bit memory port issues an op the model    1461
1 is not kept in the operand              holds back after a cancel
``wk_issue_queue``: the store-data grant  store-data port issues beside an      1612
does not yield to ``sfence.vma``          ``sfence.vma``
``wk_issue_queue``: the port toggle flips integer port 0 misses an ALU issue    407
for invalid slots too
``wk_iq_alloc``: every slot takes the     integer free count after the first    1
first free entry                          dispatch
``wk_issue_queue``: free count from the   integer free count                    1
entries before the edge
``wk_issue_queue``: a dispatched op keeps issued payload carries a resolved     1379
the mask bit of its cycle's resolution    checkpoint bit
========================================= ===================================== ==========

Not covered
-----------

The issue unit around the queues (busy tables, RR and EX1 stages, trackers, register files,
bypass) is modelled by the testbench, not tested here; ``wk_isu`` as a whole runs in the
top-level tests. Payload fields other than the op, class, destination, ROB pointer, branch
fields and ``rs2_used`` are not compared.
