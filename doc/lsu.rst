Load-store unit
===============

The load-store unit (``rtl/lsu``, top ``wk_lsu``) executes every memory micro-op: loads,
store addresses and store data, LR/SC, AMOs and ``sfence.vma``. It holds the load queue (LQ)
and store queue (SQ), forwards store data to loads, drains committed stores into the L1 data
cache (``wk_dcache``, see the data cache section), performs device accesses at the ROB head
and sequences the atomics. It runs on ``clk_i`` with the synchronized active-low reset
``rst_ni``. Sizes are parameters that default from ``wk_cfg_pkg`` (``LQ_ENTRIES``,
``SQ_ENTRIES``, ``DECODE_W``, ``COMMIT_W``, ``DCACHE_MSHRS``) and are checked at elaboration:
LQ and SQ at least 2 entries and equal to the ``wk_cfg_pkg`` values that size
``wk_lq_ptr_t``/``wk_sq_ptr_t``, and the MSHR count equal to the cache's.

Loads execute speculatively past older stores whose addresses are unknown; a store whose
address resolves searches the executed younger loads and a violation replays the oldest
violating load through the ROB (`Memory-ordering violations`_). A PC-indexed load-wait
predictor holds back the loads that have violated before (`Load-wait predictor`_).
Addresses are translated by the MMU's DTLB in M2 (doc/mmu.rst); a load or store whose lookup
misses waits in its LQ or SQ entry for the walk and translates again (`DTLB miss`_), without a
ROB flush.

.. contents::
   :local:

Modules: ``wk_lsu`` (top: wiring); ``wk_lsu_evt`` (D-cache clean sequencing, ROB replay
choice);
``wk_lsu_pipe`` (the AGU pipeline: ``wk_lsu_m1`` M1 choice and offer, ``wk_lsu_m2`` M2 checks,
SQ search and address write, ``wk_lsu_m3`` M3 outcome and W; each ends in the next stage's
registers); ``wk_lsu_dtlb`` (the M2 DTLB request); ``wk_lsu_sq_search``; ``wk_lsu_lq``;
``wk_lsu_sq``; ``wk_lsu_viol`` (store-address search); ``wk_lsu_lwp`` (load-wait predictor);
``wk_lsu_late`` (late result path); ``wk_lsu_dev`` (device accesses); ``wk_lsu_amo`` (atomic
sequencer); types in ``wk_lsu_pkg``.

Pipeline and timing
-------------------

======= ===================================================================================
stage   work in the cycle (2.5 ns)
======= ===================================================================================
M1      ``isu_lsu_req_i`` arrives; address add ``rs1`` + sign-extended ``imm`` (64 bits);
        selection of the op of the pipeline (the issued op, else a replay) and of the cache
        access (below), from the valid bits alone; the cache access is offered to the
        D-cache. A branch kill or flush in this cycle is not applied to the offer: it is
        registered with the op (kill bit of M2)
M2      an op killed in M1 is dropped, and its cache access with it (``lsu_dc_kill_m2_o``,
        a register output for that term); DTLB lookup of a translating pass (a first pass,
        or the replay of a load or store that waited for its translation) in the MMU
        (``wk_lsu_dtlb``, doc/mmu.rst): physical address, miss, page fault or access fault
        (PMP, Bare upper bits), with ``lsu_mmu_dtlb_oldest_o`` high when the M2 op is the
        ROB head (only then may its walk set D); misaligned check; PMA check
        (``pma_cacheable``); D-cache tag and data read; SQ search of a load (address
        compares, age, youngest match, result registered); a store's address written into
        its SQ entry
M3      D-cache tag compare and way select; forwarding multiplexer (select registered at M2),
        byte alignment and sign extension; outcome; ``lsu_isu_load_spec_o``; LQ, SQ and
        atomic-sequencer updates; MSHR allocation in the cache. For a store: the
        store-address search of the LQ (its own logic cone from registers, result registered)
W       registered result on result bus 3 (``lsu_isu_wb_o``) and completion on
        ``lsu_rob_complete_o[0]``; for a store whose search found a violation, the registered
        replay request ``lsu_rob_replay_valid_o``/``lsu_rob_replay_ptr_o`` and the
        load-wait predictor's training write
======= ===================================================================================

A load issued in M1 in cycle *t* that hits (in the cache or by forwarding) has its value on
bus 3 in *t+3*: load-to-use three cycles (requirement). The isu wakes its dependents for that
cycle itself; the LSU reports ``wk_load_spec_t`` in *t+2* (M3): ``hit`` means the value is on
bus 3 in *t+3*. Every other result (a miss, a replay, a held load, a device load, LR, SC,
AMOs) goes through the **late path**:

======= ===================================================================================
stage   work
======= ===================================================================================
S       selection of one LQ entry with data or a fault, or of the atomic sequencer's result;
        a result with data claims bus 3 three cycles later
P1      registered: ``lsu_isu_wakeup_o`` (bus cycle two cycles later); LQ data read
P2      byte alignment and extension
W       bus 3 and ``lsu_rob_complete_o[1]``
======= ===================================================================================

The wakeup comes from a register, is firm (the data follows two cycles later unless the op is
killed) and is never sent for an op killed before P1. Bus 3 conflicts: a result selected in S
with data uses bus 3 in S+3, as would a load issued in M1 in S. The late path yields to that
load unless it yielded in the previous cycle; when it takes the bus, the load is marked *bus
lost*: at M3 it reports ``hit`` low and its data goes to its LQ entry instead.

Cache access selection (M1), one per cycle, granted by the cache (``lsu_dc_req_gnt_i``):

1. When the SQ is full and a committed store waits to drain: the drain.
2. Else the issued op if it is a load or a store (store probe).
3. Else, with an issued op that needs no cache access (LR, SC, AMO, ``sfence.vma``): the
   atomic sequencer, then the drain (no probe replay: it would share the SQ write port at M3
   with that op).
4. Else, with no issued op: the atomic sequencer, then the drain, then the older (by ROB
   pointer) of the oldest LQ replay and the oldest SQ address replay (`DTLB miss`_), then the
   oldest SQ probe replay, then the next-page touch (`Next-page touch`_).

The pipeline op is the issued op, or, without one, the chosen atomic, LQ replay or SQ address
replay (a probe replay is a cache access only). An
issued load or store that does not get the cache in M1 (not chosen, or not granted) goes on
through M2 and M3 without the cache access and is replayed (outcome retry).

Replay of the LQ head before an issued load (*park*). The issue port has no ready, so while the
memory queue issues an op in every cycle an LQ replay finds no free M1 cycle; a replay of the
oldest load then holds up commit until the LQ fills, dispatch stops and the memory queue runs
dry, several cycles later. So when the LQ head is a replay candidate (``REPLAY``), the choice
without the issued op would take it (no atomic access, no drain, the LQ replay older than an
SQ address replay or none) and the cache grants the slot (``lsu_dc_req_gnt_i``, from the
cache's registered state), an issued load (``OP_LOAD``, ``OP_LOADU``) yields: the replay is the
pipeline op and the cache access, as in a cycle without an issued op, and the issued load is
*parked*: at the M1 edge its LQ entry (``ALLOC``) becomes ``REPLAY`` with its translate flag set
and its virtual address (the M1 sum) written, like a load whose first pass missed the DTLB. Its
replay, oldest first as every replay, is a translating pass (DTLB, exceptions, device check, SQ
search, cache, the LQ address write at M3) and its result goes through the late path. In the
parked load's M3 cycle ``lsu_isu_load_spec_o`` reports it with ``hit`` low (two registers carry
its destination; a kill before M3 removes the report, as for a load in the pipeline); the M3 op
of that cycle is the replay that took its place, never a first pass, so the two reports never
meet. The late path's bus-3 yield (below) does not count a parked load. No slot is lost: the
slot of the cycle performs the older load, and the parked load is performed by its own replay.
Stores are never parked (their address is written at M2 of their first pass). A parked load
has not executed (executed flag clear), so the store-address search cannot name it; its own
pass searches the SQ like any first pass. Its replay counts as ``EVT_LSU_RP_LINE`` (it had no
cache slot). The terms of the choice come from registers (the LQ head's state, the grant, the
candidates) and from the issued op's valid and kind, which already select the request.

Kills and the cache access. The choice above uses the valid bits of the issued op and of the
candidates, not their kill by ``exu_br_update_i`` or ``rob_flush_i`` in the M1 cycle: those
arrive late in the cycle (the branch unit's result, the ROB's flush decision) and no longer
reach ``lsu_dc_req_valid_o``/``lsu_dc_req_o``. The kill of the chosen op in its M1 cycle is
registered into M2 (the pipeline op's kill bit, and one for a probe replay or an atomic
access); in M2 it drops the op and raises ``lsu_dc_kill_m2_o``, so the cache sees nothing of
the access. An op killed in M1 thus costs its slot and nothing else (a replay or an atomic taken
in that cycle is outside the LQ/SQ's live range, or emptied by the flush, in the same edge). A
kill that arrives in the access's M2 cycle is applied by the LSU to its own M2 and M3 (no LQ,
SQ or sequencer update, no response taken) but not to ``lsu_dc_kill_m2_o``: the access
completes in the cache. That is safe because only these accesses can be killed there: a load,
a store probe or a probe replay, whose cache effects no program sees (a line fetched and
installed, the replacement state moved, a prefetcher stream trained; the D-cache section lists
them); a committed store's drain is never killed; and an atomic's access is made only at the
ROB head with no flush possible then (the ROB takes no interrupt before an LSU head op, and
nothing older remains), which ``wk_lsu_sva`` asserts.

Timing at 2.5 ns, measured after synthesis with the project's flow settings on the ASAP7 RVT
slow corner (OpenSTA, ideal clock, no wires, 500 ps on every port; the run and its limits are
in the data cache section). Arrival times at the stage registers:

* **M2**, SQ search into its result register: 1.15 ns. The search of 12 entries (53-bit
  address compares, byte-mask overlap, age against the load's ``sq_ptr``, youngest older match
  by two priority encoders, cover and data-valid check of the winner) ends in a registered
  index and kind; the forwarding selection is thus decided in M2.
* **M3**, result register of a first-pass hit: 1.07 ns. The longest branch is the registered
  forwarding index fanning out to the 12:1 select of 64-bit store data, then the shift by the
  store's byte offset, the 2:1 multiplexer with the cache word, the load alignment and the
  extension; the cache word (tag compare, way select) arrives earlier.
* Late path P1 (read of the LQ word, alignment, extension): 0.70 ns. Port paths (for example
  ``rob_lsu_head_i`` into the device-load selection): 1.41 ns including the 500 ps input delay.

