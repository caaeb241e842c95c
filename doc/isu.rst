Issue unit
==========

The issue unit ``wk_isu`` (``rtl/isu``) holds the three issue queues, the busy tables, the
integer and FP register files and the bypass network. It takes dispatched micro-ops, wakes them
when their sources will be ready, selects the oldest ready op per issue port, reads the register
files and hands each op with its operands to its execution unit. This section refines the issue
timing of ``interfaces.rst`` (which is binding) into rules exact enough for a cycle-accurate
reference model of the scheduler.

.. contents::
   :local:

Overview
--------

====================== ===============================================================
block                  contents
====================== ===============================================================
integer queue          ``IQ_INT_ENTRIES`` entries, three issue ports: port 0 ALU0 and
                       CSR, port 1 ALU1, multiplier and divider, port 2 branch unit
                       (branches, ``jal``, ``jalr``, ``auipc``)
memory queue           ``IQ_MEM_ENTRIES`` entries, one issue port for loads, store
                       addresses, LR/SC, AMOs and ``sfence.vma``, plus the store-data port
FP queue               ``IQ_FP_ENTRIES`` entries, one issue port to the FPU
busy tables            one bit per integer and per FP physical register
register files         integer ``INT_PREGS`` x 64 (register 0 reads zero), FP
                       ``FP_PREGS`` x 64, flop arrays
bypass network         every result bus to every operand, at RR and at EX1
load tracker           the loads in M2 and M3: speculative wakeup and load resolution
====================== ===============================================================

Modules: ``wk_isu`` (top), ``wk_issue_queue`` (one parameterized queue, three instances),
``wk_iq_age`` (age matrix and oldest-first select), ``wk_iq_alloc`` (entry allocation),
``wk_isu_busy`` (busy tables and dispatch-time readiness), ``wk_isu_rf`` (the two register
files and the assignment of their read and write ports to the issue ports and result buses),
``wk_isu_regfile`` (flop register file), ``wk_isu_pipe`` (RR and EX1 stages of one issue
port), ``wk_isu_ldtrack`` (load tracker) and the package ``wk_isu_pkg`` (wakeup and tag
types, kill and bypass functions, also used by ``rtl/exu``).

Pipeline and timing
-------------------

========= ==========================================================================
stage     work (one 2.5 ns cycle each)
========= ==========================================================================
S1        dispatch: busy-table lookup with same-cycle wakeup bypass, entry write
I1        wakeup compare and oldest-first select (``_i1``)
RR        register-file read and bypass from the buses of this cycle (``_rr``); the
          branch port reads the FTQ
EX1/M1    the op and its operands at the unit input after the EX1 bypass (``_x1``,
          ``_m1``): ``isu_exu_req_o``, ``isu_lsu_req_o``, ``isu_lsu_std_o``,
          ``isu_fpu_req_o``
========= ==========================================================================

An op written by dispatch at the edge that ends cycle *s* can be selected from *s+1*. An op
selected in cycle *t* reads its operands in *t+1* and is at its unit's input in *t+2*. A
single-cycle result is on its result bus in *t+3*, where a dependent selected in *t+1* takes it
through the EX1 bypass, so dependent single-cycle ops issue back to back.

Timing at 2.5 ns. Every wakeup bus comes from a register (the RR-stage registers, the
multiplier and load trackers, the divider, the LSU and FPU wakeup outputs), so the loop is:
register, 8-bit tag compare against six buses, OR into the operand ready bits, AND into the
request, the age-matrix grant (one AND and one OR over the entries), then the payload
multiplexer into the RR register. The RR stage is a flop-array read multiplexer (96 to 1)
followed by a 6-to-1 bypass multiplexer. EX1 compares the operand tags against the tags of the
five result buses (all registers) and selects; the execution unit's adder follows in the same
cycle. Load cancels and kills are applied after the grant, per entry, and never enter the
select loop.

Measured before placement (slow corner, each part synthesized alone with its port budgets,
``synthesis.rst``, Issue unit, execution units and FPU): in the integer queue the path from a
wakeup bus through the compare, the select and the payload multiplexer to the issue outputs is
928 ps (+922 ps of slack into the RR registers); the EX1 bypass of ``wk_isu_pipe`` is 438 ps,
and the ALU loop through it has about +640 ps.

Ports of wk_isu
---------------

