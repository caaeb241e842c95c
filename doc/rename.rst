Rename and dispatch
===================

Rename (stage R1) gives every micro-op of a decode group its physical registers and checkpoint
fields; dispatch (stage S1) allocates its ROB, issue-queue and LQ/SQ entries in program order.
Both run on ``clk_i`` with the synchronized active-low reset ``rst_ni``. Sizes are parameters of
each module that default from ``wk_cfg_pkg`` and are checked at elaboration.

.. contents::
   :local:

Pipeline and timing
-------------------

======= ================================================================================
stage   work in the cycle (2.5 ns)
======= ================================================================================
D1      decoder output register (decode section): the group ``dec_ren_uop_i``
R1      map-table reads, intra-group dependency compares, free-list pop, checkpoint tag
        allocation, stall decision; at the end of the cycle: speculative map write,
        checkpoint copy, free-list head advance, and the R1 output register
S1      dispatch on the R1 output register: shift to the first undispatched op, resource
        fit, serialize rule, ROB/LQ/SQ pointer assignment; at the end of the cycle the ROB,
        issue queues and LSU write their entries
======= ================================================================================

A group renamed in cycle *t* is dispatched from *t+1*; an op renamed in *t* is visible in the
issue queue in *t+2*. Rename and dispatch each take DECODE_W ops per cycle (3 in
edge-application, 2 in sensor-gateway), so the steady-state throughput is DECODE_W per cycle
while no structure is full.

The map write and checkpoint copy happen at the end of R1, so the next group reads a map
that already holds the previous group's destinations: no bypass from the output register is
needed. Paths, from the budget of about 1.1 ns for a 32-bit add at the slow corner and from a
generic-gate mapping of both modules in edge-application with Yosys (longest path 27 two-input
gate levels, no wire or fanout delay):

* **Critical path: the stall chain** (27 gate levels). Dispatch offset register, the shift of
  the undispatched ops, issue-queue and LQ/SQ need counts and the compares with the free
  counts, the in-order AND of the slots, ``dis_ren_ready``, the R1 output-register free term,
  ``ren_dec_ready_o``, and the enables of the R1 state (free-list heads, maps, checkpoints,
  held bits), with the fanout tree of about 4,000 enables on top. If synthesis shows it
  failing, the cure is a second group register between R1 and S1 (a skid buffer), so that
  rename's ready no longer waits for dispatch's decision; it costs no cycle of latency.
* Rename datapath (about 1.3 ns estimated): free-list head pointer, plus slot offset (6-bit
  add), 64:1 read mux of the free FIFO, selection by the count of older allocating slots, the
  intra-group bypass mux of a younger slot's source, the per-entry write select of the map
  after that slot, the 3:1 checkpoint data select, checkpoint flop.
* Map read: decoder register, 32:1 mux of 7-bit entries, source select, bypass mux, output
  register (about 0.7 ns).
* Recovery: ``wk_br_update_t`` tag decode, 8:1 checkpoint mux, map flop (about 0.5 ns);
  ``wk_flush_t`` with the commit of the same cycle: committed-map write select, restore mux
  (about 0.6 ns). Both assume ``wk_br_update_t``, ``wk_flush_t`` and ``wk_commit_t`` come from
  registers of their units.

Size in edge-application (both modules, Yosys generic mapping): about 5,500 flops (of which
about 3,400 checkpoint storage without reset) and 35,000 gates.