* **M3**, store-address search into the replay-request register: 0.70 ns. Measured on
  ``wk_lsu_viol`` alone (edge-application, 16 entries), run by hand: Yosys with the slang
  front end, ABC with the flow's speed script on the ASAP7 RVT slow-corner libraries, OpenSTA
  with an ideal clock, no wires, zero input delay and 2 fF on every output. Every input is a
  register: the store's M3 stage registers (``m3a_pa_q``, ``m3a_uop_q.sq_ptr``) and the LQ
  entries' physical address, size, ``sq_ptr``, executed and forwarded flags and the LQ head.
  Per entry in parallel: a 53-bit equality, the byte-mask overlap, two ring-pointer age
  compares and the mispredict kill of its mask; then the oldest-from-head priority over 16
  candidates (as the LQ's other selections) and a 16:1 multiplexer of the ROB pointer and the
  predictor index. The search is a stage of its own: it starts from the M3 registers and ends
  in its own register at W, and no M3 outcome (the late D-cache response) feeds it, so it adds
  nothing to the M3 result path. The request costs the ROB no time: it is the request
  register's output, which the ROB's oldest-event selection already takes.
* **M1**, load-wait predictor read: the issued op's ``lq_ptr`` indexes the LQ's predictor-index
  field (16:1 of 6 bits), which indexes the 64 wait bits (64:1); the bit is registered into M2.
  About 12 gate levels in parallel with the 64-bit address add.

Every stage measured has more than a third of the cycle spare before placement; no split was
needed.

The M1 cache request and the branch kill. Synthesized alone (edge-application, ``wk_lsu`` as
its own top), with the project's flow settings (slang front end, Yosys coarse synthesis, the
flow's ABC mapping on the ASAP7 RVT slow-corner libraries), then OpenSTA after the flow's
pre-placement buffering, ideal clocks (``clk_i`` and ``clk_lsq_i`` at 2.5 ns), 1 ns of input
delay on every input and 1 ns of output delay on every output (so an input-to-output path
has 0.5 ns); run by hand with a scratch configuration, not by a make target:

* before (the kill of the M1 cycle in the choice of the cache access): worst slack -340 ps,
  ``exu_br_update_i`` through the kill, the selection and the request multiplexer to
  ``lsu_dc_req_o``; ``lsu_dc_req_valid_o`` -14 ps, ``lsu_dc_kill_m2_o`` -53 ps,
  ``lsu_mmu_sfence_valid_o`` -50 ps;
* after (the request unkilled, the kill registered and applied at M2): no path from
  ``exu_br_update_i`` or ``rob_flush_i`` to ``lsu_dc_req_o``, ``lsu_dc_req_valid_o`` or
  ``lsu_dc_kill_m2_o``; ``lsu_dc_req_valid_o`` +122 ps, ``lsu_mmu_sfence_valid_o`` +242 ps.

Still failing under these budgets, and not retimed here: ``isu_lsu_req_i`` (its valid bit) to
``lsu_dc_req_o``, -280 ps after (-186 ps before): the M1 offer is combinational from the issue
port by the interface (the choice and the 87-bit request multiplexer, most of the delay being
the buffering of the select's fanout), so it holds only if the issue port arrives earlier than
1 ns into the cycle; ``lsu_dc_kill_m2_o`` -72 ps from the DTLB response (the M2 exception and
device terms); ``lsu_isu_wb_o`` -157 ps (a kill at W withholds the bus 3 valid). The worst
register-to-register slack is +1,187 ps before and +1,260 ps after (measured on the change
before the pipeline was split into its stage modules; the split netlist gives the same
port-path figures within 5 ps, its register-to-register paths were not reported).

``make synth-unit UNIT=wk_lsu`` (edge-application, the flow's settings above, 1,000 ps on every
port except the budgets of ``syn/wk_unit_budget.tcl``: 250 ps on ``exu_br_update_i``,
``rob_flush_i`` and ``mmu_lsu_dtlb_wake_i``, registers of their units; the issue unit, the
D-cache's request and M3 ports, the DTLB lookup and the ROB's commit and head ports have no
measured neighbour figure and keep 1,000 ps). Before the DTLB waits (the committed LSU of that
time, 79,157 cells): worst -147 ps, ``exu_br_update_i`` to ``lsu_isu_wb_o`` (the kill at W
selected the bus-3 fields), total -10,714 ps. With the DTLB waits and bus 3's fields selected
by the late path's W register (81,154 cells): the bus-3 path is gone; worst -53 ps, the LQ head
through the oldest-first replay selection, the ROB-pointer age compare of the LQ and SQ replay
candidates and the request multiplexer to ``lsu_dc_req_o`` (the cache's RAM index at the end of
M1); ``lsu_dc_kill_m2_o`` -37 ps from the DTLB response (``mmu_lsu_dtlb_rsp_i`` through the
exception, miss and PMA terms); total -660 ps over 16 endpoints. ``isu_lsu_req_i`` to
``lsu_dc_req_o`` is no longer among the 20 worst endpoints (all of which are ``lsu_dc_req_o``
bits and ``lsu_dc_kill_m2_o``, the 20th at +79 ps). With the age compare registered (M1 above)
and the ADUE rule (81,600 cells): no failing endpoint (worst and total negative slack 0); the
worst are ``lsu_dc_kill_m2_o`` at +2 ps from ``mmu_lsu_dtlb_rsp_i`` (the same logic as the
-37 ps of the run before: the margin moves by tens of ps from one synthesis to the next) and
``isu_lsu_req_i`` to ``lsu_dc_req_o`` at +30 ps (the issued op's request through the last
multiplexer of the M1 choice). Both ports keep the uniform 1,000 ps on each end, so they hold
only while the DTLB's lookup and the issue port arrive within 1 ns and the cache needs its
request within 1 ns of the end of the cycle; none of the three has been timed alone.

A check of the unit alone (edge-application, without the cache): Yosys with the slang front end
and ABC with the flow's speed script on the ASAP7 RVT slow-corner libraries, then OpenSTA with
an ideal clock, no wires, no input or output delay and 2 fF on every output; 72,000 cells, 8,500
flops. Worst register-to-register arrival 1.42 ns (from the LQ head pointer through the entry
selections into a control register); worst input to register 1.18 ns (``exu_br_update_i``, a
register in the exu, through the kill terms); ``dc_lsu_rsp_m3_i`` to a register 0.89 ns and to
``lsu_isu_load_spec_o`` 0.26 ns; ``dc_lsu_rdata_m3_i`` to the result register 0.55 ns; registers
to ``lsu_dc_req_o.vidx`` (the cache's RAM address at the end of M1) 1.36 ns; ``isu_lsu_req_i`` to
``lsu_dc_req_o`` 0.94 ns. The tightest cross-unit path is the M3 outcome: the cache's response
arrives late in M3 (data cache section) and the LSU adds 0.89 ns to its LQ, SQ and atomic
state. The per-stage figures above were not derived again in this check.

Not timed after synthesis: the park choice and the next-page touch in M1. The park adds to the
select of the request multiplexer the LQ head's replay state (a 16:1 select of the head entry's
state by the head register), the cache's grant (registered state of the cache) and the
candidates' valid bits, all registers, ANDed with the issued op's valid and kind, which already
drive that select: one gate level more on the ``isu_lsu_req_i`` to ``lsu_dc_req_o`` path that
had +30 ps in the last ``make synth-unit UNIT=wk_lsu``. The touch is one more input of the
idle choice (registers only). The LQ's M1 write of a parked entry (state, translate flag and
the 64-bit M1 sum into its virtual address) ends in registers after the address add. The
R beat routing of the bus interface now starts at the crossing's output (bus interface,
Timing at 2.5 ns), about 0.3 ns earlier into the cache's fill path and ``dc_lsu_fill_i``.

Ports of wk_lsu
---------------

==================================== ===== ==================================================
port                                 dir   meaning
==================================== ===== ==================================================
``clk_i``, ``rst_ni``                in    clock, asynchronous active-low reset
``dis_lsu_valid_i[DECODE_W]``        in    slot takes an LQ or SQ entry (dispatch S1)
``dis_lsu_uop_i[DECODE_W]``          in    ``wk_uop_t`` with ``lq_ptr``/``sq_ptr``
``lsu_dis_lq_tail_o``                out   ``wk_lq_ptr_t``: next LQ entry (register)
``lsu_dis_sq_tail_o``                out   ``wk_sq_ptr_t``: next SQ entry (register)
``lsu_dis_lq_free_o``                out   free LQ entries, ``$clog2(LQ_ENTRIES+1)`` bits
``lsu_dis_sq_free_o``                out   free SQ entries, ``$clog2(SQ_ENTRIES+1)`` bits
``isu_lsu_req_i``                    in    ``wk_exec_req_t`` memory port at M1
``isu_lsu_std_i``                    in    ``wk_std_t`` store data
``lsu_isu_wb_o``                     out   ``wk_wb_t`` result bus 3 (register)
``lsu_isu_load_spec_o``              out   ``wk_load_spec_t`` at M3
``lsu_isu_wakeup_o``                 out   ``wk_wakeup_t`` of a late result (register)
``lsu_rob_complete_o[2]``            out   ``wk_complete_t``: 0 pipeline (ROB port 3), 1 late
                                           (ROB port 4); registers
``rob_lsu_commit_loads_i``           in    LQ-taking ops committed, ``$clog2(COMMIT_W+1)``
``rob_lsu_commit_stores_i``          in    SQ-taking ops committed
``rob_lsu_head_i``                   in    ``wk_rob_ptr_t`` of the ROB head op
``rob_lsu_head_valid_i``             in    the head op exists and may be performed
``lsu_rob_sq_empty_o``               out   no committed store is left in the SQ
``rob_lsu_dclean_req_i``             in    ``fence.i``: clean the D-cache, held until done
``lsu_rob_dclean_done_o``            out   clean finished (one-cycle pulse)
``lsu_rob_replay_valid_o``           out   ordering replay request, one-cycle pulse (register)
``lsu_rob_replay_ptr_o``             out   ``wk_rob_ptr_t`` of the oldest violating load
``lsu_csr_events_o``                 out   ``wk_events_t``: the LQ replay events 23 to 27
                                           (register, `Load-pipe slot events`_)
``lsu_csr_buserr_valid_o``           out   a committed store was dropped at its drain after a
                                           refill error (one-cycle pulse, register)
``lsu_csr_buserr_addr_o``            out   ``wk_paddr_t`` of that store
``exu_br_update_i``                  in    ``wk_br_update_t``
``rob_flush_i``                      in    ``wk_flush_t``
``csr_lsu_state_i``                  in    ``wk_csr_state_t`` (privilege of accesses)
``pmu_lsu_dclean_req_i``             in    quiesce: drain the SQ, clean the D-cache
``lsu_pmu_dclean_done_o``            out   that clean finished (one-cycle pulse)
``lsu_pmu_busy_o``                   out   an LQ or SQ entry or an op in flight
``lsu_mmu_dtlb_req_o``               out   ``wk_tlb_req_t`` DTLB lookup of a translating pass
                                           (M2, combinational)