Parameters: ``INT_ENTRIES`` (``IQ_INT_ENTRIES``), ``MEM_ENTRIES`` (``IQ_MEM_ENTRIES``),
``FP_ENTRIES`` (``IQ_FP_ENTRIES``), ``DIS_W`` (``DECODE_W``), ``NUM_INT_PREGS``
(``INT_PREGS``), ``NUM_FP_PREGS`` (``FP_PREGS``). Checked at elaboration: each queue holds at
least ``DIS_W`` and at least two entries, ``DIS_W`` equals ``DECODE_W``, both register counts fit
``wk_preg_t`` and are at least 33.

================================ ===== =====================================================
Port                             Dir   Meaning
================================ ===== =====================================================
``clk_i``, ``rst_ni``            in    clock, asynchronous active-low reset
*Dispatch*
``dis_isu_valid_i[DIS_W]``       in    slot enters the queue named by its ``iq``
``dis_isu_uop_i[DIS_W]``         in    ``wk_uop_t`` per slot
``isu_dis_free_int_o``           out   free integer-queue entries, ``$clog2(INT_ENTRIES+1)``
``isu_dis_free_mem_o``           out   free memory-queue entries
``isu_dis_free_fp_o``            out   free FP-queue entries
*Recovery*
``exu_br_update_i``              in    ``wk_br_update_t``: mask clear, kill by mask
``rob_flush_i``                  in    ``wk_flush_t``: kill everything
*Integer issue (EX1)*
``isu_exu_req_o[3]``             out   ``wk_exec_req_t`` ports 0 to 2, operands after bypass
``isu_exu_bru_rr_valid_o``       out   port 2 holds an op in RR (enables the FTQ capture)
``isu_exu_bru_rr_ftq_idx_o``     out   its ``ftq_idx``, for ``exu_ftq_rd_idx``
*Divider*
``exu_isu_div_busy_i``           in    the divider holds an op
``exu_isu_div_req_i``            in    the divider asks for a result-bus 1 slot
``isu_exu_div_gnt_o``            out   slot granted: result on bus 1 three cycles later
``exu_isu_div_wakeup_i``         in    ``wk_wakeup_t`` from the divider (two cycles before)
*Memory (M1)*
``isu_lsu_req_o``                out   ``wk_exec_req_t`` memory port
``isu_lsu_std_o``                out   ``wk_std_t`` store data
``lsu_isu_load_spec_i``          in    ``wk_load_spec_t`` at M3
``lsu_isu_wakeup_i``             in    ``wk_wakeup_t`` late loads, LR, SC, AMOs
*FP (F1)*
``isu_fpu_req_o``                out   ``wk_exec_req_t`` FP port, three operands
``isu_fpu_rr_valid_o``           out   an FP op is in RR
``fpu_isu_fmisc_block_i``        in    do not select an ``FU_FMISC`` op
``fpu_isu_fdiv_wait_i``          in    do not select ``FU_FPU`` or ``FU_FMISC`` ops
``fpu_isu_fdiv_busy_i``          in    the FP divide/square-root unit cannot take an op
``fpu_isu_wakeup_i``             in    ``wk_wakeup_t`` from the FPU
*Result buses (W)*
``exu_isu_wb_i[3]``              in    ``wk_wb_t`` buses 0 to 2 (ALU0/CSR, ALU1/MUL/DIV, BRU)
``lsu_isu_wb_i``                 in    ``wk_wb_t`` bus 3 (``fp`` selects the file)
``fpu_isu_wb_i``                 in    ``wk_wb_t`` bus 4 (``fp`` selects the file)
*Status*
``isu_evt_load_replay_o``        out   event ``EVT_LOAD_REPLAY``: a load resolution cancelled
``isu_pmu_idle_o``               out   no op in any queue or stage of the isu (registered)
================================ ===== =====================================================

Every output ``valid`` already excludes an op that the ``exu_br_update_i`` or ``rob_flush_i`` of
the same cycle kills, and every output ``br_mask`` has the bit of that cycle's resolution
cleared. ``isu_exu_req_o[p].rs2`` carries the register value; the unit itself selects the
immediate when ``rs2_used`` is low. ``rs3`` is zero on the integer and memory ports.

Dispatch
--------

A slot is **accepted** in cycle *c* when ``dis_isu_valid_i`` is high and neither a mispredict
(``exu_br_update_i.valid`` and ``.mispredict``) nor ``rob_flush_i.valid`` is high in *c*. An
accepted slot goes to the queue named by ``uop.iq`` (``IQ_INT``, ``IQ_MEM``, ``IQ_FP``; a slot
with ``IQ_NONE`` is an error flagged by the checker). Dispatch never sends a queue more ops than
its free count of that cycle.

