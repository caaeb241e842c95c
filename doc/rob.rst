ROB, commit, traps and interrupts
=================================

The commit unit (``rtl/rob``) holds every dispatched op in program order until it retires. It
commits up to ``COMMIT_W`` ops per cycle, makes every exception precise, takes interrupts at
the commit boundary, performs the ops that act at the head of the ROB (CSR writes, ``mret``,
``sret``, ``wfi``, ``fence``, ``fence.i``, ``sfence.vma``) and sends the one flush that kills
every uncommitted op. It also holds the CSR file (``registers.rst`` lists every CSR) and the
performance counters. It holds no retire trace: the testbench rebuilds every retire record
from the unit's own signals (`Retire trace`_). All of it runs on ``clk_i`` with the
asynchronous active-low reset ``rst_ni``, except the interrupt synchronizers, which run on the
free-running ``clk_irq_i``.

.. contents::
   :local:

Structure
---------

============================ ================================================================
module                       function
============================ ================================================================
``wk_rob``                   unit top: wiring of the modules below, the ports of the unit
``wk_rob_pkg``               the messages between the modules of the unit
``wk_rob_entries``           entry storage, allocation, completion, head/tail pointers, count,
                             mispredict truncation, FTQ read-port indices
``wk_rob_event``             the oldest-event register (exception or replay of the oldest
                             flagged entry) with its cause and ``tval``
``wk_rob_commit``            commit selection, the head state machine, flush generation,
                             commit and LSU output registers
``wk_csr``                   CSR file top: legality of an access, the OR of the modules' read
                             values, the read-modify-write value, the held write and its
                             commit, broadcast state; wiring of the ``wk_csr_*`` modules below
``wk_csr_pkg``               field positions, WARL masks and the stored ``mstatus`` fields
``wk_csr_status``            privilege, ``mstatus``/``sstatus``, trap entry (delegation,
                             vector, ``xepc``, ``xcause``, ``xtval``), ``mret`` and ``sret``
``wk_csr_regs``              ``medeleg``, ``mideleg``, ``mie``/``sie``, software ``mip`` bits,
                             ``xtvec``, ``xscratch``, ``satp``, ``menvcfg``, counter enables,
                             ``wkctrl``, FP CSRs, identification registers, ``misa``, ``time``
``wk_csr_buserr``            the bus-error record ``wkbuserr``/``wkbuserraddr`` and its interrupt
``wk_csr_irq``               interrupt synchronizers, ``mip``, pending-and-enabled, priority
``wk_csr_counters``          ``mcycle``, ``minstret``, ``mhpmcounter3`` upward and their events
``wk_csr_pmp``               ``pmpcfg`` and ``pmpaddr`` storage with the lock and WARL rules
``wk_csr_debug``             debug mode: ``dcsr``, ``dpc``, ``dscratch0``/``1``, the debug-mode
                             flag, the registered halt requests, ``stoptime``
============================ ================================================================

Parameters of ``wk_rob`` (checked at elaboration):

=================== ====================== ==================================================
parameter           default                rule
=================== ====================== ==================================================
``ENTRIES``         ``ROB_ENTRIES``        at least 4; ``$clog2(ENTRIES)`` equals the index
                                           width of ``wk_rob_ptr_t``; any value, not only a
                                           power of two (64 edge-application, 24
                                           sensor-gateway)
``DISPATCH_W``      ``DECODE_W``           1 to 4, at most ``ENTRIES``
``RETIRE_W``        ``COMMIT_W``           1 to 4, less than ``ENTRIES``
``FPU_PRESENT``     0                      0 or 1: F and D in ``misa``, ``fflags``/``frm``/
                                           ``fcsr`` exist
``PMP_ENTRIES``     ``PMP_REGIONS``        1 to 16
``HPM_N``           ``HPM_COUNTERS``       0 to 29 counting ``mhpmcounter`` registers
=================== ====================== ==================================================

Entry storage
-------------

An entry is a set of flop arrays indexed by the ROB index. The pointers are ``wk_rob_ptr_t``
(index and wrap bit): an increment past ``ENTRIES-1`` returns to 0 and flips the wrap bit, by
comparison, so a ring of 24 costs no divider. ``ROB`` fields per entry:

========================= ====== ==============================================================
field                     bits   use
========================= ====== ==============================================================
``complete``              1      the op has finished executing; set at allocation for
                                 ``FU_NONE`` ops and decode exceptions, else by a completion
``rd_we``, ``rd_fp``      2      commit to rename
``ldst``                  5      commit to rename
``pdst``, ``old_pdst``    2 x 7  commit to rename
``is_load``, ``is_store`` 2      commit to rename and LSU counts (``OP_LOAD``, ``OP_LOADU``,
                                 ``OP_LR`` are loads; ``OP_STORE``, ``OP_SC`` and the AMOs
                                 are stores, as for LQ/SQ allocation)