``lsu_mmu_dtlb_oldest_o``            out   that op is the ROB head (its walk may set D)
``mmu_lsu_dtlb_rsp_i``               in    ``wk_tlb_rsp_t`` lookup result, same cycle
``mmu_lsu_dtlb_wake_i``              in    a walk answered the DTLB or the generation advanced
                                           (register of the MMU, one cycle later)
``csr_lsu_adue_i``                   in    ``menvcfg.ADUE``: a DTLB miss replays from the ROB
``lsu_mmu_sfence_valid_o``           out   ``sfence.vma`` operands ``lsu_mmu_sfence_o`` (M1)
``lsu_dc_*``, ``dc_lsu_*``           o/i   D-cache access, events and clean (data cache
                                           section); ``dc_lsu_preempt_m2_i``: a fill write
                                           preempted the M2 bank read of the cycle
``dc_biu_dev_valid_o``               out   device access ``dc_biu_dev_req_o``
                                           (``wk_dev_req_t``)
``dc_biu_dev_ready_i``               in    device access accepted
``biu_dc_dev_valid_i``               in    device response ``biu_dc_dev_rsp_i``
==================================== ===== ==================================================

The device port keeps the ``dc_biu_dev_*`` names of the interface section; the LSU drives it.
Combinational paths from inputs to outputs: ``exu_br_update_i`` and ``rob_flush_i`` to
``lsu_isu_wb_o.valid`` (the other bus-3 fields are selected by registers) and the
``lsu_rob_complete_o`` valids (a killed op's result is
withheld), not to the cache access (``lsu_dc_req_*``, ``lsu_dc_kill_m2_o``) or to
``lsu_mmu_sfence_valid_o``; ``isu_lsu_req_i`` to ``lsu_dc_req_o``/``lsu_dc_req_valid_o`` (M1
offer) and to ``lsu_mmu_sfence_valid_o``;
``dc_lsu_rsp_m3_i`` and ``dc_lsu_rdata_m3_i`` to ``lsu_isu_load_spec_o``; ``lsu_dc_req_gnt_i``
to nothing outside the LSU. ``lsu_dis_*``, the wakeup, bus 3 and the completions are registers.

Queues
------