Allocation. The accepted slots of a queue, in slot order, take that queue's free entries in
increasing index order (``wk_find_first_n`` on the registered free vector). An entry freed at
the end of a cycle can be allocated from the next cycle. Entry indices are not visible outside
the isu; the order of ops is held by the age matrix.

Free counts. ``isu_dis_free_*_o`` is registered: the number of entries not valid after the edge.
It is exact at the start of the cycle and ignores the frees of that cycle (conservative).

Stored payload. An entry keeps the ``wk_exec_uop_t`` fields of the uop (with ``br_mask`` cleared
by the resolution of the dispatch cycle) and, per source operand (``rs1``, ``rs2``, and ``rs3``
in the FP queue), a tag (``fp``, ``preg``), a ``ready`` bit and a two-bit **shadow** vector
(below). A source with ``rsN_used`` low, and an integer source with ``preg`` 0, gets tag
integer 0 (which no wakeup names), ``ready`` 1 and shadow 0.

Port binding. Each entry of a queue is bound at dispatch to one issue port: the only port that
takes its ``fu`` class, or, for a class that two ports take (``FU_ALU``: ports 0 and 1), the port
given by a toggle register of the queue (reset 0: port 0; 1: port 1). Each accepted op of such
a class takes the current toggle value and flips it for the next one, in slot order within a
cycle and across cycles. Kills do not change the toggle.

Readiness at dispatch. For slot *k* and a used source with tag (*f*, *r*) in cycle *c*:

* not ready if an accepted slot *j* < *k* of the same cycle has ``rd_we`` and
  (``rd_fp``, ``pdst``) = (*f*, *r*) (a producer in the same group);
* else ready if some wakeup bus *b* of cycle *c* names (*f*, *r*) and is not cancelled in *c*
  (see `Load speculation`_); the stored shadow is then {0, bit 1 of that bus's shadow};
* else ready if the busy table bit (*f*, *r*) is clear and the load resolution of cycle *c* does
  not cancel (*f*, *r*); stored shadow 0;
* else not ready.

Busy table. One bit per physical register of each file, reset to zero (integer register 0 is
never busy). At the edge that ends cycle *c*: the ``pdst`` of every accepted slot with ``rd_we``
is set; the pdst of a cancelled load resolution of *c* is set unless a wakeup of *c* that is not
cancelled names it (the LSU may send a load's late wakeup in the load's own M3 cycle); every
wakeup bus of *c* that is not cancelled in *c* clears its (``fp``, ``pdst``). The dispatch set
wins over a clear. The table is never
speculative: every clear that a load cancel could undo is either the load's own wakeup (undone
by the set at its resolution) or a wakeup in the resolution cycle itself (not applied).

Wakeup buses
------------

Six wakeup buses reach every operand of every queue and the dispatch readiness. Each carries
``valid``, ``fp``, ``pdst`` and a shadow vector. A wakeup on bus *b* in cycle *w-2* means that
``pdst`` is on a result bus in *w*, and makes its consumers eligible for selection in *w-2*
itself.

===== ============================================================ ======== =========
bus   source (in the cycle of the wakeup)                           fp       shadow
===== ============================================================ ======== =========
0     port 0 RR register: a valid op with ``rd_we`` (ALU0, CSR)      0        {0, s}
1     port 1: RR register holds a valid ``FU_ALU`` op with           0        {0, s} /
      ``rd_we``; or the multiplier tracker; or                                 0 / 0
      ``exu_isu_div_wakeup_i``
2     port 2 RR register: a valid op with ``rd_we``                  0        {0, s}
3     load tracker M2: a load (``OP_LOAD``, ``OP_LOADU``) with       rd_fp    {1, 0}
      ``rd_we`` issued four cycles before its M3
4     ``lsu_isu_wakeup_i``                                           in       0
5     ``fpu_isu_wakeup_i``                                           in       0
===== ============================================================ ======== =========