``br_alloc``, ``br_tag``  1 + 3  commit to rename
``ftq_idx``, ``pc_off``   4 + 4  the PC: ``{start[63:5], pc_off, 1'b0}`` from the FTQ block
``ftq_last``              1      FTQ commit ``block_end``
``kind``                  4      ``NONE``, ``CSR``, ``FENCE``, ``FENCE_I``, ``SFENCE``,
                                 ``MRET``, ``SRET``, ``WFI``, ``DRET`` (ops with a head
                                 action)
``csr_write``             1      a CSR op that writes (``CSRRW``, or ``CSRRS``/``CSRRC`` with
                                 a non-zero ``rs1`` field or ``zimm``): refetch after it
``satp_write``            1      ``csr_write`` and the CSR address (``insn[31:20]``) is
                                 ``satp``, decoded at allocation: the op waits at the head
                                 until the SQ has drained (`Head state machine`_)
``lsu``                   1      ``fu`` is ``FU_LSU``: no interrupt or halt request is taken
                                 before it once the LSU has been given it (`Head state
                                 machine`_)
``fflags``                5      FP exception flags of the completion (cleared at allocation)
========================= ====== ==============================================================

49 bits per entry in edge-application (64 entries), 46 in sensor-gateway (24 entries: 6-bit
physical registers, 2-bit checkpoint tags). The exception cause and ``tval`` are not stored per
entry: only the oldest flagged entry can trap, so one register holds its event (next section).

**What an entry does not keep.** An entry holds only what commit, rename, the FTQ, the LSU
counts and the CSR file use. The instruction encoding, the destination value, the memory
access and the access size are not stored: no part of the design reads them after dispatch,
and a completion (``wk_complete_t``) carries no destination value or memory fields. The one
design use of the encoding at commit, the ``satp`` test of a CSR write, is the ``satp_write``
bit decoded at allocation; the ``tval`` of an illegal instruction comes from the uop at
allocation or from the CSR op's encoding in the event register (`Events`_); the head registers
keep no encoding. Compared with an entry that also kept those fields for a retire trace, this
is 227 flops fewer per entry (228 bits less, one bit more) in both configurations, plus the
head op's 32-bit encoding register and the ``COMMIT_W`` registered retire records of 437 bits.
Flop bits of ``wk_rob`` counted by Yosys (``read_slang`` with the hierarchy kept, ``proc``,
``stat -width``; run by hand, before and after the change):

==================== ====================== ======================
module               edge-application       sensor-gateway
==================== ====================== ======================
``wk_rob_entries``   17,657 to 3,129        6,563 to 1,115
``wk_rob_commit``    1,662 to 319           1,191 to 285
``wk_rob`` (all)     21,670 to 5,799        10,104 to 3,750
==================== ====================== ======================

These counts were taken before debug mode, which adds the fourth ``kind`` bit (one flop per
entry), the debug CSRs and a few control flops; they were not counted again.

Allocation (S1)
~~~~~~~~~~~~~~~

``dis_rob_valid_i[k]`` (contiguous from slot 0) writes entry ``tail + k`` at the end of the
cycle. The ROB uses its own registered copies of ``tail + k`` (the same values dispatch puts in
``uop.rob_ptr``; the checker compares them). Outputs to dispatch, all registered and
accounting for every allocation of earlier cycles: ``rob_dis_tail_o``, ``rob_dis_free_o``
(``ENTRIES`` minus the count, ``$clog2(ENTRIES+1)`` bits) and ``rob_dis_empty_o``. Commits
free entries at the end of their cycle, so a freed entry is offered from the next cycle.
Nothing is allocated in a flush or mispredict cycle.

At allocation the ROB raises these events (oldest slot first, see `Events`_):

* ``uop.exc_valid`` (decode: fetch fault, illegal instruction, ``ecall``, ``ebreak``) with
  ``uop.exc_cause``; ``OP_ECALL`` and ``OP_EBREAK`` raise ``EXC_ECALL_U`` and
  ``EXC_BREAKPOINT`` even without ``exc_valid``;
* illegal instruction for ``mret`` outside M; ``dret`` outside debug mode; ``mret`` and
  ``sret`` in debug mode; ``sret`` in U, or in S with ``mstatus.TSR``;
  ``wfi`` outside M when ``mstatus.TW`` is set, and always in U (S mode is implemented, as in
  the reference model); ``sfence.vma`` in U, or in S with ``mstatus.TVM``.

These checks use the privilege, ``mstatus`` and the debug-mode flag of the allocation cycle.
That equals the state at commit: they change only at a trap, a debug-mode entry, an
``mret``/``sret``/``dret`` or a CSR write, and each of them is followed by a flush that kills every op allocated up to and
including the flush cycle (the state changes at least one cycle before the flush).

Completion
~~~~~~~~~~

Six ports of ``wk_complete_t``: 0 ALU0/CSR, 1 ALU1/MUL/DIV, 2 branch unit
(``exu_rob_complete_i[0..2]``), 3 LSU pipeline, 4 LSU late completion
(``lsu_rob_complete_i[0..1]``), 5 FPU (``fpu_rob_complete_i``). A valid completion sets the
entry's ``complete`` and ``fflags`` at the end of the cycle (commit sees them in the next
cycle) and, with ``exc_valid``, raises an event; the entry keeps no other completion field. Each op completes once (the LSU sends a
store's completion when both its address and its data are known). Completions are ignored in a
flush cycle, and in a mispredict cycle for ops younger than the branch. ``FU_NONE`` ops never
complete on a port. A completion's ``fflags`` are kept in the entry (cleared at allocation);
the commit unit ORs the flags of the ops it commits into ``fflags`` (registered through
``wk_rob_csr_cmt_t``, so the CSR holds them one cycle after the commit) and sets
``mstatus.FS`` to Dirty when a committed op wrote an FP register or raised a flag.

Mispredict
~~~~~~~~~~

``exu_br_update_i`` with ``valid`` and ``mispredict`` sets the tail to the branch's
``rob_ptr`` plus one and the count to the distance from the head to the branch plus one, minus
the commits of the same cycle (which are all older than the branch: a branch commits at the
earliest in the cycle after its completion). The oldest-event register is cleared if its op is
younger than the branch. A flush in the same cycle wins.

Events
------

``wk_rob_event`` keeps the event of the oldest flagged entry: ``valid``, ``rob_ptr``,
``replay`` (an LSU replay rather than an exception), ``cause`` and ``tval`` with a source
(the value, the op's PC, or the PC plus two for the upper half of a straddling instruction).
Each cycle the candidates are the register, the six completions with ``exc_valid``, the LSU
replay request (``lsu_rob_replay_valid_i`` with ``lsu_rob_replay_ptr_i``) and the oldest
allocation event; the oldest by ``rob_older`` wins, ties keep the earlier source in that
order. The register is cleared by a flush and by a mispredict older than its op.
The choice is made in one step: every pair of candidates is compared by pointer in parallel
(both orders of each of the 36 pairs of the nine candidates), a candidate is selected when it
is valid and wins over every other valid candidate, and one AND-OR mux takes the selected
candidate. Every valid candidate names a live entry, on which ``rob_older`` is a
strict order, so exactly one valid candidate is selected, the same one a chain of pairwise
choices in candidate order would give. The valids (which carry the mispredict kill of the
register and of the completions) enter only after the pointer compares.

Invariant: the register holds the oldest flagged live entry. An entry younger than the
register's may also be flagged and is forgotten, but it can only reach the head after the
register's op has left, which happens only by a flush (it traps or replays) or by a mispredict
that removes it and every younger entry too. Commit therefore compares each head slot's
pointer with the register instead of keeping a flag per entry.

``tval`` as the reference model sets it:

================================== ============================================================
cause                              ``tval``
================================== ============================================================
illegal instruction (decode or     the encoding, a 16-bit one zero-extended (from the uop at
allocation check)                  allocation)
illegal instruction (CSR access,   the encoding of the CSR op, kept in a one-entry register
completion port 0)                 at its allocation: a CSR op that can trap is serializing, so
                                   the ROB holds at most one, and it is at the head (a
                                   counter read may follow it but cannot trap)
breakpoint                         the PC of the ``ebreak``
instruction access or page fault   the PC (the parcel address plus two for a fault on the upper
                                   half of a straddling instruction, once the uop carries it)
``ecall``                          zero
load, store or AMO faults          the completion's ``tval`` (the virtual address)
interrupts                         zero
================================== ============================================================

The cause of ``ecall`` is ``EXC_ECALL_U`` plus the privilege at the trap (8, 9 or 11).

Commit
------

The head slots ``head + k`` (k < ``RETIRE_W``) are read from registered copies of the head
pointer plus k, so the read path is one mux per field. In the ``RUN`` state, slot k commits
when every older slot commits and it is valid, ``complete``, not the event register's entry,
not named by an LSU replay request in the same cycle, and of kind ``NONE``. Commit stops at the
first incomplete op, at the flagged op and at an op with a head action. A replay request thus
always wins over the commit of its op: the request reaches the event register at the end of the
cycle and the op replays from there. The head advances by the number committed at the end of
the cycle.

Every commit output is registered: what commits in cycle *c* appears in *c+1*:

* ``rob_ren_commit_o[RETIRE_W]`` (``wk_commit_t``, contiguous from slot 0);
* ``rob_ftq_commit_o``: ``ftq_idx`` of the youngest committed op and its ``ftq_last`` as
  ``block_end`` (blocks older than ``ftq_idx`` are complete);
* ``rob_lsu_commit_loads_o`` and ``rob_lsu_commit_stores_o`` (counts of ``is_load`` and
  ``is_store`` ops), consistent with ``rob_lsu_head_o`` of the same cycle;
* the retire count, the CSR commit and the ``mret``/``sret`` request to the CSR file.

The FTQ read port ``rob_ftq_rd_idx_o`` carries the ``ftq_idx`` of head slot 0 in every cycle;
``ftq_rob_rd_pc_i`` returns the block's start PC in the same cycle. The head op's PC
(``{start[63:5], pc_off, 1'b0}``) is registered into the head registers when the state machine
leaves ``RUN`` (``xepc``, the replay and refetch PCs).

``rob_lsu_head_o`` is the head pointer; ``rob_lsu_head_valid_o`` is high when the ROB is not
empty and in ``RUN``, except while a debug entry or an interrupt is due before a head op that
the LSU has not been given (`Head state machine`_). The LSU performs device accesses, SC and
AMOs, and the walks that set D, only for the head op while it is valid. It is low from the
cycle after a trap or head action is decided until the flush, so an op behind an ``mret`` or a
CSR write is never performed before the flush kills it.

Throughput: ``RETIRE_W`` ops per cycle while the head ops are complete and have no head
action.

Head state machine
------------------

========== ================================================================================
state      behaviour
========== ================================================================================
``RUN``    normal commit; decides the next action for the head op (below)
``WAIT``   a head op with an action waits for its condition, then commits alone
``TRAP``   the trap: request to the CSR file, flush registers loaded
``PRE``    after a committed op that refetches: flush PC computed and registered
``FLUSH``  ``rob_flush_o`` valid for this one cycle; the ROB empties (tail to head, count 0,
           event cleared); completions, allocations and mispredicts are ignored
========== ================================================================================

In ``RUN``, in priority order, for the head (slot 0) in cycle *c*:

0. **Debug entry before the head** (``doc/debug.rst``, debug mode in the core): outside debug
   mode, with the head valid, a pending resethaltreq or a completed step (before any head op),
   or a haltreq (before any head op except an ``FU_LSU`` op that the LSU has been given): no
   op commits in *c*, ``TRAP`` follows with no trap request, the flush goes to the halt entry.
1. **Interrupt.** The CSR file's registered interrupt request is valid, the hart is not in
   debug mode and no step is armed or completed, the head is valid and is not an ``FU_LSU``
   op that the LSU has been given: the interrupt is taken before the head op. No op commits
   in *c*; the head's PC and encoding are latched; ``TRAP`` follows.
2. **Event.** The head is the event register's entry: ``TRAP`` follows (a replay too), also
   when the op is not complete. The event is one of: a replay; outside debug mode a debug
   entry (``EXC_DBG_TRIGGER``, or an ``ebreak`` with the ``dcsr`` bit of the privilege set)
   or a trap; in debug mode an ``ebreak`` (flush to the halt entry) or any other exception
   (flush to the exception entry), both without a trap request.
3. **Head action.** The head op is complete and of a kind other than ``NONE``: its PC is
   latched. If its condition holds already, it commits in *c*, else ``WAIT`` follows.
4. Otherwise normal commit.

The LSU starts the side effects that cannot be undone or repeated (a device load or store, an
LR, SC or AMO, the walk of a store, SC or AMO that sets D) only for the head op while
``rob_lsu_head_valid_o`` is high: the op is then *given* to the LSU. The flop
``lsu_given_q`` records that the head op is an ``FU_LSU`` op given so; it is cleared when slot
0 commits and by every flush except a replay's, which refetches the same op as the next head.
An interrupt or halt request is never taken before a given op, complete or not: it waits until
the op has committed, and is then taken before the next op, or until the op traps. Before an
op that has not been given it is taken at once: while an interrupt is due (the request valid,
outside debug mode, no step armed) or a halt request is (outside debug mode), and the head op
has not been given, ``rob_lsu_head_valid_o`` is low, so the LSU never starts the head op, and
the entry is taken in the same cycle (the held head never waits). resethaltreq and a completed
step hold the head whatever it is. So in a loop of stores, whose head is a store in nearly
every cycle, the interrupt comes before the next store that reaches the head: a cacheable
store writes the D-cache only from the SQ after its commit, a load that executed speculatively
has no side effect and executes again after the handler, and a device access, SC or AMO not
yet given has not started. The wait is at most the completion of one given op (a device
access, an atomic, a cache miss). Neither is taken while the head state machine is outside
``RUN`` (a ``fence.i`` clean in progress, a ``fence`` drain). A CSR op that has executed but not
committed can be interrupted: its held write is dropped by the flush and its read has no side
effect. The same rule keeps the D-bit update exact (doc/mmu.rst, A and D bits): a store, SC or
AMO walks to set D only as the given head, and no interrupt comes between that walk and its
commit. Its DTLB-miss replay flushes back to the op itself, which is then the first op
dispatched and again the head, still given; the interrupt waits until it has committed. The
hold is a few gates on registers (the interrupt and halt requests, the debug-mode and step
flags, ``lsu_given_q``) in front of ``rob_lsu_head_valid_o``.

Conditions and actions of the head ops (the op commits alone, with its commit record):

============== ======================================== ======================================
kind           condition to commit                      after the commit
============== ======================================== ======================================
``CSR``        complete (it executed at the head); a    held write applied; if ``csr_write``:
               write of ``satp`` also waits for the SQ  ``FLUSH_REFETCH`` to the next PC
               drain and the D-cache clean, as          (the PC plus 4: every op that
               ``FENCE_I`` (the walkers read memory)    refetches is a 32-bit instruction)
``FENCE``      ``lsu_rob_sq_empty_i``: no committed     none
               store left in the SQ (all older stores
               are committed, so this orders them).
               Only a ``fence`` whose predecessor set
               has W and successor set has R (not
               ``fence.tso``) gets this kind; every
               other ``fence`` is ``NONE``: its order
               is kept by serialization and the SQ's
               in-order drain (load-store unit
               section, fences)
``FENCE_I``    first ``lsu_rob_sq_empty_i``, then the   ``FLUSH_FENCE_I`` to the next PC (the
               D-cache clean: ``rob_lsu_dclean_req_o``  I-cache invalidate, the FTQ and BTB
               high until ``lsu_rob_dclean_done_i``     prefetcher flush ride on that kind)
``SFENCE``     complete (the LSU executes it), then the ``rob_mmu_sfence_o`` pulses in the
               SQ drain and the D-cache clean, as       next cycle (the MMU flushes its TLBs
               ``FENCE_I``                              and walk cache); ``FLUSH_REFETCH`` to
                                                        the next PC
``MRET``       none                                     ``mret`` applied; ``FLUSH_XRET`` to
                                                        ``mepc``
``DRET``       none                                     ``dret`` applied (privilege
                                                        ``dcsr.prv``, debug mode left, step
                                                        armed with ``dcsr.step``);
                                                        ``FLUSH_XRET`` to ``dpc``
``SRET``       none                                     ``sret`` applied; ``FLUSH_XRET`` to
                                                        ``sepc``
``WFI``        an interrupt pending and enabled in      none
               ``mie`` (``mip & mie`` non-zero),
               regardless of ``mstatus.MIE``/``SIE``
               and delegation, or a halt request;
               none in debug mode or while a step
               is armed (a no-op)
============== ======================================== ======================================

``rob_pmu_wfi_idle_o`` is high while a ``wfi`` waits. When the wake condition comes, the
``wfi`` retires, and if the interrupt is enabled it is taken before the next op (``mepc`` is
the PC after the ``wfi``), as the privileged specification describes. A ``wfi`` that reaches the
head while an enabled interrupt is already requested is interrupted before it (rule 1).

Timing of a trap detected in cycle *c*: ``TRAP`` in *c+1* (the CSR file updates its state at
the end of *c+1*), ``FLUSH`` in *c+2*; fetch restarts at the vector. Timing of a head op that refetches, committed in *y*: commit outputs in *y+1*
(``PRE``, where the CSR file applies the write, ``mret`` or ``sret``), ``FLUSH`` in *y+2*.
Hence:

* no commit output is ever valid in a flush cycle, and there is one flush at a time;
* a flush kills every op allocated up to and including its cycle, and the CSR state that an
  op allocated after the flush sees is already updated.

A replay (``FLUSH_REPLAY``) goes ``RUN``, ``TRAP``, ``FLUSH`` to the op's own PC, with no CSR
update and no trap request (the op did not retire).

Traps
-----

The trap request to the CSR file carries the interrupt flag, the code, ``tval`` and the PC of
the head (``xepc``). The CSR file, in the same cycle (``TRAP``):

* delegates to S when the privilege is S or U and the ``medeleg`` (exceptions) or ``mideleg``
  (interrupts) bit of the code is set, else traps to M;
* computes the vector: ``{xtvec[63:2], 2'b00}``, plus four times the code for an interrupt
  when ``xtvec.MODE`` is vectored; this is the flush PC;
* at the end of the cycle writes ``xepc``, ``xcause`` (interrupt bit 63 and the code),
  ``xtval``; ``xPIE`` = ``xIE``, ``xIE`` = 0, ``xPP`` = the privilege; privilege = M or S.

``mret``: privilege = ``MPP``, ``MIE`` = ``MPIE``, ``MPIE`` = 1, ``MPP`` = U, ``MPRV`` = 0 if
``MPP`` was not M. ``sret``: privilege = ``SPP``, ``SIE`` = ``SPIE``, ``SPIE`` = 1, ``SPP`` =
U, ``MPRV`` = 0 (``SPP`` is never M).

**Instruction address misaligned never occurs.** C is always present and ``misa`` is
read-only, so IALIGN is 16 (the unprivileged specification, "Instruction-address-misaligned
exceptions"): branch and ``jal`` offsets are even, ``jalr`` clears bit 0 of its target,
``mepc`` and ``sepc`` bit 0 reads zero (the privileged specification, "Machine Exception
Program Counter"), and ``xtvec`` BASE is 4-byte aligned. No target can be odd, so the cause is
never raised and ``medeleg`` bit 0 reads zero, as in the reference model.

Interrupts
----------

``wk_csr_irq`` passes ``irq_m_ext_i``, ``irq_s_ext_i``, ``irq_m_timer_i`` and ``irq_m_soft_i``
through a two-stage ``wk_sync`` on ``clk_irq_i``, which the power controller never gates. The
pending bits are ``mip`` = {MEIP line, MTIP line, MSIP line, SEIP = software bit OR line,
STIP and SSIP software bits}. With ``p = mip & mie``:

* M-level candidates ``p & ~mideleg``, enabled when the privilege is below M or
  ``mstatus.MIE`` is set;
* S-level candidates ``p & mideleg``, enabled when the privilege is U, or S with
  ``mstatus.SIE``;
* the M-level set, if non-empty, else the S-level set, is reduced by priority MEI, MSI, MTI,
  SEI, SSI, STI; the code and a valid bit are registered and go to the head state machine.

``csr_pmu_wake_o`` is ``|(mip & mie)`` from the synchronizer outputs and the ``mie`` and
software-pending flops, without a register, for the power controller (wake from light idle and
Q-Channel deny); the ``wfi`` condition uses the same value registered. Latency from a line to
the interrupt request: two ``clk_irq_i`` edges in the synchronizer and one register.

Counters
--------

``mcycle`` counts every ``clk_i`` cycle (not while the clock is gated in light idle, nor in
debug mode with ``dcsr.stopcount``, which stops every counter),
``minstret`` the ops retired (a trap retires nothing), each ``mhpmcounter3+n`` (n <
``HPM_N``) the cycles in which the event selected by ``mhpmevent3+n`` is set in
``evt_csr_events_i`` (``wk_events_t``: every unit drives its own bits; bits of a unit not yet
built are zero). ``mcountinhibit`` stops each counter. A CSR write to a counter takes
precedence over its increment in the same cycle; the write of a CSR op is applied in the cycle
after its commit, together with its retire count, so the writing op does not count itself
into ``minstret``. The counters are 64-bit incrementers from registers.

CSR access
----------

A CSR op issues only as the oldest op in the ROB (the integer queue's head rule), so it is the
head when it executes; every CSR op except a counter read that cannot trap is also
serializing (dispatch puts it into an empty ROB and nothing behind it). ALU0 sends ``wk_csr_req_t`` in EX1; ``wk_csr`` answers with
``wk_csr_rsp_t`` combinationally: ``rdata`` and ``illegal`` (privilege below the address's
level, a write to a read-only address, an unimplemented address, a counter disabled by
``mcounteren``/``scounteren``, ``satp`` in S with ``TVM``, the FP CSRs without the FPU or with
``FS`` Off). ALU0 completes the op with ``EXC_ILLEGAL`` when ``illegal``. A legal write is
computed at once (``CSRRW``: the operand; ``CSRRS``: old OR operand; ``CSRRC``: old AND NOT
operand, where the old value of ``mip.SEIP`` is its software bit only) and held with its
address; it is applied at commit with the CSR's WARL rules, and dropped by a flush. The held
value is computed from the state in EX1; only counters and ``mip`` line bits can change before
commit, and for them this is the value the op read. The bus-error status holds still from the
read of an op that writes ``wkbuserr`` to its write (``doc/registers.rst``, wkbuserr): errors
reported meanwhile are recorded after the write.

Each register module (``wk_csr_status``, ``wk_csr_regs``, ``wk_csr_buserr``,
``wk_csr_counters``, ``wk_csr_pmp``) decodes the addresses it holds and reads zero with no hit
for any other; ``wk_csr`` ORs the read values and the hits, and applies the access rules
above to the address. The held write reaches every module on one write port (valid at
commit, address, value); each applies the WARL rules of its own registers.

``csr_state_o`` (``wk_csr_state_t``) is registered state: privilege, the effective load/store
privilege (``MPP`` when ``MPRV``, and in debug mode only with ``dcsr.mprven``, else the
privilege), ``SUM``, ``MXR``, ``satp``, ``FS``, ``frm``, the ``wkctrl`` enables and the
debug-mode flag. ``csr_mmu_pmp_cfg_o`` and ``csr_mmu_pmp_addr_o`` carry the
PMP registers for the MMU.

Timing at 2.5 ns
----------------

Estimated paths at the slow corner (a 32-bit add is about 1.1 ns):

* Commit selection: head slot fields (64:1 mux, about 0.35 ns), complete and event compare,
  prefix AND over three slots, the head-pointer add by the count (small) into the pointer
  registers and the enables of the commit output registers: about 1.2 ns.
* Trace PC: head slot ``ftq_idx`` mux, FTQ read (16:1 mux of 59 bits) in the FTQ, PC
  concatenation into a register: about 1.0 ns plus the FTQ's share.
* Event: nine candidate pointers compared pairwise in parallel (7-bit age compares), the
  select AND of the valids, one 9:1 AND-OR mux of about 80 bits into the register.
* Trap vector (``TRAP`` state, all inputs registered): delegation bit select, ``xtvec``
  select, 64-bit add of four times the code, flush-PC mux into a register: about 1.6 ns.
* CSR read for ALU0: address decode and an AND-OR mux of about 130 sources: about 0.8 ns of the
  EX1 cycle. Measured (``make synth-unit UNIT=wk_rob``, ``synthesis.rst``): 693 ps from
  ``exu_csr_req_i.addr`` to ``csr_exu_rsp_o``. With 1,000 ps on both ports the path fails by
  193 ps (the -133 ps of the earlier exploratory run); with the budgets of its neighbours (the
  address from the issue unit's EX1 register, the response into ALU0's result register
  through one mux, 250 ps each with the wire) the response has +1,019 ps (no
  ``repair_design``; the worst is ``time_i`` at its default budget), and the whole path from the
  EX1 register to the result register is about 1.2 ns. The CSR read is therefore kept in EX1,
  answered in the same cycle; no stage was added.
* Counters: 64-bit increment from registers: about 1.3 ns.
* Allocation: per-entry write enable from the registered ``tail + k`` compare: about 0.4 ns.

``rob_flush_o``, the commit outputs, ``rob_dis_*``, ``rob_lsu_head_*`` and
``csr_state_o`` are registers. Combinational paths from inputs to outputs: ``exu_csr_req_i``
to ``csr_exu_rsp_o``, ``ftq_rob_rd_pc_i`` to nothing (it is registered), the interrupt
synchronizer outputs to ``csr_pmu_wake_o``; ``rob_ftq_rd_idx_o`` is a mux of registers.

Ports of wk_rob
---------------

=============================== ===== ==========================================================
port                            dir   meaning
=============================== ===== ==========================================================
``clk_i``, ``rst_ni``           in    clock (gated in light idle), asynchronous active-low reset
``clk_irq_i``                   in    free-running core clock of the interrupt synchronizers
``hart_id_i[63:0]``             in    ``mhartid``
``time_i[63:0]``                in    ``time`` CSR value
``irq_<line>_i`` (four)         in    ``m_ext``, ``s_ext``, ``m_timer``, ``m_soft``: asynchronous
``dm_core_haltreq_i``           in    Debug Module halt request, a level from a DM flop on the
                                      core clock (registered in ``wk_csr_debug``)
``dm_core_resethaltreq_i``      in    halt before the first instruction after reset, sampled
                                      in the first cycle after the reset
``csr_stoptime_o``              out   debug mode with ``dcsr.stoptime`` (a flop)
``dis_rob_valid_i[DECODE_W]``   in    allocate one entry per slot, contiguous from slot 0
``dis_rob_uop_i[DECODE_W]``     in    ``wk_uop_t``
``rob_dis_tail_o``              out   ``wk_rob_ptr_t``: next entry to allocate
``rob_dis_free_o``              out   free entries, ``$clog2(ENTRIES+1)`` bits
``rob_dis_empty_o``             out   the ROB holds no op
``exu_rob_complete_i[3]``       in    ``wk_complete_t``: 0 ALU0/CSR, 1 ALU1/MUL/DIV, 2 BRU
``lsu_rob_complete_i[2]``       in    ``wk_complete_t``: 0 LSU pipeline, 1 LSU late
``fpu_rob_complete_i``          in    ``wk_complete_t``: FPU
``exu_br_update_i``             in    ``wk_br_update_t``
``lsu_rob_replay_valid_i``      in    replay the op at ``lsu_rob_replay_ptr_i`` from its PC
``lsu_rob_replay_ptr_i``        in    ``wk_rob_ptr_t``
``lsu_rob_sq_empty_i``          in    no committed store is left in the SQ
``rob_lsu_dclean_req_o``        out   ``fence.i``, ``sfence.vma``, ``satp`` write: clean the
                                      D-cache, high until done
``rob_mmu_sfence_o``            out   an ``sfence.vma`` committed (registered, one cycle)
``lsu_rob_dclean_done_i``       in    the clean is finished (one-cycle pulse while requested)
``rob_lsu_commit_loads_o``      out   loads committed, ``$clog2(COMMIT_W+1)`` bits
``rob_lsu_commit_stores_o``     out   stores (SC, AMO) committed
``rob_lsu_head_o``              out   ``wk_rob_ptr_t`` of the head op
``rob_lsu_head_valid_o``        out   the head op exists and may be performed
``rob_ren_commit_o[COMMIT_W]``  out   ``wk_commit_t``, slot 0 oldest
``rob_ftq_commit_o``            out   ``wk_ftq_commit_t``
``rob_ftq_rd_idx_o``            out   FTQ read port: block of the head op (slot 0)
``ftq_rob_rd_pc_i``             in    start PC of that block, same cycle
``rob_flush_o``                 out   ``wk_flush_t``
``exu_csr_req_i``               in    ``wk_csr_req_t`` from ALU0 (EX1)
``csr_exu_rsp_o``               out   ``wk_csr_rsp_t``, same cycle
``csr_state_o``                 out   ``wk_csr_state_t``
``csr_mmu_pmp_cfg_o``           out   ``[PMP_ENTRIES][7:0]`` ``pmpcfg`` bytes
``csr_mmu_pmp_addr_o``          out   ``[PMP_ENTRIES][53:0]`` ``pmpaddr``
``evt_csr_events_i``            in    ``wk_events_t`` performance events of this cycle
``biu_csr_buserr_valid_i``      in    write-back error: ``_resp_i[1:0]``, ``_id_i[3:0]``,
                                      ``_addr_i`` (``wk_paddr_t``, line address)
``bus_error_irq_o``             out   ``wkbuserr.PENDING`` or an error waiting for a write of
                                      ``wkbuserr`` (register)
``rob_pmu_wfi_idle_o``          out   a ``wfi`` waits at the head
``csr_pmu_wake_o``              out   an interrupt is pending and enabled in ``mie``
``csr_pmu_irq_en_o``            out   ``mie`` of {MEI, SEI, MTI, MSI}, for ``QACTIVE``
=============================== ===== ==========================================================

``csr_state_o.debug_mode`` is the registered debug-mode flag (``doc/debug.rst``); the power
controller takes it from there.

Retire trace
------------

The unit has no retire-trace port or register, and no port carries a value for the trace only.
The testbench's ``wk_retire_shadow`` (``dv/monitor``, ``doc/testbench.rst``), bound into
``wk_core``, rebuilds one record per retired op or taken trap from the unit's signals:
allocations (``alloc_valid``, ``alloc_ptr``, the uop's ``insn`` and ``mem_size``), the
completion ports and the entries' ``cpl_take``, the head slots, the commit vector and the
head-register load of ``wk_rob_commit``, the privilege and the trap request ``rob_csr_trap``;
the destination values and memory accesses come from where they are made (the execution
units' and the FPU's result registers, the load-store unit's pipeline, late path, atomic
sequencer and store queue), the PCs from the FTQ's start-PC array by each slot's ``ftq_idx``.
The records have the timing and content of a registered trace: those of the ops committed in
cycle *c* are valid in *c+1*, contiguous from slot 0; a trap record (the cycle after ``TRAP``)
has the PC of the excepting op (or, for an interrupt, of the head op that did not retire), its
encoding, the privilege before the trap, ``cause`` and ``tval`` as written to ``xcause`` and
``xtval``; a replay has no record.

Assertions
----------

Bound checkers in ``dv/assertions/rob`` (``wk_rob_bind.sv``):

* ``wk_rob_entries_sva``: the count equals the distance from head to tail and stays within 0 to
  ``ENTRIES``; ``rob_dis_free_o`` and ``rob_dis_empty_o`` agree with it; the registered
  ``head + k`` and ``tail + k`` copies equal the pointer plus k; allocations are contiguous,
  within the free count, with ``uop.rob_ptr`` equal to ``tail + k``, none in a flush or
  mispredict cycle; a CSR op is allocated alone into an empty ROB; completions, replays and
  mispredicts name live entries; the oldest-event register names a live entry; an op completes
  once; the head moves only by commits and the tail only by allocations, a mispredict or a
  flush.
* ``wk_rob_commit_sva``: commit slots contiguous; each committed op was valid, complete, not
  flagged and of kind ``NONE`` (or the head op of a head action that committed alone);
  committed pointers consecutive from the previous head (in-order commit); a flush lasts one
  cycle, never in two consecutive cycles, never with a commit output; the flush kinds match the
  head action; a trap request with no commit in its cycle; ``rob_lsu_head_valid_o`` low outside
  ``RUN``; ``rob_lsu_dclean_req_o`` held until done; no interrupt and no debug entry before an
  ``FU_LSU`` head op that the LSU has been given (the checker keeps its own record: the head
  valid with an ``FU_LSU`` op at the head since slot 0 last committed, kept through a replay's
  flush), and a head withheld from the LSU in ``RUN`` only in the cycle of an interrupt or
  debug entry. (The checks of the retire records, slots contiguous and a trap record alone,
  are in the shadow that builds them.)
* ``wk_csr_sva``: privilege never 2; a trap and a CSR write or ``xret`` never in the same
  cycle; ``mepc``/``sepc`` bit 0 zero; ``bus_error_irq_o`` equals the pending bit.
* ``wk_rob_dbg_sva`` (debug mode): in debug mode no interrupt is taken, no trap request is
  made (so no exception writes ``xepc``, ``xcause``, ``xtval`` or the privilege), the
  privilege is M, an exception flushes to 0x808 and an ``ebreak`` to 0x800, and ``mcycle``
  and ``minstret`` stand still while ``dcsr.stopcount`` is set; an entry happens only outside
  debug mode, with no trap request and no commit in its decision cycle, and its flush goes to
  0x800; the debug-mode flag rises only after an entry and falls only after a ``dret``; a
  ``dret`` retires only in debug mode; while a step is armed at most one op commits per cycle
  and no interrupt is taken; while an entry is due before the head the LSU is not given the
  head; ``stoptime`` is the registered debug mode with ``dcsr.stoptime``. In the tests that
  exist today debug mode is never entered (the Debug Module is not connected), so these
  checks hold trivially there; they are exercised by the top-level debug tests.

Unit test (csr)
---------------

``dv/unit/csr`` (``make test-csr``, configuration from ``CFG``) runs ``wk_rob`` with its bound
checkers, from random initial state, on a fixed seed, for one million cycles with a reset in the
middle. The environment plays the units around the ROB:

* a random program, created at each PC on first fetch and replaced now and then (ALU, loads and
  stores, branches, CSR ops on every implemented and some unimplemented addresses, ``ecall``,
  ``ebreak``, decode illegal instructions and fetch faults, ``mret``, ``sret``, ``wfi``,
  ``fence``, ``fence.i``, ``sfence.vma``); control flow follows random trap vectors and return
  addresses;
* a front end with an FTQ model (start PCs, block ends, 16 blocks), branch prediction with
  random mispredicts, dispatch by the dispatch rules (free entries, a CSR op alone into an empty
  ROB);
* execution with random latencies on every port, LSU faults with their ``tval``, LSU replays
  (also of an op in the cycle it would commit), the CSR request at the head two or more cycles
  after dispatch, a store queue that drains, the D-cache clean handshake, random interrupt lines
  held for at least 64 cycles, random performance events, and write-back errors reported at
  random times by a model bus interface.

Every retire record is compared with ``wk_csr_ref_model``, an instruction-level model of the
privilege modes, CSR file and traps written from the privileged specification and
``registers.rst``: program order and PC, encoding, privilege, CSR read values (except cycle,
time, counting event counters and the interrupt line bits of ``mip``), legality of every CSR
access and head op, cause and ``tval``, delegation, vectors, ``mret``/``sret`` state,
``minstret``, and every flush PC. An interrupt is checked to be pending and enabled, with no
higher-priority one stably pending. It also checks that a ``fence`` and a ``fence.i`` commit only
with no committed store in the SQ, a ``fence.i`` only after the clean, and a ``wfi`` only with an
interrupt pending in ``mip & mie``. A model of the bus-error status (first error since the last
clear, overflow, clear by a committed write, errors between a write's read and its write
recorded after the write) gives the value every read of ``wkbuserr`` and
``wkbuserraddr`` must return and the level of ``bus_error_irq_o`` in every cycle. The run fails
unless every illegal-instruction rule, a vectored interrupt, a trap to S, a replay at a complete
head op, a ``fence.i``, a mispredict, a write of the bus-error status and an error between such
a write's read and its write were seen.

Top-level tests
---------------

Programs in ``dv/tests/cases`` run on ``wk_core`` with the top-level testbench
(``make test-top_<edge|sensor>_<program>``); the scoreboard compares every retired
instruction and every trap with the reference model in lockstep, the handlers check cause,
``xepc`` and ``xtval`` themselves (``doc/testbench.rst``), and the deterministic ones are also
compared with standalone Spike's commit log by the cross-check.

=================== ==========================================================================
program             causes and features
=================== ==========================================================================
``trap_sync``       load and store address misaligned (every size), illegal instruction,
                    ``ecall`` from M, S and U, ``ebreak``, load and store access faults (SLVERR,
                    DECERR, device DECERR), instruction access fault, ``mret`` in U
``trap_fetch``      the rules that make instruction address misaligned impossible (``jalr``
                    bit 0, ``xepc`` bit 0, ``xtvec`` MODE 2 and 3, ``medeleg`` bit 0);
                    instruction access faults by ``jalr``, by ``mret`` and ``sret`` to a
                    faulting ``xepc`` and by falling through into the SLVERR window, in M, S
                    and U, not delegated and delegated
``trap_edge``       a 32-bit instruction whose upper half faults (``xtval`` the upper half),
                    loads, stores and a fetch past the 56-bit physical address space
``trap_illegal``    reserved and unimplemented encodings (32-bit, RVC, F and D with FS Off),
                    the privilege rules of ``mret``, ``sret`` (TSR), ``wfi`` (TW),
                    ``sfence.vma`` in U, ``ebreak`` and ``c.ebreak`` in M, S and U, delegated
                    illegal instruction and breakpoint
``trap_tvm``        ``satp`` WARL (Bare, Sv39, reserved MODE), the page-fault bits of
                    ``medeleg``, TVM for ``sfence.vma`` and ``satp`` in S, SUM and MXR
``trap_mem``        LR and SC misaligned, AMO, LR and SC access faults, a misaligned AMO to an
                    error window; misaligned and access-fault loads, stores and AMOs from M, S
                    and U, not delegated and delegated
``trap_deleg``      ``medeleg`` and ``mideleg`` in M, S and U, ``sstatus.SPP``, a delegated
                    software interrupt
``trap_xret``       ``mret`` to M, S, U and ``sret`` from S and M: privilege, ``xIE``, ``xPIE``,
                    ``xPP``, MPRV kept or cleared; loads and stores with MPRV; traps to S and
                    their ``sstatus`` updates
``csr_access``      the CSR instructions and their read-modify-write forms, identification
                    registers, read-only and unimplemented addresses, counters from U
``csr_rules``       WARL write masks, ``sie``/``sip`` through ``mideleg``, PMP registers,
                    read-only registers (legal reads, illegal writes), unimplemented addresses,
                    every M-mode register from S and S-mode register from U, counter enables
                    from S and U
``csr_counters``    exact ``minstret`` and ``instret`` counts (M and U), a write replacing the
                    increment, ``mcountinhibit`` on CY, IR and HPM3, ``mcycle`` writes; run by
                    hand only, not in the program lists: the scoreboard's reference core
                    perturbs counter reads, so its exact checks cannot pass there
``irq_tbdev``       each interrupt line, masking by ``mie`` and ``mstatus.MIE``, two lines at
                    once, a delegated supervisor external interrupt
``irq_prio``        all six interrupts pending at once: priority MEI, MSI, MTI, SEI, SSI, STI in
                    M; delegation (none taken in M, M-level first in S and U, S-level waiting
                    for ``sstatus.SIE`` in S, taken in U with both enables clear); vectored
                    ``mtvec`` and ``stvec``; SEIP from the line and from the software bit
``irq_wfi``         ``wfi`` in M woken with and without a trap
``irq_wfi_tw``      ``wfi`` in S (woken by an M-level interrupt, by a delegated one without a
                    trap), in S with TW (illegal), in M with TW (legal)
``irq_storm``       40 timer interrupts at pseudo-random times during a loop of loads, stores,
                    multiplies, divides, CSR operations, AMOs, fences and ``ecall``
``irq_store_loop``  an interrupt raised in a loop of two stores taken within 400 cycles of the
                    line's rise (core only)
``irq_dev_loop``    the same in a loop of device byte stores, each performed exactly once (the
                    testbench device's WCOUNT; core only)
``fence_order``     every ``fence`` predecessor/successor form used, ``fence.tso``, ``pause``,
                    between memory and device accesses; ``fence.i`` after rewriting the next
                    instruction and a called function, in M, S and U
``fencei_smc``      self-modifying code with predicted blocks
=================== ==========================================================================

Verification status
-------------------

Run on both configurations: Verilator ``-Wall`` and slang (project flags) on ``wk_rob`` with its
checkers, the Verible format check, the Yosys elaboration check of ``lint/elab.tcl`` with
``wk_rob`` as top (no latch, loop, undriven or multiply driven net), and the unit test above
(also on three more seeds). Nineteen faults planted by hand in scratch copies of the RTL were
run against the unit test: eighteen were caught, by the model or a bound checker; the one that
survived (the next PC of a refetching 16-bit op) was equivalent, because no refetching op has a
16-bit form, and its code was removed.

The top-level programs of the table above were run on both configurations, each on a fixed seed:
all but ``trap_tvm`` pass on both. The programs added with this table, except ``trap_tvm``, also
passed, run by hand, on two more seeds under the ``stress`` and ``slow`` AXI profiles; the
deterministic programs match standalone Spike in the cross-check; and every program in the lists
passes through the scoreboard's reference core except ``trap_tvm``. ``trap_tvm`` fails because
the co-simulation's reference hart is built without an MMU: it keeps ``satp`` at zero, makes
TVM, SUM and MXR read-only and ``sfence.vma`` illegal, and has no page-fault bits in
``medeleg``. With the hart given the architecture's Sv39 MMU (39 virtual address bits) the
program passes through the reference core and on both configurations. Five faults planted by
hand in scratch copies of the RTL (interrupt priority MSI below MTI, ``wfi`` legal in S with TW,
MPRV cleared by every ``mret``, the vectored offset halved, delegation also from M) were each
caught by at least one of these programs on the sensor-gateway configuration. Synthesis and
timing of ``wk_rob`` alone were run (the CSR read above; 55,656 cells); the other path estimates
above are not measured.

Debug mode (``doc/debug.rst``) was added after the runs above. Run with it on both
configurations: Verilator ``-Wall`` and slang on ``wk_core``, the Verible format check, the
Yosys elaboration check, ``make test-csr`` (edge-application and sensor-gateway, the halt
requests tied to 0, so debug mode is never entered there), and these top-level programs, each
passing on its fixed seed: on edge-application ``csr_access``, ``csr_rules``, ``trap_sync``,
``trap_fetch``, ``trap_illegal``, ``trap_mem``, ``trap_xret``, ``trap_deleg``, ``irq_wfi``,
``irq_wfi_tw``, ``irq_prio``, ``irq_storm``, ``pm_qch_deny``, ``pm_qch_accept``,
``pm_wfi_wake`` and ``rand_csr_1``; on sensor-gateway ``csr_access``, ``csr_rules``,
``trap_sync``, ``trap_illegal``, ``trap_mem``, ``trap_xret``, ``irq_wfi``, ``irq_prio``,
``pm_qch_deny``, ``pm_wfi_wake`` and ``rand_csr_1``, and, on the RTL before the last two
debug-mode rules (``mret``/``sret`` illegal in debug mode, a halt request held through reset,
which change nothing outside debug mode), also ``csr_custom``, ``trap_fetch``, ``trap_edge``,
``trap_deleg``, ``irq_wfi_tw``, ``irq_tbdev``, ``irq_storm``, ``pm_qch_accept`` and
``qch_traffic``. Debug mode itself was run only on a scratch copy of the unit
test, by hand and not kept in the suite (its reference model knows no debug mode, so its
comparisons were switched off after the first entry): ``dm_core_resethaltreq_i`` tied high,
halt requests for 40 cycles every 3,000, one in three decode-illegal ops raising
``EXC_DBG_TRIGGER`` instead, ``dcsr.step``, ``ebreakm``/``s``/``u``, ``stopcount`` and
``stoptime`` set at random in debug mode, and ``mret`` turned into ``dret`` there. In its
first 175,000 cycles on sensor-gateway it entered debug mode 2 times by resethaltreq (after
each reset), 52 by haltreq, 177 by trigger, 52 by ebreak and 203 by step, took 1,969
exceptions and 93 ``ebreak`` in debug mode and 486 ``dret``, with every bound checker of the
unit (``wk_rob_dbg_sva`` included) and the retire shadow's checks passing. An earlier run of
it showed that ``mret``/``sret`` in debug mode changed the privilege, which led to the rule
that they are illegal there.

The rule that takes interrupts and halt requests before an ``FU_LSU`` head op not yet given to
the LSU (`Head state machine`_) was run on both configurations: Verilator ``-Wall`` and slang
on ``wk_core``, the Verible format check, the Yosys elaboration check, ``make test-csr``, and
these top-level programs, each passing on its fixed seed: ``irq_store_loop``,
``irq_dev_loop`` and ``dbg_halt_loop`` (which failed on edge-application before the
rule, with latencies of 9,583, 11,775 and 41,037 cycles), ``irq_tbdev``, ``irq_wfi``,
``irq_prio``, ``irq_wfi_tw``, ``irq_storm``, every ``trap_*`` program of the table above,
``dev_access``, ``isa_amo``, ``priv_amo_sys``, ``lsu_store_err``, ``mmu_ad``,
``mmu_dirty_irq``, ``dbg_step``, ``dbg_examine``, ``dbg_ebreak``, ``dbg_bkpt``,
``pm_wfi_wake``, ``rand_csr_1``, ``rand_mix_1`` and ``rand_lsq_1``, and ``dbg_wfi`` on
sensor-gateway; ``perf_fletcher`` and ``perf_stream`` on edge-application kept their figures
(IPC 2.792; 99.2 % of the AXI read bandwidth with 3.848 misses in flight).