Pointers are ``wk_lq_ptr_t``/``wk_sq_ptr_t`` (index and wrap bit). Adding *k* to a pointer adds
to the index and, at or past the ring size, subtracts the size and inverts the wrap bit.
Entries in [head, tail) are allocated. Pointer *a* is older than pointer *b* when *b* lies 1 to
*N* entries after *a* (*N* the ring size): equal indices with different wrap bits are a full ring
apart, which is a real distance (a load dispatched into a full SQ records an ``sq_ptr`` a full
ring past the oldest store's pointer).

Allocation (dispatch, S1). Each valid slot of ``dis_lsu_valid_i`` takes an LQ entry
(``OP_LOAD``, ``OP_LOADU``, ``OP_LR``) or an SQ entry (``OP_STORE``, ``OP_SC``, the AMOs) at the
uop's own ``lq_ptr``/``sq_ptr``; the tails advance by the counts. A dispatch in a flush or
mispredict cycle is ignored. Tails and free counts are registers and count the allocations of
the previous edge.

LQ entry: ``rob_ptr``, ``sq_ptr`` (first younger SQ entry), ``br_mask``, ``pdst``, ``rd_we``,
``rd_fp``, unsigned flag, size, VA, PA, a 64-bit data word (the aligned double-word image of the
access), the wait reason, the load-wait predictor index (from the uop's ``pc_low`` at
dispatch), the *executed* and *forwarded* flags (`Memory-ordering violations`_) and the
state:

============== ==============================================================================
state          meaning
============== ==============================================================================
``ALLOC``      dispatched, not yet executed
``BUSY``       in the pipeline (a replay) or in the late path
``REPLAY``     ready to enter the pipeline again
``WAIT_ST``    waiting for older store *k* (SQ pointer kept): its address (``ADDR``), its
               data (``DATA``), or its leaving the SQ (``LEAVE``, after its cache write)
``WAIT_FILL``  waiting for beat *b* of MSHR *m*
``WAIT_MSHR``  every MSHR was busy: replays when ``dc_lsu_mshr_avail_i`` is high
``DEV_WAIT``   device load: waits to be at the ROB head with no older store in the SQ
``DEV_BUSY``   device access in flight
``DATA``       the data word is in the entry; waits for the late path
``FAULT``      an access fault is pending; waits for the late path
``DONE``       completed; freed when it commits
``ATOM``       LR: the atomic sequencer owns it
``WAIT_TLB``   its DTLB lookup missed: waits for the DTLB's answer event, then ``REPLAY``
               with its translate flag set (`DTLB miss`_)
============== ==============================================================================

Wait conditions are evaluated every cycle from the current SQ, MSHR and fill state (level,
not event), and an event in the same cycle as the M3 write of an entry applies to it, so no
event is missed between the search and the wait.

SQ entry: ``rob_ptr``, VA, PA, size, byte mask, raw data (``wk_std_t.data``, low bytes) and
flags: address valid, data valid, *no match* (address exception or atomic: never forwards or
blocks), device, atomic, line state (``NONE``, ``WAIT`` *m*, ``RETRY``, ``WAIT_AVAIL``, ``OK``,
``ERR``), completed, accepted by the cache, written, and the translation wait (`DTLB miss`_):
waiting, address replay ready, missed while younger than the ROB head. Pointers: head
(oldest), commit (first uncommitted), drain (next committed store to offer to the cache), tail.
Invariant: head <= drain <= commit <= tail.

Commit: ``rob_lsu_commit_loads_i`` advances the LQ head (the entries are ``DONE`` or ``ATOM``
done); ``rob_lsu_commit_stores_i`` advances the SQ commit pointer. The SQ head advances past
one committed and written entry per cycle.

Free counts: LQ_ENTRIES minus the LQ occupancy; SQ_ENTRIES minus the SQ occupancy (committed
entries that have not yet been written count as occupied).

Loads
-----

M2 exceptions, in priority order: a load or store trigger (doc/debug.rst, "Triggers":
``EXC_BREAKPOINT``, or ``EXC_DBG_TRIGGER`` for action 1; ``wk_dbg_trig_lsu`` on the virtual
address, for LR, SC and AMOs after the alignment check; no DTLB lookup and no cache access),
address misaligned (``EXC_LOAD_MISALIGNED``), then VA[63:56] non-zero (``EXC_LOAD_ACCESS``);
``tval`` is the virtual address. Stores, SCs and AMOs follow the same order. Otherwise a physical address
outside ``pma_cacheable()`` makes the load a device load.

SQ search (M2), over the older stores: SQ entries in [SQ head, the load's ``sq_ptr``), whether
committed or not. The load carries its *wait* bit from M1: the load-wait predictor's bit for
the load's PC, forced to zero when ``wkctrl.LOAD_WAIT`` is clear.

1. If the wait bit is set and an older store has no address yet: wait (``WAIT_ST ADDR`` on the
   youngest such store), as every load did before speculation.
2. Else older stores without an address are passed over (the load is *speculative* past them)
   and the youngest older store whose address is valid, not *no match*, in the same double word
   (PA[55:3]) and with an overlapping byte mask decides. If it covers every byte of the load:
   forward its data if valid, else ``WAIT_ST DATA`` on it. If it overlaps only partly:
   ``WAIT_ST LEAVE`` on it (until it has been written into the cache and left the SQ).
3. No match: the value comes from the cache.

Forwarding and the partial-overlap stall are thus unchanged for speculative loads; a store that
resolves later to an address the load reads is caught by the store-address search below.

Forwarded value: the store's raw data shifted to its byte offset, then extracted at the
load's offset. Load value: the bytes of the access, sign-extended (``OP_LOAD``, ``OP_LR``) or
zero-extended (``OP_LOADU``); an FP load of 4 bytes (``rd_fp``) is NaN-boxed (upper 32 bits
ones).

Outcome at M3, first match wins (*first pass*: the issued op; a replay otherwise):

=========================== ==================================================================
condition                   result
=========================== ==================================================================
killed                      nothing
exception                   completion with the exception (port 0); LQ entry ``DONE``
device                      ``DEV_WAIT``
DTLB miss                   ``WAIT_TLB`` (``REPLAY`` if ``mmu_lsu_dtlb_wake_i`` is high in
                            this cycle)
search: wait                ``WAIT_ST`` with its reason
search: forward             value available: as a cache hit below
no cache access             ``REPLAY``
cache ``DC_HIT``            first pass without bus lost: bus 3 at W, completion (port 0),
                            ``DONE``; otherwise the word goes to the entry: ``DATA``
cache ``DC_FILLBUF``        word to the entry: ``DATA``
cache ``DC_MISS``           ``WAIT_FILL`` on (``mshr``, PA[5:4]); a fill event of that beat in
                            the same cycle is taken at once
cache ``DC_FULL``           ``WAIT_MSHR``
cache ``DC_RETRY``,         ``REPLAY`` (a fill write took the load's banks; it loses them at
preempted                   most once, so the replay is performed)
cache ``DC_RETRY``, not     ``REPLAY`` as well (the cache gives no such answer, below)
preempted
cache ``DC_FAULT``          completion with ``EXC_LOAD_ACCESS`` (port 0), ``DONE``
=========================== ==================================================================

``lsu_isu_load_spec_o`` is valid in the M3 cycle of every first-pass ``OP_LOAD``/``OP_LOADU``
with ``rd_we`` that was not killed before M3 (a kill in M3 itself does not remove it); ``hit``
is high exactly when bus 3 carries its value in the next cycle.

A ``WAIT_FILL`` entry takes the word (PA[3] of the beat) from the fill event of its beat and
becomes ``DATA``, or ``FAULT`` if the beat has ``err``. A load that finds its line in flight
thus completes from the fill data without entering the pipe again.

``DC_RETRY`` of a load has one cause in the cache (data cache section, LSU access interface):
a fill write preempted the M2 bank read. The cache reports the preemption of the M2 read on
``dc_lsu_preempt_m2_i``, which M3 registers with the access. A preempted load replays at once:
the cache lets a fill take a load's banks at most once, so the replay is performed. A line
held by an MSHR that may not serve it does not occur: a stream prefetch's line is checked
absent from the arrays before its MSHR is allocated, and a line in the other synonym set is a
secondary miss of its MSHR, so the LQ has no wait for an MSHR's free pulse. A retry without
the preemption flag would replay at once like a preempted one and count as
``EVT_LSU_RP_LINE``.

A load answered ``DC_FULL`` waits in ``WAIT_MSHR`` for ``dc_lsu_mshr_avail_i`` (registered in the
cache: an MSHR is free), then replays once; it is never offered while no MSHR is free. A replay
that finds every MSHR taken again (another access allocated the free one first) waits again; the
stream prefetcher leaves the last free MSHR to a demand miss that was refused (data cache
section), so only another demand access can take it. Several loads of one line that all waited
replay together: the first allocates, the others find its MSHR and wait for their beats. A ``DATA`` or ``FAULT`` entry is taken by
the late path (oldest first from the LQ head) and becomes ``DONE``; a fault completes with
``EXC_LOAD_ACCESS`` and ``tval`` the virtual address, without a bus write or a wakeup.

Memory-ordering violations
--------------------------

*Executed* flag of an LQ entry: set by the M3 write of a pass whose SQ search gave no match or a
forward and whose outcome takes a value from the cache or a store (first-pass ``DONE`` with its
value, ``DATA``, ``WAIT_FILL``); cleared at dispatch and by every other M3 write (exception,
device, ``WAIT_ST``, ``WAIT_MSHR``, ``REPLAY``). An executed load keeps the flag through the
late path until it commits. The *forwarded* flag is set by a pass that forwarded; the
forwarding store's pointer is then the entry's wait pointer.

Store-address search (the store's M3 cycle). A first-pass ``OP_STORE`` in M3 that is not killed
and has no exception searches the LQ with its physical address, byte mask and ``sq_ptr``. An
LQ entry *violates* when all hold:

* it is allocated, executed, and not killed in this cycle (its mask against the mispredict);
* it is younger than the store: the store's pointer is older than the load's ``sq_ptr``;
* same double word (PA[55:3]) and overlapping byte masks;
* it did not forward from a store younger than the searching one (such a store covers every
  byte of the load and is later in program order, so the load's value is right whatever the
  searching store writes).

The oldest violating entry (from the LQ head) is the victim. Unless a flush is in this cycle,
the request register takes it: in the next cycle (the store's W) ``lsu_rob_replay_valid_o`` is
high for one cycle with ``lsu_rob_replay_ptr_o`` the victim's ``rob_ptr``, and the load-wait
predictor sets the victim's wait bit. The ROB records the request in its oldest-event register
(an older event wins) and never commits the named op; when it reaches the ROB head the ROB
sends ``FLUSH_REPLAY`` to the load's own PC: the load and every younger op are flushed and
fetched again, and the FTQ and rename state are restored as for every ROB flush (see the ROB
section). The same request port carries the DTLB-miss replays of atomics (`DTLB miss`_):
when an ordering request and a DTLB-miss request come in one cycle, the older op's request is
sent (its flush removes the younger op as well), a choice made combinationally so that the ROB
still stops the named op from committing in that cycle. ``EVT_ORDER_REPLAY`` counts the ordering
requests sent (``lsu_evt_order_replay_o``), not the DTLB-miss replays. A victim killed by a
mispredict in the request cycle is dropped by the ROB; the LSU does nothing else for a
violation (the load's LQ state goes on; the flush removes it).

Rules that make the search complete and timely:

* **One store address per cycle.** Store addresses resolve only in M2 of the single AGU pipeline
  (first pass of ``OP_STORE``, or its address replay after a DTLB wait; SC and AMOs are serializing
  and have no younger loads; SQ probe replays do not resolve an address). Two stores therefore never
  resolve in one cycle, and the search has one store at a time. The checker asserts that at most one
  SQ address write and at most one search happen per cycle, and that a search follows every store
  address write one cycle later unless the store was killed, faulted or left M2 with an exception.
* **No load between address write and search.** A store resolves in M2 in cycle *t* and
  searches in *t+1*. A load that passed M2 before *t* did so in *t-1* or earlier: its M3 (the
  first-pass LQ write of PA, executed and forwarded flags) is in *t* or earlier, so the search
  in *t+1* sees it. A load that passes M2 in *t+1* or later finds the store's address in the SQ
  (written at the end of *t*). No load is in M3 in *t+1* (M3 holds the store). The checker
  asserts that no LQ first-pass write happens in a search cycle.
* **A load completing in the search cycle.** The search reads the LQ as registered; a load that
  completes (port 0 or 1) in *t+1* or *t+2* is still found, since completion leaves the
  executed flag set. The request is at *t+2*, the store's own earliest completion (port 0 at W).
  The ROB commits in order and only complete ops, so neither the store nor the younger load can
  have committed by *t+2*; the ROB does not commit an op named by a request in the request cycle
  and holds the event from the next cycle. The checker asserts that at a request the victim's
  LQ entry is allocated and the resolving store's SQ entry is not yet committed.
* Several violations: each store raises its own request; the ROB keeps the oldest, and the
  replay of the oldest load removes every younger victim.

A load forwarded from a store that later faults: the store is older than the load and completes
only once its exception is known (address exceptions at M3; a fill error of its line gives
``SL_ERR`` before it completes), so it is never committed first; its trap flushes the load, which
never retires with the forwarded value. Nothing in the violation path lets a load commit ahead
of an older incomplete store.

Load-wait predictor
-------------------

``wk_lsu_lwp``: 64 wait bits in flops, indexed by ``pc_low[5:0] ^ pc_low[11:6]`` (``pc_low`` is
PC[12:1] of the load, from the decoder through the uop). The LQ keeps each load's 6-bit index
from dispatch. Read in M1 for the pipeline op (the issued load by its ``lq_ptr``, else the LQ
replay candidate), registered into M2; a write in the same cycle is not bypassed (the next
read sees it). Training: a violation request sets the victim's bit. Clearing: every 16,384 cycles
(a free-running counter, ``CLEAR_CYCLES``, a power of two) all bits are cleared, so a load that
stopped conflicting goes ahead again; the bits and the counter reset to zero. ``wkctrl.LOAD_WAIT``
clear forces every read to zero (every load speculates); training and clearing go on. The
predictor is a performance hint only: any value is correct.

Stores
------

Address (first pass, M2): the same exception checks (``EXC_STORE_MISALIGNED``,
``EXC_STORE_ACCESS``); the entry's address, mask, exception (*no match*) and device flags are
written at M2, so a load in M2 in the next cycle sees them. At M3 a cacheable store probes the
cache: ``DC_HIT`` sets the line ``OK``; ``DC_MISS`` waits for the free event of that MSHR (``OK``,
or ``ERR`` with the error flag); ``DC_FULL`` waits for ``dc_lsu_mshr_avail_i``, then replays the
probe; no access or ``DC_RETRY`` replays it. The line is fetched (write-allocate) before the
store completes, so a fill error is a precise ``EXC_STORE_ACCESS`` of the store.

Data: ``isu_lsu_std_i`` writes the raw data and sets data valid (ignored when killed in that
cycle).

Completion, once: with an exception at M3 (port 0); else when the address is valid, the data
valid and the line ``OK``: at M3 when all hold then (port 0), else later through port 1 (the
oldest pending entry from the SQ head, in a cycle where the late path does not use port 1, not
taken in a cycle that kills it, and withheld at W if killed then). A line ``ERR`` completes
with ``EXC_STORE_ACCESS``. Device stores complete after their bus response.

Drain: the drain pointer offers the committed stores in order to the cache as ``DC_STWRITE``
(data shifted into its byte lanes, byte enables, ``sq_idx``). ``DC_HIT`` marks the entry
accepted and the drain pointer moves on; any other outcome moves the drain pointer back to
that entry (if it is older than the pointer) and waits: ``DC_RETRY`` one cycle, ``DC_FULL`` for
``dc_lsu_mshr_avail_i``, ``DC_MISS`` for that MSHR's free event (then offers again, which
hits). If that free event carries the error flag (``dc_lsu_mshr_err_i``: the refill of the
line failed), the store is dropped: the entry is marked accepted and written in that cycle, the drain pointer moves past
it and the drain goes on with the next committed store (after every offer in flight has been
answered, as after every refusal). ``lsu_csr_buserr_valid_o`` pulses one cycle later with the
store's physical address; the CSR file records it in ``wkbuserr``/``wkbuserraddr`` and raises
``bus_error_irq_o`` (registers section). The store is committed, so the error cannot be
precise; its bytes never reach the cache, and loads that forwarded from it before it left keep
their values. Such a refill happens only when the line was evicted after the store's probe (the
probe fetches the line before the store completes, and a probe fill error is the store's
precise access fault).
``dc_lsu_done_o`` marks the entry written. After a refusal the drain offers again only once every
offer in flight (M2, M3) has been answered, since the cache refuses a store write granted while
an older one is refused. Device stores and atomics are written when they are performed; the
pointer steps over them. The entry leaves the SQ after it is written, so a load
whose M2 read of the cache could miss a write still sees the store in the search.
``lsu_rob_sq_empty_o`` is high when the SQ holds no committed entry.

Device accesses
---------------

A device load (``DEV_WAIT``) or device store (address and data valid) is performed when it is
the ROB head (``rob_lsu_head_i`` equals its ``rob_ptr`` and ``rob_lsu_head_valid_i``) and no older
store is in the SQ (the store is the SQ head; the load's ``sq_ptr`` is the SQ head). One access
at a time: ``wk_dev_req_t`` (``we``, PA, size, data in the low bytes, ``priv``) held on
``dc_biu_dev_valid_o`` until ``dc_biu_dev_ready_i``, then the response ``biu_dc_dev_valid_i``.
``err`` gives ``EXC_LOAD_ACCESS`` or ``EXC_STORE_ACCESS``. A load's data goes to its LQ entry
(``DATA``) and out through the late path; a store completes through port 1 and is written. The
ROB takes no interrupt or halt request before an ``FU_LSU`` head op once it has given the op
to the LSU (``rob_lsu_head_valid_i`` high with the op at the head), and while one is due
before a head op not yet given it keeps ``rob_lsu_head_valid_i`` low and takes it before that
op (doc/rob.rst, Head state machine): a device access is performed exactly once, never
interrupted between its start and its commit, and an interrupt in a loop of device accesses
waits for one access at most. A flush before the request is accepted withdraws it, and a
response for a flushed op is dropped.

Atomics
-------

LR, SC and the AMOs are serializing: each dispatches alone into an empty ROB. At M2 they are
checked like loads (LR) or stores (SC, AMOs): misaligned, VA fault, and a device address is an
access fault (``EXC_LOAD_ACCESS`` for LR, ``EXC_STORE_ACCESS`` for SC and AMOs); a fault
completes at M3. Otherwise the atomic sequencer takes the op (its LQ entry becomes ``ATOM``, its
SQ entry *no match*) and, once it is the valid ROB head, no older store is in the SQ and (SC,
AMO) its data (the ``rs2`` value from ``isu_lsu_std_i``) is valid, offers it to the cache:

* LR: ``DC_LOAD``. A miss waits for the fill event of its own beat, as a load does (an error
  on another beat of the line is not its fault). The value is sign-extended; the reservation is
  set to the LR's physical address.
* SC: if the reservation is not valid or names another physical address, ``rd`` = 1 and no
  access; else ``DC_STWRITE`` with ``atomic``; after its done pulse ``rd`` = 0. The reservation
  set is the reserved address alone, whatever the sizes of the LR and the SC (the reference
  model compares the address only), so an SC to another word of the reserved line fails. Every
  SC clears the reservation; a trap, an ``mret``/``sret`` or an ordinary store (even to the
  reserved address) leaves it, as in the co-simulation reference (Spike stepped one instruction
  at a time). Standalone Spike differs here: there an SC at the reserved address after a trap
  fails (seen with an ``ecall`` and with a misaligned-load trap between the LR and the SC; see
  known limitations).
* AMO: ``DC_AMO``; the old value (sign-extended for ``.W``) is ``rd``, returned after the done
  pulse.

A miss waits for the MSHR's free event and offers again (an error flag gives the access fault);
``DC_FULL`` waits for ``dc_lsu_mshr_avail_i``; ``DC_RETRY`` offers again. The result goes out
through the late path; the atomic's SQ entry is marked written and the LQ entry ``DONE``.

``sfence.vma`` sends its operands (rs1, rs2 and their x0 flags) to the MMU in M1 and completes
at M3 (port 0); the flush itself happens when it commits (doc/mmu.rst).

An atomic whose DTLB lookup misses (`DTLB miss`_) is replayed from the ROB: M2 kills its
D-cache access and writes its SQ entry as no-match, M3 marks its LQ or SQ entry done without a
completion, and W sends ``lsu_rob_replay_valid_o`` with its ROB pointer (killed with the op by a
mispredict or flush). An atomic is alone in the ROB, so the replay refetches the atomic only.

DTLB miss
---------

A translating pass (the first pass of a load, store, LR, SC or AMO, or the replay of a load or
store that waited) whose DTLB lookup misses has no physical address. M2 kills its D-cache
access and treats it as neither device nor cacheable. With ``menvcfg.ADUE`` clear (Svade, its
reset value) a walk never writes a PTE, and a load or a store then waits in its own entry;
nothing is flushed:

* **Load.** M3 writes the LQ entry ``WAIT_TLB`` with its translate flag set (the executed flag
  clear: the load has no address, the store-address search cannot name it). The entry becomes
  ``REPLAY`` on ``mmu_lsu_dtlb_wake_i``; its replay (M1, oldest first) enters M2 with the
  translate flag, looks the DTLB up again and from there on is an ordinary pass: exceptions,
  device, the SQ search, the cache, the LQ address write at M3. Its result goes through the late
  path (a replay never takes the first pass's bus-3 slot); ``lsu_isu_load_spec_o`` of the first
  pass had ``hit`` low, so the isu waits for the late wakeup.
* **Store.** M2 writes the SQ entry with its address invalid and the wait flag set (no search,
  no probe, no completion). Younger loads pass over the store as over any store with an unknown
  address (they speculate, or wait with the load-wait predictor), and the store-address search
  of its address replay names the younger loads that executed without it. The wait ends on
  ``mmu_lsu_dtlb_wake_i``, or, when the miss came while the store was younger than the ROB head
  (``lsu_mmu_dtlb_oldest_o`` low), also when the store is the ROB head: the MMU lets only the
  oldest store set D, so a younger store that needs D misses without starting a walk (doc/mmu.rst,
  A and D bits) and must translate again as the oldest. The entry is then an address replay
  candidate; the replay is an ``OP_STORE`` pass of the pipeline op: M2 translation, address write
  (or a new wait), M3 probe and store-address search, completion as for a first pass.
* **Atomics** (LR, SC, AMO) keep the ROB replay above.
* **menvcfg.ADUE set** (Svadu): the walk of a waiting op may write A, or D, into the PTE, and
  the privileged specification has the local hart observe that update in program order: a
  younger load of the PTE that has already executed would keep the old value (the store-address
  search sees only the SQ's stores). So with ADUE set every load or store that misses is replayed
  from the ROB as an atomic is (M3 marks its entry done without a completion, W requests the
  replay; the op and every younger one are refetched after the walk). The store's head wait
  above serves a DTLB that misses a store for D without a walk; the MMU's DTLB does that only
  with ADUE set, where the miss replays instead, so in the core the head wait is not reached;
  the unit test's DTLB model exercises it.

The answer event. ``mmu_lsu_dtlb_wake_i`` is a register of the MMU, high in the cycle after a
walk's answer (a fill, or a fault that sets the DTLB's fault register) reached the DTLB, or after
a generation advance (which drops the outstanding miss). The DTLB holds one outstanding miss, so
a waiting op does not know that the walk in flight is its own: every waiting op translates again
after every event; one whose page is still missing misses again, the first of them starts the
next walk, and the others wait again. A fault answer is seen by the next lookup through the
fault register: the op completes with its page or access fault (precise, reported at commit as
any exception). A generation advance makes every waiting op miss again and start a new walk.
The fill of the answer cycle is visible to a lookup from the event cycle on. A load whose miss is
in M2 in the answer cycle is in M3 in the event cycle: M3 then writes ``REPLAY`` instead of
``WAIT_TLB``. A store writes its wait at M2, so an event in the following cycle still finds it.

Kills. A waiting entry is killed as any entry (a mispredict or flush moves the tails past it);
an answer that comes after the kill finds no entry; a replay chosen in the cycle of its kill is
dropped at M2 like every op killed in M1.

Progress. The oldest waiting op always translates. Each event makes every waiting op a replay
candidate, and M1 takes the older of the oldest LQ replay and the oldest SQ address replay (the
age compare is registered, so for one cycle after the candidates change the younger may go
first), so the oldest waiting op translates before a younger op's walk can answer. Between the
event and that lookup no other fill reaches the DTLB: the walk that answered was the only
outstanding miss, and a new one takes several cycles (L2 TLB lookup or walk) to answer. Issued
first passes keep M1 ahead of replays, but they are finite (the ROB holds a bounded number of
younger ops, each issued once). So the oldest op either finds its page (or the fault register),
or misses and starts its own walk, whose answer it waits for. A store that needs D waits at most
until it is the ROB head (the oldest op), where its miss starts a walk that sets D. A load that
waits for an older store (``WAIT_ST``) depends only on older ops; the oldest op never waits for a
younger one. When every LQ entry waits, dispatch stops on the LQ free count, the ROB's ops older
than the oldest waiting load complete, and the argument above applies to the oldest.

Fences
------

``fence`` does not enter the LSU: the ROB performs it at its head (see the ROB section). It is
serializing, so it is dispatched alone into an empty ROB and younger ops wait for its commit.
When the fence is at the head, therefore:

* every older load has been performed (it has its value), every older device access (load or
  store) has been performed and acknowledged (a device store completes after its bus response),
  and every older AMO, LR and SC has been performed at the head;
* the only older accesses not yet performed are committed cacheable stores in the SQ, not yet
  written into the cache.

Younger accesses start after the fence commits. Committed stores are written into the cache in
program order, and a device access (load or store) is performed only when no older store is in
the SQ, so every order towards a younger store and towards every younger device access is kept
without waiting. The only order at risk is an older cacheable store before a younger cacheable
load (the load reads the cache, or forwards from the SQ, while the store is still in the SQ).
Rule (from the RISC-V memory model, with the fence's predecessor set PI, PO, PR, PW and successor
set SI, SO, SR, SW in ``insn[27:20]``):

* a fence with **PW and SR** set, other than ``fence.tso`` (``fm`` = 1000, predecessor and
  successor RW, which does not order stores before loads), waits for ``lsu_rob_sq_empty_o``:
  every older store written into the cache (its done pulse) before it commits. ``fence rw,rw``,
  ``fence w,r``, ``fence rw,r``, ``fence w,rw``, ``fence iorw,iorw`` are of this kind;
* every other fence (``fence r,rw``, ``fence w,w``, ``fence rw,w``, ``fence r,r``,
  ``fence.tso``, ``fence w,o``, ``fence o,i`` ...) commits as soon as it is at the head: the
  serialization alone keeps its order;
* a fence with a reserved ``fm`` is treated as a normal fence of its bits, as the ISA requires.

The ROB classifies the fence at dispatch (``RK_FENCE`` for the first kind, an ordinary op
otherwise). ``fence.i`` keeps its full strength: it drains the SQ, then the D-cache clean
below. ``sfence.vma`` is an LSU op.

Kill, flush and clean
---------------------

* ``exu_br_update_i.valid``: the bit ``br_tag`` is cleared in every mask the LSU holds (LQ
  entries, pipeline stages, late path, atomic sequencer).
* With ``mispredict``: every op in M1 to W, the late path and the atomic sequencer whose mask has
  the bit is killed; the LQ tail is set to ``lq_ptr`` and the SQ tail to ``sq_ptr``. Killed
  entries lose nothing else: they are outside [head, tail).
* ``rob_flush_i.valid`` (wins over a mispredict): every uncommitted op is killed: LQ tail to the
  LQ head (after the commits of the cycle), SQ tail to the commit pointer (after the commits of
  the cycle); committed stores stay and drain; the pipeline, late path and atomic sequencer are
  emptied; a device response in flight is dropped. The D-cache is not flushed (fills of killed
  loads complete and install).
* ``rob_lsu_dclean_req_i`` or ``pmu_lsu_dclean_req_i``: once the SQ holds no committed store,
  the LSU raises ``lsu_dc_clean_req_o``; the cache's done pulse is passed to every requester that
  was waiting, as ``lsu_rob_dclean_done_o``/``lsu_pmu_dclean_done_o``.

Completions
-----------

``lsu_rob_complete_o[0]`` (pipeline) and ``[1]`` (late) carry ``rob_ptr``, the exception and
``tval`` (the virtual address); no destination value and no memory fields (the testbench's
retire trace takes them from the unit's pipeline, late path, atomic sequencer and SQ,
``doc/testbench.rst``). A load completes in the cycle its value is on bus 3, never before. A
result is withheld (valid low) in a cycle where its op is killed.

Next-page touch
---------------

The D-cache's stream prefetcher stays inside a 4 KiB page (a prefetch never crosses into a page
whose translation it does not know), so an ascending stream that crosses a page boundary waits a
whole miss for the next page's first line and then ramps up again. On ``perf_stream`` this cost
about 150 cycles per 64-line page before the touch (the first line of each page 37 cycles, the
next eight 10 to 15 cycles, a line elsewhere about 8.25 cycles; ``make
test-top_edge_perf_stream``, measured from the retire log), a quarter of the run.

``wk_lsu_touch`` removes it while loads and stores are untranslated (``satp.MODE`` Bare, or
their effective privilege M: the physical address of the next page is then known). Trigger: a
load pass with a cache access to a cacheable line (registered at M3) whose line is one of the
last ``TOUCH_LINES`` (4) lines of its page and directly follows the line of the load pass before
it (an ascending step), and whose next page is not the page touched last. The touch is one
pipeline op of its own, the lowest-priority choice of M1 (after every replay and probe replay),
without an LQ entry: a ``DC_LOAD`` of the first double word of the next page, which goes through
M2 like a translating load (the DTLB, in Bare mode, checks PMP and the upper address bits and
starts no walk; the PMA check keeps it off device memory: an exception or a device address ends
it with the cache access dropped) and whose M3 outcome writes nothing (no LQ or SQ entry, no
completion, no load-speculation report, no replay request). The cache treats it as a demand
load: its miss allocates an MSHR and trains the stream prefetcher, whose stream, at the end of
its page, moves to the new page and prefetches ahead from there, before demand reaches it.
``DC_RETRY`` or no cache slot offers the touch again; ``DC_FULL`` offers it again after
``dc_lsu_mshr_avail_i``; a flush of its M1 to M3 offers it again; any other answer ends it. A
touch pending while a clean is requested, or after loads become translated, is dropped, and a
touch in M2 while loads are translated (a ``satp`` write or privilege change between its M1 and
M2) makes no lookup and no access. A pending or flying touch keeps ``lsu_pmu_busy_o`` high. The
trigger arms at line 60 of 64 so that the stream has issued the last lines of its own page (with
four MSHRs it runs at most four lines ahead of demand at an 8-cycle first-beat latency): moving
it earlier would drop the old page's last prefetches. A descending stream and translated loads
get no touch (a lookup of the next page could start a walk that is not the program's).

Load-pipe slot events
---------------------

The AGU pipeline has one cache access per cycle, and the streaming-read requirement needs it to
complete a demand load in at least 0.8 of its cycles. Every use of the slot that does not
complete a demand load is counted by a performance event (registers section, events 23 to 30):

* An LQ replay taken into M1 (``lq_rp_take``) counts once, one cycle later (a register in
  ``wk_lsu_evt``), under the cause that made its entry ``REPLAY``, which the entry keeps
  (``wk_lsu_rp_cause_e``): ``EVT_LSU_RP_MSHR`` after ``WAIT_MSHR``; ``EVT_LSU_RP_BANK`` after a
  ``DC_RETRY`` with the bank preemption; ``EVT_LSU_RP_LINE`` after a retry without the
  preemption flag, a parked load, or a pass without a cache access (the slot went to an internal op of the cache, or to the drain of a
  full SQ, and the issued load went through without it); ``EVT_LSU_RP_DTLB`` after
  ``WAIT_TLB`` (or a DTLB answer in the M3 cycle of the miss); ``EVT_LSU_RP_STORE`` after
  ``WAIT_ST``. Their sum is the number of LQ replays.
* The cache's own uses (events driven by ``wk_dcache``): ``EVT_DC_PROBE`` each presence probe of
  a prefetch MSHR (in a cycle without an M2 op, or urgent, above the LSU); ``EVT_DC_WALK_OP``
  each walker op granted the slot; ``EVT_DC_INSTALL`` each line install (its own tag-write
  cycle; it takes no slot, and is counted so that a per-line account of the tag port is
  complete).

A first pass that is a load costs one slot whatever its outcome; each replay costs one more. A
slot taken by an internal op costs the issued load of that cycle its access (it replays, counted
as ``EVT_LSU_RP_LINE``), so an urgent probe or a walker op shows in both counts.

Streaming-read figures
~~~~~~~~~~~~~~~~~~~~~~

``perf_stream`` counts the slot events per timed line (x1000, printed, not judged): events 23
to 26 over the timed pass, 27 to 30 over a second pass over the same lines (its own cycles per
line printed beside them). Before the changes of this section (the tree with the events only;
``make test-top_edge_perf_stream``, 8-cycle first-beat latency, and ``_fast``, always-ready
slave):

=============================== ============ ============
per timed line                  ``lat8``     ``fast``
=============================== ============ ============
cycles                          10.643       10.655
AXI read use (target 80 %)      75.1 %       75.0 %
read MSHRs busy (target 3.5)    3.505        2.661
line reads (misses, prefetches) 1.000        1.000
replays: MSHR busy              0            0
replays: line / no slot         0.114        0.163
replays: fill bank              0.129        0.141
replays: DTLB                   0            0
second pass: cycles             10.727       10.820
replays: store                  0            0
presence probes                 0.906        0.962
walker ops                      0            0
installs                        1.000        1.000
=============================== ============ ============

(The same tree printed 76.1 % before the counting code was added: the timed code then sat at
another address.) So the slot was not the limit: the load pipe lost about 0.25 slots per line
to replays, while a line took 2.6 cycles more than its eight loads. The retire log of the
``lat8`` run shows where: a line in the middle of a 4 KiB page took 8.25 cycles, the first
line of a page 37, the next eight 10 to 15; about 150 cycles per page crossing, where the
stream prefetcher stops (`Next-page touch`_). The MSHR hold per line read, the occupancy sum
over the line reads, was 37.3 cycles (``lat8``) and 28.4 (``fast``).

After them (the LSU and bus-interface changes of this landing: the MSHR-free wait, the park of
an issued load for the LQ head's replay, the next-page touch, and R beats without a register
after the crossing; the D-cache as before; same targets):

=============================== ============ ============
per timed line                  ``lat8``     ``fast``
=============================== ============ ============
cycles                          10.065       9.993
AXI read use (target 80 %)      79.4 %       80.0 %
read MSHRs busy (target 3.5)    3.663        2.932
line reads (misses, prefetches) 1.000        1.000
replays: MSHR busy              0            0
replays: line / no slot         0.160        0.357
replays: fill bank              0.111        0.115
replays: DTLB                   0            0
second pass: cycles             10.070       10.032
replays: store                  0            0
presence probes                 0.814        0.960
walker ops                      0            0
installs                        1.000        1.000
=============================== ============ ============

The line replays now include the parked loads (each costs its own replay, no slot more). The
``lat8`` run still loses about 45 cycles per page crossing (the first three lines of a page
took 21, 21 and 15 cycles, from the retire log): the touch is the lowest-priority op of M1 and
waits for an idle cycle and, as it finds the four MSHRs busy with the old page's last lines, for
a free one. The MSHR hold per line read is 36.9 cycles; four MSHRs then carry a line every 9.2
cycles at best (87 %), so the page crossing is what is left between 79.4 % and that bound.

With the D-cache's changes merged (tags in register-file macros with the prefetcher's tag copy,
the prefetch presence and PMP check before its MSHR allocation, the same-edge MSHR reuse, M-mode
streams continued into the next page, and the demand reservation of a freed MSHR, data cache
section, Stream prefetcher), same targets, ``make test-top_edge_perf_stream`` and
``make test-top_edge_perf_stream_fast``:

=============================== ============ ============
per timed line                  ``lat8``     ``fast``
=============================== ============ ============
cycles                          8.061        8.056
AXI read use (target 80 %)      99.2 %       99.2 %
read MSHRs busy (target 3.5)    3.848        2.732
line reads (misses, prefetches) 1.000        1.000
prefetch hits                   1.000        1.000
replays: MSHR busy              0            0
replays: line / no slot         0.004        0.003
replays: fill bank              0.001        0.001
second pass: cycles             8.076        8.092
presence probes                 1.005        1.005
installs                        1.002        1.003
=============================== ============ ============

Those figures are of the AXI crossing with two-flop pointer synchronizers. With its reset
handshake mode (three flops, one more destination edge per crossing, doc/biu.rst) the same
targets print: ``lat8`` 8.901 cycles per line, 89.8 % of the AXI read bandwidth, 3.982 read
MSHRs busy, 0.096 line and 0.190 fill-bank replays per line; ``fast`` 8.115 cycles, 98.5 %,
2.962 busy.

Every line was brought by a prefetch, and the page
crossing no longer costs cycles: the cache's stream continues into the next page in M mode, so
the LSU's next-page touch finds its line cached or in an MSHR and adds no line read (1.000 line
reads per line). The two mechanisms overlap in M mode; the figure of each alone on this tree
was not measured (each needs a build with the other disabled), so both stay: the touch also
serves S- and U-mode loads with translation off, which the cache's continuation (M mode only)
does not. The demand reservation changed no
figure of these runs (the same 8.061 and 8.056 cycles per line before it): no load was refused
for want of an MSHR (0 replays with that cause).

Reference-model rules
---------------------

A transaction-level model of the LSU with its cache sees, per op in program order:

* a load returns the bytes of memory as written by every older store in program order (the
  cache and forwarding are invisible), sign- or zero-extended, NaN-boxed for a 4-byte FP load;
* ordering replays: a store whose address resolves replays the oldest younger load that has
  executed with an overlapping byte without having seen the store (executed flag above); which
  loads execute speculatively depends on timing and on the load-wait predictor, so a model
  checks the rule (every replay names such a load, no such load commits without a replay), not
  a count;
* a store writes memory after it commits, in program order; an SC writes only with a valid
  reservation at its address (set by the last LR, cleared by every SC, kept across traps); an
  AMO reads and writes atomically at the head;
* exceptions as above, with ``tval`` the virtual address; a fill error is an access fault of
  every load whose data was in an erroring beat and of every store, SC or AMO that needed the
  line at its probe; a refill error at the drain of a committed store drops that store (memory
  keeps its old bytes) and reports its address;
* device accesses happen once each, in program order, after every older store;
* observable timing: a first-pass load that hits has its value on bus 3 three cycles after M1;
  ``hit`` at M3 exactly then; every other value is preceded by a wakeup two cycles before it.

Assertions
----------

Bound checkers in ``dv/assertions/lsu`` (``wk_lsu_bind.sv``):

* ``wk_lsu_lq_sva``: occupancy within the size, free count, allocations exactly at the tail in
  slot order and never beyond the free count, commits only of ``DONE`` entries, mispredict
  pointer within the allocated range, every state legal.
* ``wk_lsu_sq_sva``: head <= drain <= commit <= tail, free count, allocations at the tail,
  commits only of completed entries, pops only of committed and written entries, store writes
  reach the cache in program order, mispredict pointer in [commit, tail].
* ``wk_lsu_sva``: the device request held until accepted (unless a flush withdraws it) and one
  device access outstanding; a wakeup followed two cycles later by the bus 3 write of its
  register and a ``load_spec`` hit one cycle later, unless a flush or mispredict intervenes;
  at most one cache-access source taken per cycle; control outputs never unknown; the D-cache
  clean request rises only with no committed store in the SQ and is held until the cache's
  done; a device request is presented only with no committed store in the SQ; no flush comes
  while an atomic's cache access is in M2 (its kill would not reach the cache).
* ``wk_lsu_viol_sva`` (store-address search): at most one SQ address write per cycle; a search
  exactly in the cycle after the address write of a store that survived M2 without an
  exception, and never otherwise; no first-pass LQ write in a search cycle; the replay request
  one cycle after a search that found a victim, never without one, and never in a flush cycle;
  at a request the victim's LQ entry is allocated, executed, younger than the store and
  overlapping it, and the store's SQ entry is not committed; no older entry than the victim
  meets the violation condition; the predictor trains exactly at a request.
* ``wk_lsu_sq_sva`` also: a drop happens only at the drain pointer's entry, waiting for the
  erroring MSHR, and its bus-error report follows one cycle later with the entry's address.

Unit test
---------

``dv/unit/lsu`` (``make test-lsu_edge`` on edge-application, seed 11, and ``make
test-lsu_sensor`` on sensor-gateway, seed 12; random initial state; the bound checkers of
``dv/assertions/lsu`` and ``dv/assertions/dcache`` on): ``wk_lsu`` with the real ``wk_dcache``,
connected by name at their ports only, and a transaction-level reference model of the LQ/SQ
rules of this section, written from the specification. The test reads no signal inside the
design.

========================== ======================================================================
file                       contents
========================== ======================================================================
``tb_lsu.sv``              top: clock, reset, ``wk_lsu`` and ``wk_dcache``, the models below, the
                           port trace (``+trace_from=`` / ``+trace_to=``), the time limit
``lsu_tb_core.sv``         core model and stimulus: dispatch by the LSU's tails and free counts, the
                           memory and store-data ports, branches, a ROB, fences, the directed
                           sequences; value checks at commit; the mechanism counts
``lsu_tb_core_step.svh``   the core model's clock step (outputs taken, inputs decided)
``lsu_tb_ref.sv``          reference model of the LQ/SQ rules (class ``lsu_tb_ref``)
``lsu_tb_pkg.sv``          address map, translated windows, program-order and drained memories
``lsu_tb_dtlb.sv``         DTLB model: Bare translation and the translated windows
``lsu_tb_mem.sv``          line, write-back and device memory behind the cache's bus side
``lsu_tb_cov.sv``          covergroups
``test.mk``                the two runs and the covergroup listing of each
========================== ======================================================================

What the reference model holds. Every memory op in program order (its virtual and physical address,
bytes, whether an address exception is known at M2, the load-wait predictor index of its PC, its
store data), and from the ports: the cycle of its first pass in M1, the DTLB answer at M2 (of the
first pass, and of every translating replay: a store's is matched to the oldest waiting store with
its virtual address and size), its completion, its kill, its commit, and for a store the cycle its
bytes were written into the cache (``dc_lsu_done_o``) or dropped (``lsu_csr_buserr_valid_o``). The
memories are the program-order image (committed stores, SCs and AMOs) and the drained image (the
cache writes in the order the cache reports them). From these it decides:

* **Load values.** At commit, the bytes of the program-order memory, sign- or zero-extended,
  NaN-boxed for an FP word; the same value on bus 3. Exceptions and ``tval`` from the address
  map: misaligned, then page faults of the windows, then access faults (bits above 55, the PMP
  window, atomics to device memory), then fill errors (every beat of the error lines, one beat
  of the part-error line, the whole line for a store or AMO).
* **Partial-overlap stall.** For a committed load, the youngest older store that overlaps it
  (from the committed stores byte by byte): if it does not cover the load, the load's completion
  must come after that store's cache write. Each committed load is classified for coverage:
  cache, forwarded from an uncommitted store, forwarded from a committed store not yet written,
  covered by a store written while it waited, stalled.
* **Ordering violations.** A store whose first pass is in M1 in cycle *t* searches in *t+2* and
  requests in *t+3* (`Memory-ordering violations`_). The model evaluates that cycle from the
  loads' state up to *t+2*. A load *must* be named (the oldest such load, or an older one that
  is allowed) when it is younger than the store, overlaps it, has completed with a value by
  *t+2*, is alive, and no store between the two overlaps it: it has executed without seeing the
  store and cannot have forwarded from a younger store. A load *may* be named when it is younger,
  overlapping, alive in *t+2* (killed in *t+3* allowed), had its first pass before *t*, and no
  store between the two that resolved before the load's first pass covers it (such a store made
  every pass of the load forward from it or wait for it). The spec's executed flag lies between
  the two sets (a load waiting for its fill is executed; one that waited for a store is not), so
  every request that names an allowed load is legal. No request may come when the store was
  killed or flushed by *t+2*, faulted at M2, or missed in the DTLB; a request is optional when a
  flush or the store's kill falls in *t+3*. ``lsu_evt_order_replay_o`` must mark exactly the
  ordering requests.
* **DTLB waits.** A load or store whose translating pass misses the DTLB waits: no replay
  request may name it, and it must still complete (the core model's commit watchdog catches an
  op that waits for ever). A store's address resolves in the M1 cycle of its translating pass
  that hits (its first pass, or its address replay), and that cycle is the *t* of its search
  above; an older store that waits has no address for the load-wait predictor rule. A load that
  waits keeps its first pass as the start of its life for the ordering sets (it may be named from
  then on; it must be named only once it has completed). An atomic whose first pass misses must
  be named in *t+3* on the replay port, never complete, and is flushed from the head
  (``FLUSH_REPLAY``).
* **Load-wait predictor.** A request trains the victim's index (cycle of the request). A load
  whose index was trained before its first pass, with ``wkctrl.LOAD_WAIT`` on since at least two
  cycles before it and no periodic clear (every 16,384 cycles from reset, taken with a slack of
  16 cycles) in between, must not complete before every older store's address has resolved
  (first pass at least four cycles before the completion), and must never be a victim.
* **Drain.** Every cache write of a store (``dc_lsu_done_o``, not atomic) must be the next
  committed cacheable store in commit order, by SQ index, and its written double word must equal
  the drained image after that store; every atomic write must come with an SC or AMO at the ROB
  head, no committed store left, and its word must equal the drained image after the SC data or
  the AMO result. A drop must be the next store to drain, expected by the directed sequence,
  at its physical address. ``lsu_rob_sq_empty_o`` high with a store committed three cycles
  before and not written is an error; so is a device request with a committed store not
  written.
* **Memory image.** The line memory equals the program-order memory at every quiesce done pulse
  and after the final ``fence.i`` clean; the device memory at the end; the number of device
  accesses equals the committed device ops plus the faulting device accesses.

The core model also checks, as the bring-up test did: each completion once and only for a live
op, every bus 3 write announced by a ``load_spec`` hit one cycle or a wakeup two cycles before,
``load_spec`` only in the M3 cycle of a first pass, a first-pass hit on bus 3 exactly three
cycles after M1 (the measured load-to-use is printed), the tails and LQ free count, the trace
fields of the completions, SC results against the reservation (its physical address, set by
LR, cleared by every SC, kept across traps) and AMO results.

Stimulus (60,000 ops per run, about 150,000 cycles on edge-application and 500,000 on
sensor-gateway, a few seconds of simulation each):

* Loads of every size and sign, FP word loads, stores of every size, 1 % misaligned; addresses
  from eight hot double words, a pool of 6 tags by 4 sets by 8 double words, a 64 KiB region,
  the error lines, device registers with an error range, addresses with bits above 55, and the
  translated windows; a quarter of the loads read the bytes of one of the last eight stores;
  bursts, longer than the SQ, of byte stores into one double word each followed by a double-word
  load (partial overlaps with a full SQ).
* A quarter of the store addresses issue 20 to 80 cycles after dispatch (younger loads
  speculate past them), a quarter of the store data 20 to 60 cycles late; issue order random
  among ready ops.
* Branches (1 in 16 mispredicted, resolved in any order, killing by mask), trap flushes at
  faulting ops, interrupt flushes before non-LSU head ops, replay flushes.
* LR/SC (the SC at the reserved address, in the reserved line or elsewhere) and AMOs at the ROB
  head, ``sfence.vma``, fences with random predecessor and successor sets and ``fence.tso``:
  the ROB model lets a fence with PW and SR (not ``fence.tso``) commit only with
  ``lsu_rob_sq_empty_o``, every other fence at once.
* Quiesce cleans at random times, the final ``fence.i`` clean (half the time with a quiesce
  clean in the same cycle); ``wkctrl.LOAD_WAIT`` off for about a quarter of the run, in phases
  of 4,096 cycles; each load one of 16 PCs.
* DTLB (``lsu_tb_dtlb``): Bare translation; eight 4 KiB window pages at ``0x4000_0000``: three
  map to pool pages (odd ones with the other synonym index, so the same line is reached under
  two virtual indices), one to the error lines, one read-only (store page fault), one
  PMP-denied (access faults), and two that need walks, with the MMU's rules for them
  (doc/mmu.rst, Misses, A and D bits): one outstanding miss (a miss with none outstanding starts
  a walk of 2 to 30 cycles, a quarter of them 40 to 80; a miss while one is outstanding starts
  nothing), the answer event ``mmu_lsu_dtlb_wake_i`` the cycle after an answer, one walk in eight
  dropped by a generation advance instead of answering, and advances with no walk (one cycle in
  1,024). The page without access misses until its walk answers with a page fault, which the
  fault register then reports until it is cleared (by an advance, or one cycle in 256). The
  walked page misses until its walk fills it and is evicted one cycle in 256 (another walk's
  fill); its PTE has D clear until a store's walk that may set D (the store was the ROB head at
  its lookup) sets it (and clear again at half of the evictions: the PTE rewritten), and a
  younger store that hits the entry with D clear misses without a walk. The model counts walks,
  answers, fault answers, drops, advances with no walk, evictions and D waits; the test fails if
  any is zero.