Combinational paths from inputs to outputs: ``exu_br_update_i``/``rob_flush_i`` (kill) to
``ren_dec_ready_o`` and the ``dis_*_valid_o``; ``dis_ren_ready_i`` to ``ren_dec_ready_o`` (one
AND; the group's valids and payload do not reach ``ren_dec_ready_o``); the
free counts to ``dis_ren_ready_o`` and the ``dis_*_valid_o``.

wk_rename
---------

Ports
~~~~~

================================ ===== ===================================================
Port                             Dir   Meaning
================================ ===== ===================================================
``clk_i``, ``rst_ni``            in    clock, asynchronous active-low reset
``dec_ren_valid_i[DECODE_W]``    in    decode group slots valid, from slot 0 without gaps
``dec_ren_uop_i[DECODE_W]``      in    ``wk_uop_t`` per slot (decoder fields filled)
``ren_dec_ready_o``              out   the whole group is renamed at this edge
``ren_dis_valid_o[DECODE_W]``    out   R1 output register: slots valid
``ren_dis_uop_o[DECODE_W]``      out   renamed ``wk_uop_t`` per slot
``dis_ren_ready_i``              in    dispatch has taken the whole group at this edge
``exu_br_update_i``              in    ``wk_br_update_t`` branch resolution
``rob_flush_i``                  in    ``wk_flush_t``
``rob_ren_commit_i[COMMIT_W]``   in    ``wk_commit_t`` per committing op, slot 0 oldest
================================ ===== ===================================================

The arrays are packed (``logic [DECODE_W-1:0]``, ``wk_uop_t [DECODE_W-1:0]``), slot 0 the
oldest.

Handshakes
~~~~~~~~~~

* Decode to rename is all or nothing: the group moves at an edge where
  ``dec_ren_valid_i[0]`` and ``ren_dec_ready_o`` are high. ``ren_dec_ready_o`` is high when

  - the output register is empty or dispatch takes its group in this cycle
    (``!ren_dis_valid_o[0] || dis_ren_ready_i``),
  - the integer free list holds at least DECODE_W registers, the FP free list likewise,
  - at least DECODE_W checkpoints are free,
  - and there is no flush or mispredict in this cycle.

  It does not depend on the group at all (neither ``dec_ren_valid_i`` nor the payload): the
  free-list and checkpoint terms are computed from registers only (the free-list head and
  committed-head pointers, the checkpoint held bits), and DECODE_W of each covers any group.
  This keeps the group's request count and its compare with the free counts out of the
  ready, which was an input-to-output path of rename too long for the 40% port budgets of a
  unit-by-unit layout. The cost is a stall in a cycle where fewer than DECODE_W registers of
  a file or checkpoints are free although the group needs fewer; such a cycle is rare for the
  registers (the free lists are 64 and 32 entries in edge-application, 32 and 16 in
  sensor-gateway) and happens for the checkpoints when more than BR_CHECKPOINTS-DECODE_W
  branches are in flight (more than 5 of 8 in edge-application, more than 2 of 4 in
  sensor-gateway). In a flush or mispredict cycle nothing moves and the decoder drops its
  group.
* Rename to dispatch: ``ren_dis_valid_o`` and ``ren_dis_uop_o`` come from the R1 output
  register and hold until ``dis_ren_ready_i``; a flush or mispredict clears the register. The
  only change while a group waits is that a resolution clears its bit from every ``br_mask``.

Renaming rules
~~~~~~~~~~~~~~

Rename copies every decoder field and sets these:

* ``rd_we`` is cleared for an integer destination x0 (the decoder already does so); rename
  never allocates for it.
* ``pdst``: a new physical register from the free list of the destination's file when
  ``rd_we``; zero otherwise.
* ``prs1``, ``prs2``, ``prs3``: the mapping of ``lrs1..3`` in the file given by
  ``rs1_fp..rs3_fp``, whether or not the source is used. A source that matches the
  destination of an older slot of the same group (same file, ``rd_we``) takes the youngest such
  slot's ``pdst``; otherwise it takes the speculative map entry. Integer x0 always gives
  physical register 0, which is the constant zero and is never allocated or freed.
* ``old_pdst``: the previous mapping of ``ldst`` (the youngest older slot's ``pdst`` for the same
  destination, else the map entry) when ``rd_we``; zero otherwise. It is freed when the op
  commits.
* ``br_tag``: the checkpoint taken when ``br_alloc``; zero otherwise.
* ``br_mask``: one bit per checkpoint held by an older unresolved branch: the checkpoints held
  at the start of the cycle, less the one resolved in this cycle, plus those taken by older
  slots of the same group. An op's own checkpoint is not in its mask.

State
~~~~~

============================== =============================================================
State                          Contents
============================== =============================================================
speculative maps               integer x1..x31 and FP f0..f31 to physical register, flops;
                               integer x0 is the constant 0. Reset: xi to physical i
committed maps                 the same at commit, flops, same reset
free lists                     one circular FIFO per file of INT_PREGS-32 (FP_PREGS-32)
                               register numbers with a head (allocate), a tail (free) and a
                               committed head, each with a wrap bit. Reset: the FIFO holds
                               32 .. N-1, head 0, tail full, committed head 0
checkpoints                    BR_CHECKPOINTS rows of both speculative maps and both free-list
                               heads (no reset: written when taken); a held bit per
                               checkpoint and the mask of the checkpoints older than it
R1 output register             DECODE_W valid bits (reset) and ``wk_uop_t`` (enabled on load)
============================== =============================================================

Free lists
~~~~~~~~~~

Each file has a circular FIFO of free register numbers, so allocating up to DECODE_W per cycle
needs no search: slot *k* takes the entry at head plus the number of older slots of the group
that allocate in that file (the FIFO is read at head, head+1, head+2). Commit frees each
committing op's ``old_pdst`` at the tail, packed in commit order, up to COMMIT_W per cycle.
Pointers wrap by comparison with the size, so no size needs to be a power of two; the free
count is the ring distance from head to tail.

The FIFO never overflows and recovery never finds an overwritten entry: the entries from the
committed head (or from any held checkpoint's head) to the tail are the free registers plus the
registers allocated by uncommitted ops after that point, all distinct and none in the committed
map, so there are at most N-32 of them.

The committed head advances by the number of committing ops with ``rd_we`` in that file.
Rename allocates in program order and commit retires in program order, so the registers of the
uncommitted ops are exactly the entries from the committed head to the head.

Checkpoints
~~~~~~~~~~~

* **Taking.** An op with ``br_alloc`` (conditional branch, ``jalr``) takes a free checkpoint,
  chosen by ``wk_find_first_n`` over the free bits (the *j*-th checkpointed op of the group
  gets the *j*-th lowest free one). The checkpoint holds the speculative maps and free-list
  heads as they are after that op, including its own destination (a ``jalr`` link register),
  and its older-mask is the op's ``br_mask``. Several checkpointed ops in one group are
  allowed; the group is taken only while at least DECODE_W checkpoints are free (see
  `Handshakes`_), otherwise it stalls.
* **Correct resolution** (``exu_br_update_i.valid`` without ``mispredict``): checkpoint
  ``br_tag`` is free again from the next cycle, and its bit is cleared in every older-mask and
  in the ``br_mask`` of the ops in R1 and in the output register in the same cycle.
* **Mispredict** (``valid`` and ``mispredict``): the speculative maps and both free-list heads
  are restored from checkpoint ``br_tag`` at this edge; that checkpoint and every held
  checkpoint whose older-mask has the bit are freed; the output register is cleared and the
  group in R1 is not renamed. Renaming resumes in the next cycle.
* **Flush** (``rob_flush_i.valid``, wins over a mispredict in the same cycle): the speculative
  maps take the committed maps and the heads take the committed heads, both including the
  commits of this cycle; every checkpoint is freed; the output register is cleared. The free
  list is then every register not in the committed map, with no walk over time.
* ``br_alloc``/``br_tag`` of ``wk_commit_t`` are not used. A checkpointed op always resolves in
  the branch unit before it commits, which has released its checkpoint; one that never
  executes (a decode exception) traps at the ROB head, and the flush frees every checkpoint.
  Releasing again at commit could free a checkpoint already taken by a younger branch.

Commit
~~~~~~

Each valid ``rob_ren_commit_i`` slot with ``rd_we`` writes ``pdst`` into the committed map of
its file at ``ldst`` (the youngest slot wins), frees ``old_pdst`` and advances the committed
head. The ROB sends only ops that retire (a trapping op is not committed) and sends each
op's ``rd_we``, ``rd_fp``, ``ldst``, ``pdst`` and ``old_pdst`` as rename produced them.

wk_dispatch
-----------

Ports
~~~~~

================================ ===== ===================================================
Port                             Dir   Meaning
================================ ===== ===================================================
``clk_i``, ``rst_ni``            in    clock, asynchronous active-low reset
``ren_dis_valid_i[DECODE_W]``    in    renamed group (the R1 output register)
``ren_dis_uop_i[DECODE_W]``      in    renamed ``wk_uop_t`` per slot
``dis_ren_ready_o``              out   the rest of the group is dispatched at this edge
``rob_dis_tail_i``               in    ``wk_rob_ptr_t``: next ROB entry to allocate
``rob_dis_free_i``               in    free ROB entries, ``$clog2(ROB_ENTRIES+1)`` bits
``rob_dis_empty_i``              in    the ROB holds no op
``dis_rob_valid_o[DECODE_W]``    out   allocate one ROB entry per slot, from slot 0
``dis_rob_uop_o[DECODE_W]``      out   ``wk_uop_t`` with ``rob_ptr``, ``lq_ptr``, ``sq_ptr``
``isu_dis_free_int_i``           in    free integer-queue entries, ``$clog2(IQ_INT_ENTRIES+1)``
``isu_dis_free_mem_i``           in    free memory-queue entries, ``$clog2(IQ_MEM_ENTRIES+1)``
``isu_dis_free_fp_i``            in    free FP-queue entries, ``$clog2(IQ_FP_ENTRIES+1)``
``dis_isu_valid_o[DECODE_W]``    out   slot enters the issue queue named by its ``iq``
``dis_isu_uop_o[DECODE_W]``      out   the same ``wk_uop_t`` as ``dis_rob_uop_o``
``lsu_dis_lq_tail_i``            in    ``wk_lq_ptr_t``: next LQ entry
``lsu_dis_sq_tail_i``            in    ``wk_sq_ptr_t``: next SQ entry
``lsu_dis_lq_free_i``            in    free LQ entries, ``$clog2(LQ_ENTRIES+1)`` bits
``lsu_dis_sq_free_i``            in    free SQ entries, ``$clog2(SQ_ENTRIES+1)`` bits
``dis_lsu_valid_o[DECODE_W]``    out   slot takes an LQ or SQ entry
``dis_lsu_uop_o[DECODE_W]``      out   the same ``wk_uop_t`` as ``dis_rob_uop_o``
``exu_br_update_i``              in    ``wk_br_update_t`` (mask update, kill)
``rob_flush_i``                  in    ``wk_flush_t`` (kill)
================================ ===== ===================================================

``dis_rob_valid_o`` is contiguous from slot 0. ``dis_isu_valid_o`` and ``dis_lsu_valid_o`` are
subsets of it at the same slot, so they can have gaps: a receiver takes each valid slot's uop
from the same slot of its uop port. The three uop ports carry the same value.

The counts, tails and ``rob_dis_empty_i`` must be registered and must already account for
every dispatch of earlier cycles (the allocation at an edge is seen in the next cycle); counts
may be low (conservative), never high. Dispatch keeps no copy of any tail.

Dispatch rules
~~~~~~~~~~~~~~

* **Partial groups.** Dispatch works on the R1 output register and an offset of the ops of
  that group already dispatched. Each cycle it takes the undispatched ops in order, from the
  first, for as long as each fits; the first that does not fit, and every op after it, waits.
  When the last op of the group goes, ``dis_ren_ready_o`` lets rename load the next group in the
  same cycle, so full groups flow at DECODE_W per cycle. The outgoing slots are shifted so
  that the first undispatched op is in slot 0.
* **Fit.** The ops dispatched in a cycle need no more than ``rob_dis_free_i`` ROB entries, no
  more than each issue queue's free count (by ``iq``; ``IQ_NONE`` ops take none), and no more
  LQ and SQ entries than free.
* **LQ and SQ.** ``OP_LOAD``, ``OP_LOADU`` and ``OP_LR`` take an LQ entry; ``OP_STORE``,
  ``OP_SC`` and the AMOs take an SQ entry. Every op gets ``lq_ptr`` = LQ tail plus the number of
  LQ-taking ops in older dispatched slots of the cycle (a load's own entry, the next allocation
  for any other op), and ``sq_ptr`` likewise. ``rob_ptr`` is the ROB tail plus the slot.
  Pointers wrap by comparison with the ring size.
* **Serialize.** An op with ``serialize`` dispatches only in slot 0, alone, and only when
  ``rob_dis_empty_i`` is high; the ops before it in its group go first. After it dispatches,
  nothing dispatches until ``rob_dis_empty_i`` is high again (a flush also ends the wait).
* **Branch mask.** Every outgoing ``br_mask`` has the bit of a resolution in the same cycle
  cleared.
* **Kill.** In a flush or mispredict cycle no ``dis_*_valid_o`` is high and the offset is reset:
  every op in rename and dispatch is younger than any op that resolves or flushes.

Assertions
----------

Bound checkers in ``dv/assertions/dec``, bound by ``wk_dec_bind.sv``:

* ``wk_rename_sva``: decode and output valids contiguous; ``ren_dec_ready_o`` low on a kill
  and while the output register is held; an offered decode group stable until taken unless
  killed; the output register loaded with the group's valids, cleared after a kill, and held
  unchanged except for resolved mask bits; shadow free vectors of both files (cleared on
  allocation, set on commit, restored on a mispredict from shadow per-checkpoint vectors of the
  registers allocated after the checkpoint, and on a flush from a shadow in-flight vector): no
  register allocated that is not free, none freed that is free, integer register 0 never
  allocated or freed, a committed register was in flight, and each shadow's population equals
  the free list's count in every cycle; a shadow of the held checkpoints (with the order they
  were taken, for "younger"): every tag taken was free, no two slots take one tag, the held set
  equals the design's, a resolution names a held checkpoint, none held after a flush, every
  output ``br_mask`` a subset of the held set, a branch's own tag held and not in its mask; an
  integer destination with ``rd_we`` is never x0 and never register 0.
* ``wk_freelist_sva``: count within 0 to N-32; in-flight plus free equals N-32; no allocation
  beyond the count; no commit of more registers than are in flight; a restored head lies
  between the committed head and the head; full after a flush; the registers given to the
  slots of one group are distinct.
* ``wk_dispatch_sva``: input and ROB valids contiguous; ISU valid exactly the ROB valid of an
  op with an issue queue; LSU valids a subset of the ROB valids, as many as the LQ- and
  SQ-taking ops; counts within every free count; nothing dispatched on a kill; slot 0's
  ``rob_ptr`` at the ROB tail; a serialize op alone in slot 0 into an empty ROB, and nothing
  after it until the ROB is empty; every op of a group dispatched exactly once before dispatch
  asks for the next group.

Unit test (rename)
------------------

``dv/unit/rename`` drives ``wk_rename`` and ``wk_dispatch`` together in both configurations,
from random initial state, with assertions on, against its own models written from this
section: a rename reference model (speculative and committed maps, free sets, checkpoint
snapshots of the map, the live ops in order), a dispatch rule model, and a back end with a
model ROB that commits in order, issue-queue and LQ/SQ occupancy, a branch unit that resolves
issued branches in any order with random mispredicts, and random flushes. It checks:

* every renamed op field by field against the model (every source maps to the physical register
  of its latest older writer, ``old_pdst`` the previous mapping, the mask of older unresolved
  checkpoints, untouched decoder fields);
* every allocated register was free and every checkpoint taken was free;
* the free counts and held checkpoints of the design equal the model's every cycle;
* ``ren_dec_ready_o`` exactly: a stall only when fewer than DECODE_W registers of a file or
  checkpoints are free (see `Handshakes`_) or the output register is held, and stalls for
  registers and for checkpoints are each seen;
* every dispatch against the dispatch rule model: how many ops go, the ROB, LQ and SQ
  pointers, the routing, the serialize rule;
* after the run, with every op drained and a final flush: both free lists hold exactly
  INT_PREGS-32 and FP_PREGS-32 registers, as a set equal to the registers outside the
  committed map, and every checkpoint is free;
* a reset under traffic, and the dispatch throughput of DECODE_W per cycle in a phase without
  stalls.

Registered tests: ``rename_edge`` and ``rename_sensor`` (``dv/unit/rename/test.mk``), one per
configuration whatever ``CFG`` is, on fixed seeds, each about 68,000 cycles.

Verification status
-------------------

Run:

* ``rename_edge`` and ``rename_sensor`` pass. Edge-application: 75,000 ops renamed, 71,000
  dispatched, 5,500 stalls for integer registers, 3,400 for FP registers, 4,200 for
  checkpoints, 1,600 mispredicts, 300 flushes, 2,400 partial dispatches, 1,000 serialize ops;
  sensor-gateway likewise at its sizes. Measured dispatch throughput without stalls: exactly
  DECODE_W per cycle in both (3.000 and 2.000 ops per cycle over 1,900 cycles).
* The same bench on 24 further seeds per configuration: all pass.
* Each test fails on every one of 18 one-line faults planted in copies of the RTL (intra-group
  compare, free-list restore, flush head, commit push position, release of younger
  checkpoints, masks in R1, in the output register and at dispatch, older-mask clearing,
  checkpoint contents, x0, serialize rule and wait, LQ fit, SQ wrap, dispatch offset, output
  register free term): the models alone catch all 18 with assertions off, and the checkers
  also catch the output-register mask and commit push faults on their own.
* Verilator ``-Wall`` and slang with the project flags on both modules and on the checkers,
  in both configurations: no message (with one waiver outside these files: Verilator's
  reserved-word warning on the ``interrupt`` field of ``wk_retire_t``). Yosys elaboration with
  the project script: no latch, loop, undriven or multiply driven net.

Not run: synthesis with timing (the stall chain above is judged by gate levels only); formal
proofs; coverage measurement; the units around rename and dispatch at the top level.

In sensor-gateway the integer free list (32) is larger than the ROB plus a group (26), so an
integer-register stall cannot happen there and the test does not require one.