*s* is the RR register's speculation bit (below). The three sources of bus 1 never coincide:
they are the three users of result bus 1, and the execution unit's section (Result bus 1) gives each its own cycle (the
checker asserts it). The multiplier tracker is a register loaded from the port 1 EX1 output
when it holds a valid ``FU_MUL`` op with ``rd_we``: a multiply selected in *t* wakes in *t+3*
and is on bus 1 in *t+5*. The RR-stage wakeups of buses 0 to 2 are driven from the RR register
as it stands; they are not withheld for a kill of the same cycle (the consumers are younger and
die too), and a load cancel reaches them through their shadow.

Wakeups from the LSU, the FPU and the divider must come from registers, must name only live ops
and must not be sent for an op after the cycle that kills it, and a load's wakeup must come no
later than its completion.

Select
------

Per operand, in cycle *c*: ``match_b`` = bus *b* valid and its (``fp``, ``pdst``) equals the
operand tag; an operand is **available** when ``ready`` or any ``match_b``.

Each entry has a main half and, in the memory queue for an op that takes an SQ entry
(``OP_STORE``, ``OP_SC``, the AMOs), a data half. Each half has ``pending`` (not yet done) and
``spec`` (issued in a load's shadow, awaiting the resolution). The main half needs ``rs1``,
``rs2`` and ``rs3`` (those used), except in a split entry, where it needs ``rs1`` only and the
data half needs ``rs2`` only.

A half **requests** port *p* in cycle *c* when the entry is valid, the half is pending and not
spec, every operand it needs is available, the entry is bound to *p* (the data half: the
store-data port) and its ``fu`` class is not blocked on *p* in *c*:

====================== =====================================================================
class and port         blocked in cycle *c* when
====================== =====================================================================
``FU_ALU`` on port 1   the port 1 EX1 register holds a valid ``FU_MUL`` op (its result has the
                       bus-1 slot of an ALU selected now), or ``isu_exu_div_gnt_o`` is high
``FU_MUL`` on port 1   ``exu_isu_div_req_i`` is high (the divider gets a slot within two
                       cycles)
``FU_DIV`` on port 1   ``exu_isu_div_busy_i``, or the port 1 RR or EX1 register holds a valid
                       ``FU_DIV`` op
``FU_FDIV`` (FP port)  ``fpu_isu_fdiv_busy_i``, or the FP RR or F1 register holds a valid
                       ``FU_FDIV`` op
``FU_FMISC`` (FP port) ``fpu_isu_fmisc_block_i`` (the FMA pipeline's F3 holds an op: its result
                       has the bus-4 slot of a short op selected now) or
                       ``fpu_isu_fdiv_wait_i``
``FU_FPU`` (FP port)   ``fpu_isu_fdiv_wait_i`` (the divider's result waits for a bus-4 slot)
====================== =====================================================================

Head rule. A class in the queue's ``HEAD_FU`` set (``FU_CSR`` in the integer queue) also needs
the entry's ``at_head`` bit: a register set at the end of a cycle in which the entry is valid and
its ``rob_ptr`` equals ``rob_isu_head_i`` (the ROB's registered head pointer). A CSR op thus
issues at the earliest the cycle after it became the oldest op in the ROB; the compare is off
the select path. A serializing CSR op is alone in the ROB, so it only waits that cycle; a
counter read that is not serializing (``doc/decode.rst``) waits until every older op has
retired. Entries are allocated only from free entries, so a stale ``at_head`` never reaches a
new op.

"Holds a valid op" reads the stage register as it stands in *c*, before any kill or cancel of
*c*. Each port grants its oldest requesting half (age matrix); the ports of a queue never compete
for a half, since each entry is bound to one port. The store-data port's grant is withdrawn in a
cycle where the memory port grants an ``OP_SFENCE`` with ``rs2_used`` (which reads ``rs2``
through the store-data read port).

Issue shadow and issue. The issue shadow of a granted half is the OR, over the operands it needs,
of the operand's shadow (when ``ready``) and the shadows of the buses it matches. The grant
**issues** (loads the RR register of the port) unless the entry is killed in *c* or bit 0 of the
issue shadow is set and the load resolution of *c* cancels. The RR register's speculation bit is
bit 1 of the issue shadow.

Half state at the edge that ends *c*:

* issued with issue shadow bit 1 set: ``spec`` set (the half stays pending);
* issued otherwise: ``pending`` cleared (done);
* a half with ``spec`` set in *c*: ``spec`` cleared, and ``pending`` cleared unless the load
  resolution of *c* cancels and one of its needed operands has shadow bit 0 set (replay: the half
  requests again once that operand is woken again).

An entry is **freed** at the end of the cycle where no half is pending any more (a main half
done without shadow frees its entry at the end of its select cycle), or when it is killed.

Age matrix
----------

For every pair of entries one bit says which is older (upper triangle, ``N(N-1)/2`` flops). An
entry written at an edge is younger than every entry valid before the edge and than the entries
of earlier slots written at the same edge. Entry *e* is granted on port *p* when it requests *p*
and no older entry requests *p*: one AND per pair and an OR per entry, no search loop.

Load speculation
----------------

A load selected in cycle *T* is in RR in *T+1*, at M1 (``isu_lsu_req_o``) in *T+2*, in M2 in
*T+3* and in M3 in *T+4*; a hit puts its data on bus 3 in *T+5*. The isu wakes the load's
dependents on bus 3 in *T+3* for a hit, so a dependent is selected in *T+3* and meets the data
at EX1 in *T+5*: load-to-use three cycles. The load tracker holds the M2 and M3 copies of every
live ``OP_LOAD``/``OP_LOADU`` with ``rd_we`` (killed by mask and flush like any stage).

Shadow vector. Bit 0 of a shadow in cycle *c* marks a dependence on the load whose resolution is
in *c*; bit 1 on the load whose resolution is in *c+1*. Every holder shifts its vector each
cycle (bit 1 into bit 0). Since at most one load is in M3 per cycle, two bits cover every
unresolved speculative wakeup.

Load resolution. In cycle *c* the load in the tracker's M3 register (if any) resolves: it is
**confirmed** when ``lsu_isu_load_spec_i.valid`` and ``.hit`` are high, and **cancelled**
otherwise (a miss, a hold, or no report). A kill in the same cycle does not change the
resolution. The LSU must report ``wk_load_spec_t`` for every such load exactly in its M3 cycle,
with its ``pdst`` and ``fp`` (checked), and after a cancel must send ``lsu_isu_wakeup_i`` two
cycles before the data reaches bus 3 (at the earliest in the M3 cycle itself).

A cancel in cycle *c* acts on everything with shadow bit 0 set:

* operands: ``ready`` cleared (and a wakeup of *c* whose shadow bit 0 is set does not set it);
* halves with ``spec`` set: back to pending (replay);
* grants of *c* with issue shadow bit 0: not issued;
* RR registers with the speculation bit: not passed to EX1 (the unit never sees the op);
* the busy table: the load's ``pdst`` set again; wakeups of *c* with shadow bit 0 not applied;
* ``isu_evt_load_replay_o`` is high in *c*.

Operand update at the edge that ends *c* (``keep`` = ``ready`` and not (shadow bit 0 and cancel);
``wake`` = some bus matches and is not cancelled, a bus being cancelled when its shadow bit 0 is
set and *c* cancels): ``ready`` becomes ``keep`` or ``wake``; the shadow becomes
{0, (``keep`` and shadow bit 1) or (bit 1 of the shadow of a bus in ``wake``)}.

So a dependent issued in the load's shadow is cancelled in RR (selected in *T+3*) or at its
select (selected in *T+4*); a dependent of that dependent, woken in *T+4* by the RR-stage
wakeup, is cancelled at its select; nothing past RR is ever cancelled, and only the operands
that named the load (directly or through a cancelled single-cycle op) lose ``ready``.

Kill and flush
--------------

When ``exu_br_update_i.valid`` is high, bit ``br_tag`` is cleared from every ``br_mask`` held
(entries, RR and EX1 registers, trackers) at the edge, and from the masks of ops dispatched or
issued in that cycle. With ``mispredict`` also high, every holder whose mask has the bit loses
its op at the edge, and no dispatch slot is accepted. ``rob_flush_i.valid`` empties every queue,
stage register and tracker at the edge and accepts no dispatch. The busy table and the toggle
are not changed by kills: the registers of killed ops return to the free list and are set busy
again when dispatch allocates them.

Result buses, register files and bypass
---------------------------------------

Result bus 1
  ALU1 selected in *t* uses bus 1 in *t+3*, a multiply selected in *t* in *t+5*, and a divider
  granted in *g* in *g+3*. ``isu_exu_div_gnt_o`` = ``exu_isu_div_req_i`` and the port 1 EX1
  register does not hold a valid multiply. The two blocks above (ALU behind a multiply in EX1 or
  a grant; multiply while the divider asks) make the three uses disjoint and keep the divider
  from waiting behind a stream of multiplies.

Register files
  Integer: ``INT_PREGS`` x 64 flops, register 0 not stored and read as zero; write ports from
  buses 0 to 4 (bus 3 and 4 when ``fp`` is low); read ports: two per integer port, memory
  ``rs1``, the store-data/``sfence`` ``rs2`` port, the FP port's ``rs1`` (integer source of
  conversions and moves): nine. FP: ``FP_PREGS`` x 64 flops; write ports from buses 3 and 4 (when
  ``fp`` is high); read ports: the FP port's three operands and the FP store data: four. A write
  at the edge is read in the next cycle. Datapath flops have no reset.

Bypass
  At RR, an operand whose tag equals a valid bus of this cycle (same ``fp`` and ``pdst``) takes
  the bus value instead of the register file (the write happens at the end of the cycle). At
  EX1 the same compare against the buses of the EX1 cycle replaces the value read at RR. A
  value on a bus in *w* thus reaches a consumer selected in *w-2* (EX1 bypass), *w-1* (RR
  bypass) or later (register file). Two buses never carry the same register in a cycle.

Memory and store-data ports
---------------------------

Memory port: ``isu_lsu_req_o`` at M1 carries the op, ``rs1`` (base) and, for ``OP_SFENCE``,
``rs2`` (ASID). For a split op the address half issues when ``rs1`` is available; the data half
issues on the store-data port when ``rs2`` is available and reaches the LSU as ``isu_lsu_std_o``
(``sq_ptr``, ``br_mask``, the register value after the EX1 bypass, integer or FP by the operand
tag) two cycles after its select. The two halves issue in any order or in the same cycle; the
entry is freed when both are done. The LSU accepts one op and one store data per cycle (no
ready).

FP port
-------

The FP queue (``FU_FPU``, ``FU_FMISC``, ``FU_FDIV``) issues one op per cycle to
``isu_fpu_req_o`` with up to three operands (``rs1`` from either file by its tag).
``isu_fpu_rr_valid_o`` tells the FPU that an op is in RR (its clock enable rises then). The FPU
sends its own wakeups on wakeup bus 5, two cycles before its result is on result bus 4, and
keeps its bus slots free through the blocks above (``fpu.rst``).

State summary
-------------

Per queue: entry valid, halves (``pending``, ``spec``) per entry, payload, operand tags,
``ready`` and shadow per operand, bound port, the age matrix, the binding toggle, the free
count. Per port: RR register (valid, payload, tags, speculation bit) and EX1 register (valid,
payload, operand values and tags). The busy tables, the multiplier tracker, the load tracker
(M2, M3). Control state (valids, halves, ready bits, shadows, busy bits, toggle, counts) is
reset; payloads, values and tags are not.

Assertions
----------

Bound checkers in ``dv/assertions/isu`` (``wk_isu_bind.sv``):

* ``wk_issue_queue_sva``: grants one-hot or zero per port and disjoint across ports, each a
  subset of the requests and the oldest of them; no grant to an invalid entry; the free count
  equals the number of invalid entries; an allocation targets an invalid entry; no more accepted
  slots than free entries; ``spec`` lasts one cycle; no issue of an op killed in that cycle.
* ``wk_isu_sva``: no output ``valid`` with a ``br_mask`` bit that the resolution of that cycle
  kills, nor in a flush cycle; at most one source on wakeup bus 1; no dispatch to ``IQ_NONE``;
  ``lsu_isu_load_spec_i.valid`` in the M3 cycle of every tracked load, only then, and with its
  ``pdst``;
  no result bus with integer ``pdst`` 0; no two result buses with the same register; the
  divider grant only when requested.

Verification
------------

The issue-queue testbench (``dv/unit/iq``, test plan in ``testplan_iq.rst``; ``make test-iq``
and ``test-iq_sensor``) runs the integer, memory and FP queues side by side against its own
reference scheduler written from this section: random dispatch, wakeups, kills by branch mask,
speculative load wakeup with cancel and replay. It checks every issue at queue level (which op,
which cycle, source tags, speculation bit; operand values are not part of a queue) and measures
three independent integer issues per cycle, one per cycle along a dependent chain and three
cycles load to use. The parts of the issue unit around the queues (busy table, register-read
pipes, load tracker) are modelled by that testbench, not tested by it; the top-level programs
exercise them.

The top-level testbench compiles every unit's checkers (``dv/assertions/wk_core_sva.f``),
these included.