* Memory (``lsu_tb_mem``): line reads with random ready and latency, WRAP beats critical first,
  MSHRs answered out of order; write-backs with random ready and response delay; device
  accesses with random latency; it checks the valid/ready rules and the ID use; a line can be
  armed to fail its next read once.

Directed sequences, at the start of each run (each after an empty ROB, with warmed lines):

* Two older stores resolving in consecutive cycles against younger loads that have completed,
  in four forms (different double words; the same double word with overlapping halves). Two
  store addresses never resolve in the same cycle: the AGU pipeline takes one op per cycle
  (`Memory-ordering violations`_), so consecutive cycles are the closest case.
* A younger load completing in the store's search cycle (load M1 one cycle before the store's)
  and in the cycle before (two cycles before), four forms.
* Fences: four stores, then ``fence r,rw``, ``fence w,w``, ``fence rw,rw`` or ``fence w,o``,
  then a load of a stored double word, a store, a device store and a device load. A fence
  that orders no store before a later access commits with committed stores still in the SQ
  (counted); the load must see the stores, the device accesses come after every older store.
* A load forwarded from a store whose line then fails to fill (identity map and the error
  window page): the store's trap must flush the load (counted when the load had completed with
  the forwarded value). This is the requirements' "forwarded store that later faults": a store
  whose address faults (misaligned, page fault, access fault) is *no match* from its M2, so no
  load forwards from it; the random stream has such stores and younger loads of their bytes.
* The drain refill error: a store gets its line, eight younger loads of the same set evict it
  while the ROB holds the store's commit, the line is armed to fail its next read, the store
  commits: it must be dropped at its drain, reported with its address, memory keeps its old
  bytes, and a later store to the line drains and a load reads both.
* A load dispatched into a full SQ (its ``sq_ptr`` is SQ_ENTRIES past the oldest store) that
  completes before the oldest store's late address resolves: the oldest store must name it.
* Every LQ entry waiting for its translation: a store to the walked page (its address issued 30
  cycles late) and then LQ_ENTRIES loads of the page in consecutive cycles, the first accesses
  to it in the run (its first walk): the loads fill the LQ waiting, and one of them reads the
  store's bytes, whose address resolves only after its own translating pass.

Coverage. Covergroups (``lsu_tb_cov``, ``--coverage-user``): load source by size and by map, load
kind, replay kind (ordering with a completed victim, with an executed one, with one killed in the
request cycle, DTLB miss), stores by size and map and dropped, fences by strength and SQ state. The
run writes ``coverage.dat`` in its build folder and ``test.mk`` lists the bins with
``dv/coverage/wk_cov_report.py``. The test itself fails unless every mechanism count is non-zero:
ordering requests, loads and stores that waited for their translation (and of those: completed,
completed with a page fault, killed while waiting), translating replays that missed again, store
addresses resolved by an address replay, certain victims, requests in consecutive cycles, victims
completed in the search cycle, loads held by the trained predictor, forwards (also from committed
stores), partial-overlap stalls, drops, forwarded loads flushed by their store's trap, early and
waiting fences, AMOs, SC successes and failures, window accesses, page faults, error beats,
fill-buffer hits, quiesce cleans, first-pass hits, replay flushes (ordering). The DTLB replay count
and the DTLB-miss replay bin are now those of atomics only, which the stimulus keeps out of the
translated windows: both are printed, neither is required.

Results (``make test-lsu_edge test-lsu_sensor``): both pass. The first runs found one
difference from the specification, the same in every case: the store-address search did not
find a younger load whose ``sq_ptr`` is SQ_ENTRIES entries past the store's pointer (a load
dispatched while the SQ was full, the store being the oldest SQ entry), so the load kept the
value it read before the store and committed it (edge-application seed 11 at cycles 1279 and
1395, sensor-gateway seed 12 in the directed sequence and three times in the random stream).
The age compare of two ring pointers treated a distance of a full ring as "not older"; a full
ring is a real distance for a load's ``sq_ptr`` and for the SQ head against a waiting load's
store pointer (`Queues`_). With the DTLB waits (`DTLB miss`_), edge-application seed 11 runs
60,000 ops in 158,715 cycles: 18,862 commits, 318 ordering requests (259 searches with a certain
victim, 7 requests in consecutive cycles, 13 victims completed in the search cycle), 309 loads and
stores that waited for their translation (201 completed, 104 of them with a page fault from the
fault register, 103 killed while waiting), 139 translating replays that missed again, 89 store
addresses resolved by an address replay, 460 forwards (133 from committed stores), 1,650
partial-overlap stalls, 10,343 loads held by the trained predictor, 6,066 stores drained and 2
dropped, 34 forwarded loads flushed by their store's trap, 27 quiesce cleans and a load-to-use of
3 cycles on a hit; its DTLB model made 345 walks (301 answers, 133 of them faults, 44 dropped by
a generation advance), 125 advances with no walk, 142 evictions and 46 D waits. 58 of its 60
covergroup bins are hit: not the DTLB-miss replay bin (now of atomics only) and not the ordering
replay of a victim killed in the request cycle. Sensor-gateway seed 12 passes: 60,000 ops in
523,296 cycles, 27,246 commits, 223 ordering requests, 343 DTLB waits (271 completed, 140 with a
page fault, 68 killed), 133 replays that missed again, 108 store addresses from an address
replay, 40 D waits of its DTLB model; 58 of 60 bins (the same two missing). The run takes a
few seconds of simulation after a build of 8 to 15 minutes on a loaded machine (about 95 s
idle). The seeds 3, 4, 5 (edge-application) and 6, 7, 8 (sensor-gateway) once run by hand
were not run again with the DTLB waits.

Load-pipe slot accounting (``lsu_tb_core``, from the ports): the LQ replays granted the cache
(a ``DC_LOAD`` in a cycle without an issued op that is no LR, or in a cycle whose issued load is
parked, and not a next-page touch) must equal the sum of the replay events 23 to 27 over the
run; a ``DC_LOAD`` answered ``DC_RETRY`` is counted as a bank preemption or not by the
cache's preemption flag (printed); parked loads and touches are counted. The test fails if any
replay cause of events 23, 24, 26 and 27, the parks or the touches are zero. The stimulus has an ascending line stream of one load per line over lines
58 to 63 of a page of the 64 KiB region one op in 250, for the touch. The checkers add: a load
waiting for a free MSHR leaves that wait at the edge after the cache reports one
(``wk_lsu_lq_sva``); a touch only with loads untranslated, a park only with the LQ replay
taking the slot (``wk_lsu_sva``). Measured on the LSU's own tree, before the merge with the
D-cache's presence check and the removal of the LQ's MSHR-free wait (``make test-lsu_edge
test-lsu_sensor``, both pass there): edge-application 18,762 replays
(MSHR 5,127, line 1,147, bank 918, DTLB 141, store 11,429), 8 loads waiting for an MSHR's free,
1,610 bank retries, 432 parked loads, 214 touches; sensor-gateway 27,849 replays, 3 MSHR-free
waits, 265 parked loads, 1,658 touches.

Two planted one-line faults, each on a copy of the RTL, run on edge-application seed 11:
the load-wait predictor's read forced to zero (``rd_wait_o`` of ``wk_lsu_lwp``) is caught at
cycle 1600 by the predictor rule (a load whose PC was trained at cycle 1499 completed before an
older store's address); the partial-overlap stall removed (a partial match in
``wk_lsu_sq_search`` taken as a cover) is caught at cycle 2308 by the stall rule and by the
load value (0xb800000000000000 for 0xb81693e860fb7ef5). Both runs were made before the
full-SQ fix.

Not modelled: the replay flush re-fetches nothing (the flushed ops are gone and new random
ops follow); interrupts are only flushes before non-LSU head ops; ``sfence.vma`` is only
completed, not checked at the MMU port; reset under traffic is not applied; priv is M only.

Top-level programs
------------------

The programs of the test plan that target this unit, run on both configurations against the
Spike scoreboard (``make test-top_<cfg>_<program>``):

* ``lsu_order_replay``: 64 iterations of a store whose address waits for a divide and a younger
  load of the same double word. Ordering replays counted by mhpmcounter3 (event 10): 1 with the
  load-wait predictor on, 64 with it off, on edge-application and on sensor-gateway.
* ``lsu_fwd_fault``: four forms of a load forwarded from (or speculating past) a store into the
  SLVERR window, on eight lines; the store's trap flushes the load every time.
* ``lsu_store_err``: a store dropped at its drain after a transient refill error; wkbuserr,
  wkbuserraddr and the interrupt level are checked, and later stores drain.
* ``rand_alias_1``: the random aliasing stream (late store addresses over 128 bytes).
* ``perf_ptrchase`` keeps the load-to-use of three cycles with the DTLB waits (3.000 on
  edge-application, 2.999 on sensor-gateway, the rounding of the two-run difference).
* ``mmu_thrash`` (edge-application, its fixed seed): 16,509 records retired in 32,334 core cycles
  with the DTLB misses replayed from the ROB, in 29,091 with the DTLB waits (10 % fewer; the
  program keeps ``menvcfg.ADUE`` clear); sensor-gateway: 16,521 records in 45,548 cycles before,
  16,519 in 42,687 with the waits (6 % fewer). ``mmu_ad`` (ADUE set: misses replay from the ROB)
  retires 13,228 records in 18,611 cycles on edge-application.

Known limitations
-----------------

* With ``menvcfg.ADUE`` set, every DTLB miss is still replayed from the ROB (a flush from the
  op, again while the walk has not answered): a walk may then write A or D, and a younger op
  that already executed is not otherwise made to see it. An LR, SC or AMO that misses is always
  replayed from the ROB (it is alone in the ROB). The unit test ties ``csr_lsu_adue_i`` low and
  keeps atomics out of the translated windows, so both ROB-replay cases are covered only by the
  top-level programs (``mmu_ad`` sets ADUE).
* A waiting load or store translates again after every DTLB answer event, not only after the
  answer for its own page (the DTLB does not say which page it answered); a replay that misses
  again costs a pipeline slot.
* A store completes only after its line is present (write-allocate at the address), which
  makes a store miss hold the ROB head like a load miss.
* An SC at the reserved address after a trap (with no SC between) succeeds, as in the
  co-simulation reference; standalone Spike fails it. A program with that sequence retires
  differently from standalone ``spike --log-commits``; no test program has it (the random
  programs put each SC right after its LR).
* A committed store whose refill fails at the drain is dropped (imprecise, reported in
  ``wkbuserr``); a load that forwarded from it keeps the forwarded value.
* The store-address search was timed alone (above), not inside the LSU; the predictor read
  in M1 was not timed after synthesis (its budget above is an argument from the gate depth).
* The next-page touch works only with loads untranslated and for ascending streams; it is the
  lowest-priority op of M1, so on ``perf_stream`` it still leaves about 45 cycles per page
  crossing (it waits for an idle M1 cycle and for a free MSHR). Letting it park an issued load,
  as a replay of the LQ head does, is not built.
* Only a replay of the LQ head parks an issued load; a younger replay still waits for a cycle
  without an issued op.
