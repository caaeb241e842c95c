L1-BTB prefetcher
=================

The L1-BTB prefetcher (``rtl/btbpf``, top ``wk_btbpf``) moves BTB entries from the L2-BTB
into a prefetch buffer ahead of demand, along the path a branch did not take. It implements
the metadata-free scheme of "Prefetching for Hierarchical Branch Target Buffers", sections V.B
to V.E and Table I, with this core's sizes. ``wk_core`` instantiates it beside ``wk_bpu`` on
the core clock; the prediction unit probes the buffer in P1, lends it the L2-BTB port and
sends it its triggers and its L1-BTB writes. All sizes are parameters that default from
``wk_cfg_pkg`` and are checked at elaboration.

.. contents::
   :local:

Parts and sizes
---------------

==================== ============== ================================================== ==================
part                 edge / sensor  holds                                              file
==================== ============== ================================================== ==================
trigger generator    --             trigger register (T1), candidate register (T2)     ``wk_btbpf_trig``
chain table          4 / 2 slots    per slot: valid, lap bit, counter                  ``wk_btbpf_chain``
prefetch queue       8 / 4 entries  block start PC[63:1], compressed tag, chain tag,   ``wk_btbpf_pfq``
                                    suppression index and valid
prefetch engine      --             filter stage E1, issue register E2, two in-flight  ``wk_btbpf_engine``
                                    stages R1 and R2, the L3-BTB read slot X3 (edge),
                                    generation count
suppression table    256 / 64       2-bit counters, aging pointer and interval count,  ``wk_btbpf_supp``
                                    the pending write (the departures with their
                                    indices, the aging step)
L1-BTB shadow tags   64 / 16        valid and compressed tag per L1-BTB set and way    ``wk_btbpf_shadow_l1``
PB shadow tags       16 / 4         valid and compressed tag per PB entry              ``wk_btbpf_shadow_pb``
prefetch buffer (PB) 16 / 4 entries valid, arrived, drop, used, tag PC[63:1], BTB      ``wk_btbpf_pfb``
                                    data, L2 way and its valid bit, suppression index
                                    and valid; fully associative, true LRU
==================== ============== ================================================== ==================

Parameters of ``wk_btbpf``: ``PFQ_ENTRIES``, ``PFB_ENTRIES``, ``CHAIN_SLOTS`` (M),
``CHAIN_DEPTH`` (N = 6), ``L1BTB_ENTRIES``, ``L1BTB_WAYS``, ``L3BTB_ENTRIES`` (0: no L3-BTB,
no X3 slot), ``SUPP_ENTRIES`` (256 / 64) and ``SUPP_DECAY`` (64 cycles in both), from
``wk_cfg_pkg``. Checked: ``SUPP_ENTRIES`` a power of two from 16 to 1024, ``SUPP_DECAY`` from
1 to 65535, ``PFQ_ENTRIES``,
``PFB_ENTRIES`` and ``CHAIN_SLOTS`` powers of two, ``PFQ_ENTRIES`` >= 3, ``PFB_ENTRIES`` >= 4,
``CHAIN_SLOTS`` >= 2, ``CHAIN_DEPTH`` from 1 to 7, ``PFB_ENTRIES``, ``L1BTB_WAYS`` and the
L2-BTB ways equal to the values of ``wk_cfg_pkg`` that size the interface types.

Definitions
-----------

* A **block** is identified by its start PC ``S``; every structure of the prefetcher is keyed
  by ``S[63:1]``. ``hi(S) = S[63:5]``.
* **Compressed tag** ``ctag(S)``: 10 bits, the XOR of the seven 10-bit fields of ``S[63:1]``
  taken from bit 1 upward (``S[10:1]``, ``S[20:11]``, ..., ``S[60:51]``, and ``S[63:61]``
  zero-extended). Two different blocks can share a compressed tag: a false match only cancels
  or suppresses a prefetch, never changes a prediction.
* **Fall-through** of a block with branch ``e`` at ``br_pc = {hi(S), e.br_off, 1'b0}``:
  for a call (``BR_CALL``, ``BR_ICALL``) the return address ``br_pc + (e.br_rvc ? 2 : 4)``
  (the block that starts after the return); for every other type the next 32-byte boundary
  ``{hi(S) + 1, 5'b0}`` (a not-taken conditional does not end its block, so the next block
  the prediction unit looks up starts there).
* **Target** of an entry: ``{e.target, 1'b0}`` (the BTB target, also for indirect calls and
  jumps).

Triggers and prefetch addresses
-------------------------------

The prediction unit sends at most one **initial trigger** per cycle
(``bpu_pf_trig_i``, ``wk_bpu_pf_trig_t``: block ``pc``, entry ``data``, predicted direction
``taken``, and ``biased``: the counter that gave the direction is saturated, see
`Bias-aware suppression`_):

* from P4, for every block whose entry came at P4 (an L2-BTB demand hit or a reserved PB entry
  the block waited for, see `Prefetch buffer and demand`_), with the final P4 direction (the
  bimodal counter carried from P1 in this release; the TAGE direction once it drives P4);
* else from P2, for a block that hit an arrived PB entry in P1, with the P1 (bimodal)
  direction;
* with an L3-BTB, from P5 before both, for every block whose entry came from the L3-BTB at
  P5, with the P5 direction (the bimodal counter carried from P1); the P4 and P2 triggers of
  such a cycle are dropped.

In every case the direction comes from the block's bimodal counter read in P1 (a block that
misses the L1-BTB has no TAGE lookup, and a buffer hit is not looked up either), so
``biased`` = that counter is 0 or 3.

Neither is sent in a cycle with an external redirect, nor for a P2 block killed by an override.
A **chain trigger** is a fill of the prefetch buffer (an L2-BTB or L3-BTB hit answering a
prefetch of the current generation, not marked to be dropped), with the chain tag, the
suppression index and its valid bit of its request. With the control bit
``WKCTRL.BTB_PREFETCH`` clear, no trigger of either kind is accepted.

Addresses (Table I of the reference):

================================ ============================================ =====================
branch of the entry              initial trigger                              chain trigger
================================ ============================================ =====================
``BR_COND``, ``alt`` set         the direction not predicted: fall-through    target, then
                                 when ``taken``, target when not               fall-through
``BR_COND``, ``alt`` clear       none                                         target
``BR_CALL``, ``BR_ICALL``        fall-through (the return address)            target
``BR_JUMP``, ``BR_IJUMP``        none                                         target
``BR_RET``, ``BR_NONE``          none                                         none
================================ ============================================ =====================

An initial trigger that yields an address allocates a chain (below); one that yields none
changes nothing. A chain trigger yields addresses only if its chain is alive (below). An
initial trigger dropped by suppression (`Bias-aware suppression`_, decided in T1) allocates
nothing and yields nothing. Every candidate carries the suppression index ``sidx`` and its
valid bit ``sval`` of the initial trigger that started its chain: an initial trigger's own
(``sval`` = its entry is ``BR_COND``), a chain trigger's from its request.

Trigger pipeline
~~~~~~~~~~~~~~~~

* **T1** (registers): the initial trigger of the previous cycle and the chain trigger (fill) of
  the previous cycle. In T1 the addresses are formed (a 59-bit increment of ``hi`` or the 5-bit
  return-address add, and the target), the chain table is consulted and updated, and up to
  three candidates are registered into T2 in this order: the chain trigger's target, the chain
  trigger's fall-through, the initial trigger's address.
* **T2** (registers): the candidates with their chain tags and compressed tags. In T2 each
  candidate is dropped when its compressed tag equals that of a valid queue entry, of the E2
  issue register, of a valid PB shadow entry (reserved or arrived), or of an earlier candidate
  of the same cycle (**duplicate suppression**). The survivors are written into the queue in
  candidate order at the end of T2, as many as there are free entries at the start of the cycle
  (a read in the same cycle does not make room); the rest are dropped.

A trigger that reaches T1 in cycle *t* has its addresses in the queue from *t + 2*.

Chain table
-----------

``CHAIN_SLOTS`` (M) slots, each ``valid``, a lap bit and a 3-bit counter; one register
``last_tag`` (``log2(2M)`` bits, reset to ``2M - 1``). A **chain tag** ``c`` lies in
``[0, 2M)``; its slot is ``c mod M`` (the low bits) and its lap bit ``c / M`` (the top bit).

* **Allocation** (an initial trigger in T1 that yields an address): ``c = (last_tag + 1) mod
  2M``; ``last_tag = c``; slot ``c mod M`` gets ``valid = 1``, lap ``c / M`` and counter
  ``CHAIN_DEPTH``, whatever chain it held before (that chain has ended: its later chain
  triggers find another lap bit). The trigger's address is queued with tag ``c``. Consecutive
  initial triggers thus take the slots round-robin.
* **Chain trigger** with tag ``c`` in T1: the chain is **alive** when slot ``c mod M`` is valid,
  its lap bit is ``c / M`` and its counter is non-zero. The trigger's addresses are queued with
  tag ``c``, and the counter is decremented when there is at least one (a return's fill yields
  none and leaves the chain's depth to its other branches); a trigger of a chain that is not
  alive queues nothing.
* Both read the table as it was at the start of the cycle. An allocation and a decrement of the
  same slot in one cycle: the allocation wins.
* ``fence.i`` clears every ``valid`` bit and sets ``last_tag`` to ``2M - 1``.

So a chain yields at most ``1 + CHAIN_DEPTH`` generations of prefetches (the initial address,
then up to ``CHAIN_DEPTH`` chain triggers of one or two addresses each) and ends early when a
prefetch is cancelled by the filter, misses the L2-BTB, reaches a return, or its slot is
reallocated. The reference gives both round-robin allocation with tags advancing as
``(previous + 1) mod 2M`` and the index ``tag / 2``; the two agree only for M = 2, and with the
index ``tag / 2`` two consecutive chains would share a slot, the second ending the first at
once. This design keeps the tag sequence and the round-robin allocation and indexes by the low
bits, as the reference's own storage estimate (the upper bits of the chain ID are the stored
tag) does.

Prefetch queue
--------------

A FIFO of ``PFQ_ENTRIES`` entries of ``{pc[63:1], ctag, chain tag, sidx, sval}``, flops, up to three
writes (T2) and one read (E1) per cycle; a write into a full queue is dropped. The head is
the oldest entry. ``fence.i`` empties it. The compressed tags of all valid entries are
compared with the T2 candidates (duplicate suppression).

Prefetch engine
---------------

* **E1** (the queue head): the head is taken when E2 is empty or is granted in this cycle.
  It is **cancelled** (taken and dropped; its chain ends there) when its compressed tag matches
  a valid way of the L1-BTB shadow in the head's L1-BTB set ``fold(S)``, a valid PB shadow
  entry, or the E2 register; otherwise it moves into E2.
* **E2** (issue register): requests the L2-BTB port (``pf_bpu_l2_req_o``) while valid. The
  request and its address hold until granted (a ``fence.i`` drops it). A PB victim always
  exists: an entry is reserved only from its grant to its answer (R1, R2, and X3 below), so at
  most three are reserved, and the buffer has at least four. In the grant cycle (``bpu_pf_l2_gnt_i``) the engine **reserves** the PB
  victim (see below) for the block: the entry becomes valid, not arrived, with the block's tag,
  and the PB shadow entry gets the compressed tag, at the end of that cycle, before the RAM
  has been read. ``EVT_BTB_PF_ISSUE`` counts every grant.
* **R1, R2** (in flight): PB index, chain tag and generation of the read, one stage per cycle.
  The L2-BTB answers two cycles after the grant (``bpu_pf_l2_rsp_i``: hit, way, data), with the
  same partial-tag and offset rule as a demand lookup. In R2:

  * generation changed (a ``fence.i`` since the grant): dropped, nothing is written;
  * the entry is marked to be dropped (an L1-BTB write of the block since the reservation,
    `Prefetch buffer and demand`_): freed whatever the answer, no chain trigger;
  * hit: the reserved entry is **filled** (arrived, data, L2 way with ``l2_valid`` = 1) and a
    chain trigger with the request's chain tag, ``sidx`` and ``sval`` goes to T1;
  * miss, with an L3-BTB enabled (``L3BTB_ENTRIES`` > 0 and ``csr_l3_enable_i``) and the X3
    slot free at the start of the cycle: the entry **stays reserved** and the read moves into
    X3 (PB index, chain tag, ``sidx``, ``sval``, block PC, generation);
  * miss otherwise: the reservation is freed (entry and shadow entry invalid); the chain ends.

* **X3** (L3-BTB read slot, only with an L3-BTB): one read at a time, from the cycle after its
  R2 until its answer. It requests the L3-BTB port (``pf_bpu_l3_req_o``, from the register,
  held until ``bpu_pf_l3_gnt_i``); the answer (``bpu_pf_l3_rsp_i``: hit, data) arrives three
  cycles after the grant, and is applied as in R2: generation changed: dropped; marked to be
  dropped: freed, no trigger; hit: filled with ``l2_valid`` = 0 (the entry has no L2-BTB copy
  to hint at), chain trigger, ``EVT_L3BTB_PF_HIT``; miss: freed, the chain ends. A fence.i
  withdraws a request not yet granted and frees the slot; a granted read keeps the slot until
  its answer, which the generation drops. One read at a time keeps the reserved entries at
  three at most (R1, R2, X3); a second L2-BTB miss while X3 is busy is freed (its chain ends).
  A fill in R2 and one in X3 in the same cycle are both written (different entries); the chain
  trigger of R2 wins and X3's is dropped (the register of T1 takes one fill a cycle).

A request granted in cycle *g* thus has its entry arrived from *g + 3* when the L2-BTB hits;
when it misses and the L3-BTB read is granted at once (*g + 3*), from *g + 7*.

Shadow tag arrays
~~~~~~~~~~~~~~~~~

The L1-BTB shadow has the L1-BTB's sets and ways. The prediction unit sends every L1-BTB write
of its U stage in the cycle it happens (``bpu_pf_l1_wr_i``: block ``pc`` and the one-hot way
written); the shadow writes ``valid = 1`` and ``ctag(pc)`` into set ``fold(pc)``, that way, at
the same edge. The PB shadow has the PB's entries and is written at the same edges as the PB
with every reservation (valid, compressed tag) and every free or invalidation (invalid). The
copies carry the way or entry that the real array chose with each write, instead of a second
copy of its replacement state, so their contents equal the real arrays' tags (compressed) at
every edge and they never miss an entry that is present. Neither is cleared by ``fence.i``
except that the PB shadow follows the PB.

Prefetch buffer and demand
--------------------------

Each entry: ``valid``, ``arrived`` (``valid && !arrived`` is *reserved*), ``drop``
(reserved and to be dropped at its answer), ``used`` (a demand lookup used it), ``tag`` =
``S[63:1]``, the BTB data ``wk_bpu_btb_data_t``, the L2-BTB way it was read from with its
valid bit ``l2_valid``, and ``sidx``, ``sval`` of its request. A reservation writes ``drop`` =
0, ``used`` = 0 and the request's ``sidx``, ``sval``. No two
valid entries have the same tag (reservations are filtered through the PB shadow). Reset:
every entry invalid, LRU order entry 0 oldest to entry ``PFB_ENTRIES - 1`` newest.

**Replacement**: true LRU over all entries (an order matrix of ``n (n - 1) / 2`` bits). An entry
becomes the newest when it is reserved and when a P1 probe hits it (arrived or reserved). The
victim of a reservation is the lowest-numbered invalid entry, else the least recently used
arrived entry; reserved entries are never victims.

**P1 probe** (``bpu_pf_probe_pc_i`` = the P1 PC, answer ``pf_bpu_probe_o``,
``wk_bpu_pf_probe_t``, combinational, from the PB's registers): ``hit`` when an arrived entry's
tag equals ``pc[63:1]``, with its data, L2 way, ``l2_valid`` and index; ``pend`` when a
reserved entry's tag matches, with its index. A probe ``hit`` sets the entry's ``used`` bit at
the edge, as does a P3 check ``hit``. In the prediction unit:

* L1-BTB hit: the L1-BTB entry is used, the probe is ignored.
* L1-BTB miss, probe ``hit``: P1 predicts with the PB entry exactly as with an L1-BTB entry
  (no bubble) and no L2-BTB lookup is made. In P2, when the block is not killed, the entry is
  **promoted**: a ``WRITE`` into the L1-BTB with the PB's L2 way as hint when ``l2_valid``
  (else without hint) (priority below the P5 and P4 copies, above training; when a resteer
  correction or a copy takes the U stage in that cycle it waits in the prediction unit's copy
  queue and is written in a later cycle), whose victim goes to the L2-BTB as usual; ``EVT_PFB_HIT`` is counted; the block
  is an initial trigger from P2 (above).
* L1-BTB miss, probe ``pend``: the block **waits** for the reserved entry instead of reading
  the L2-BTB. In P3 it checks the entry (``bpu_pf_chk_i``: index and block PC; answer
  ``pf_bpu_chk_o``: ``hit`` when that entry is arrived and its tag matches, with data and
  way). The reservation was visible in P1 at cycle *t*, so the read was granted by *t - 1* and
  the entry arrived by *t + 2*, the block's P3, unless its L2-BTB read missed and it went on
  to the L3-BTB. A hit is registered and used in P4 exactly as an L2-BTB hit (correction,
  override, copy into the L1-BTB with the hint when ``l2_valid``, initial trigger); a miss (the
  L2-BTB missed, the entry is still waiting for the L3-BTB, or it was replaced) is treated as
  an L2-BTB miss; with an L3-BTB such a block has made its own L3-BTB lookup in P2 and is
  served in P5 when that hits (Prediction unit section, L3-BTB).
* L1-BTB miss, neither: the block reads the L2-BTB as before.

**L1-BTB writes** invalidate the PB: an arrived entry whose tag equals the written block's is
made invalid at the same edge (promotion and the P4 copy free their entry this way; a block is
not kept in both). A reserved entry whose tag equals the written block's gets ``drop`` = 1 at
the same edge: its answer, L2-BTB or L3-BTB, frees it instead of filling it (no chain
trigger), so a copy read before the L1-BTB write can never be installed after it (the
L1-BTB's entry may be newer: a resteer correction, a training write or a demand copy). The
mark covers the two edge cases of the priority list below: a write of the block in the
reservation's own cycle sets ``drop`` with the reservation, and a write in the cycle of the
answer drops that answer (the fill does not win over it).

Per entry, per edge, in priority order: ``fence.i`` clear; reservation; fill or free; L1-BTB
write invalidation or drop mark. An arrived entry leaves the buffer *used* or *unused*
(``used`` as it was) when it is the victim of a reservation or is invalidated by an L1-BTB
write; a reservation whose answer (hit or miss) is freed by the ``drop`` bit is a drop
*unused*; a free on a miss without the mark and a fence.i clear are neither. The buffer has two fill
ports, one for the L2-BTB answer (R2) and one for the L3-BTB answer (X3); they never name one
entry. These are the suppression table's training events.

Bias-aware suppression
----------------------

A bidirectional conditional branch (``alt`` set) that the direction predictor calls strongly
biased rarely takes its other path, so the prefetches along that path are mostly evicted
unused: the overprefetch case of "Prefetching for Hierarchical Branch Target Buffers" (its
analysis of prefetch accuracy and overprefetch). The suppression table (``wk_btbpf_supp``)
learns, per triggering branch, whether its prefetches are used.

* **Table**: ``SUPP_ENTRIES`` 2-bit saturating counters (flops, reset 0) on the ungated clock
  (with the buffer, whose events train it).
* **Index** of a trigger with block ``pc`` and entry ``e``: the branch PC ``br_pc = {pc[63:5],
  e.br_off, 1'b0}``, SW = log2(``SUPP_ENTRIES``), ``sidx = br_pc[SW:1] ^ br_pc[2*SW:SW+1]``
  (edge-application: ``br_pc[8:1] ^ br_pc[16:9]``; sensor-gateway: ``br_pc[6:1] ^
  br_pc[12:7]``). ``sval`` = ``e.br_type == BR_COND``: only conditional triggers train and
  are suppressed (a call's return path is nearly always used).
* **Suppression test** in T1, for the registered initial trigger: it is **dropped** when
  ``csr_supp_enable_i`` (``WKCTRL.PF_SUPPRESS``), ``e.br_type == BR_COND``, ``biased`` and
  the counter at ``sidx`` is 3 (saturated), with every training write and aging step of the
  earlier cycles (Training latency below). A dropped trigger
  allocates no chain and queues nothing; ``EVT_PF_SUPPRESS`` (21) counts it when it would have
  yielded an address (``alt`` set).
* **Training**, from the buffer's events of the cycle (previous section), for entries with
  ``sval``: an entry that leaves *used* **untrains**: its counter becomes 0 (one demand use
  shows that the path is taken); an entry that leaves or is dropped *unused* **trains**: its
  counter + 1, saturating at 3. One table write per cycle: an untrain before a train, and among
  several of one kind the lowest buffer entry; the others of that cycle are lost (a counter
  is a hint). ``EVT_PFB_UNUSED`` (22) counts every cycle with at least one unused departure or
  drop, whatever ``sval``.
* **Training latency**: the departures of a cycle (used and unused, with ``sval``) and their
  indices are registered at the end of that cycle with the aging step of the cycle; the
  choice of the one write above and the counter write happen in the next cycle (S2). The T1
  read forwards that pending write (a pending train of the read counter saturates it when it
  is 2 or 3, a pending untrain clears it, a pending decrement leaves it below 3), so a read
  sees every event of the earlier cycles: an event in cycle t counts for a suppression test
  from t + 1, as if written at the end of its cycle.
* **Decay (aging)**: an interval counter counts cycles; every ``SUPP_DECAY`` cycles the counter
  at the aging pointer is decremented (saturating at 0) and the pointer advances by one,
  wrapping at ``SUPP_ENTRIES``: each counter loses one step every ``SUPP_ENTRIES x
  SUPP_DECAY`` cycles (16384 in edge-application, 4096 in sensor-gateway). A suppressed branch
  stops training its counter, so after one aging step its next trigger is prefetched again,
  and one more unused eviction saturates it again: the cost of the decay is one prefetch per
  branch per aging period; a branch whose behaviour changed is prefetched again within one
  period. When the training write of the cycle targets the aged counter, the training write
  wins and the decrement is skipped (the pointer still advances).
* ``fence.i`` does not clear the table (it learns branch behaviour, not code contents).
  ``WKCTRL.PF_SUPPRESS`` clear: no trigger is dropped; training and aging go on.

**Measuring** (``perf_region``, the region-transition kernel). On that kernel the suppression
drops almost no trigger. A trace of the program on edge-application (a monitor bound into the
prefetcher for the trace only, not kept: the suppression test of every initial trigger and
every training write) showed, in the run with suppression enabled, 814 initial triggers that
yield an address and none dropped (event 21: 0): of the 31 table indices that training wrote
during the trace, two reached 3, never at a biased trigger of their branch (a used departure
clears a counter, and the kernel's prefetches are used often enough that three unused
departures in a row are rare). With nothing dropped the prefetcher ran the same with
suppression on and off, so the 3.7-point difference of the earlier program,
which ran the two settings one after the other (on second, off third, after the run with the
prefetcher disabled), was the runs' positions: variants of the program (not kept) gave 50 %
and 57 % with the order swapped (off second, on third: on ahead by 7.0 points) and 51 % and
53 % with suppression on in both runs (2.4 points). The rule was therefore left as it is (a
stricter threshold, faster decay or another untraining rule cannot change a figure that no
suppression enters), and the program measures both settings interleaved instead: two-iteration
chunks in the order on, off, off, on, repeated, 16 iterations per setting, from one warm-up,
with the suppressed triggers of each setting printed (``doc/testplan_bpu.rst``). The
difference stays at the size of the measurement's noise: with 8 iterations per setting, chunks
of two gave 0.6 points and chunks of four 2.7 points; with 16, 0.2 and 0.8 points
(edge-application; 1 to 14 triggers suppressed in the chunks with suppression on). The chunk
boundaries (each chunk is one call of the kernel) cost misses that a single run has once: on
sensor-gateway (four buffer entries) the reduction is 24 % in chunks of two against 36 % and
33 % with the settings one after the other; on edge-application 52 % against 51 % and 54 %.

Timing: the T1 read is a ``SUPP_ENTRIES``:1 mux of 2 bits from flops (8 levels), indexed by an
XOR of the registered trigger (about 0.8 ns), in parallel with the address formation, into the
candidate valid bits (about 1.2 ns); the forwarding compares of the pending write run in
parallel with the mux. Training, first cycle: the buffer's departure vectors (from the
reservation victim and the L1-BTB write compare, about 1.0 ns) and the departing entries'
``sidx`` into the pending-write register; second cycle, from registers: two fixed-priority
grants, an AND-OR of the granted entry's ``sidx``, its decode to the counters and their 2-bit
update (about 0.8 ns). ``make synth-unit UNIT=wk_btbpf`` (edge-application, 1,000 ps port
budget): the L1-BTB write into the pending-write register +196.3 ps; the counters' worst
path, from that register, +1,643.7 ps.

Flush, fence.i and control
--------------------------

A mispredict, resteer, override or any other flush kind does not touch the prefetcher.
``fence.i`` (``rob_flush_i`` valid with kind ``FLUSH_FENCE_I``) at the end of its cycle empties
T1, T2, the queue, E2, every PB entry and the PB shadow, withdraws an X3 request not yet
granted, clears the chain table and advances the two-bit generation count; a read in R1, R2
or in flight in X3 keeps its old generation and is dropped at its answer, so no entry prefetched before the fence is installed after it (an entry it would have
filled was cleared, and may have been reserved again by a new request). The L1-BTB shadow is
not cleared (the L1-BTB is not).

``WKCTRL.BTB_PREFETCH`` (``csr_pf_enable_i``) clear: no trigger enters T1; what is already in
T1, T2, the queue and the engine completes; the buffer keeps serving demand.

Clock enable ``pf_pmu_busy_o``: high when a trigger arrives this cycle (initial trigger input
valid and enabled, or a fill in R2 or X3), or T1, T2, E2, R1, R2 or X3 holds anything, or the queue is not
empty, or a ``fence.i`` is in the cycle; low otherwise (also throughout idle). It rises in the
cycle a trigger arrives, before the edge that registers it. It is the enable of the trigger
generator, chain table, queue and engine. The prefetch buffer and the shadow arrays see every
P1 probe and L1-BTB write and stay on the ungated clock. ``wk_core`` carries the enable on
``btbpf_pmu_busy`` to the power controller, which gates ``clk_pf`` with it (``pmu.rst``).

L2-BTB port
-----------

``wk_bpu_l2btb`` arbitrates its single port each cycle (``PORT_WAIT`` = 4 cycles):

======== ===================================================================================
priority use of the port
======== ===================================================================================
1        initialization sweep after reset
2        write queue full: its oldest write (victims are never dropped)
3        a write whose head has waited ``PORT_WAIT`` cycles or more
4        a prefetch read that has waited ``PORT_WAIT`` cycles or more
5        the P2 demand lookup
6        the prefetch read
7        the oldest queued write
======== ===================================================================================

A demand lookup not made passes P3 and P4 without effect (as before). A P2 block that a P4
override kills in the same cycle does not request the port, so a chain of L1-BTB misses leaves
every fourth cycle to the prefetcher and the write queue. Wait counters count the
cycles a request (the write-queue head, the E2 request) is present and not granted, saturate
at ``PORT_WAIT`` and clear on grant. Bounds (asserted): a write waits at most ``PORT_WAIT`` + 1
cycles; a prefetch read at most ``PORT_WAIT`` + 2 cycles not counting cycles in which the write
queue is full (a full queue drains at one write per cycle and refills only at the victim rate,
so full cycles end unless a victim arrives every cycle).

Timing at 2.5 ns
----------------

* **P1 probe** (the critical addition): in parallel with the L1-BTB's set mux, compare and
  way select, each of the 16 entries compares its 63-bit registered tag with ``pc_p1``
  (XOR and a 63-input AND tree, 6 to 7 gate levels) and qualifies it with ``arrived``; the
  16-way one-hot AND-OR of data (4 to 5 levels) then equals the depth of the L1-BTB path (set
  mux 4 levels, compare 7 levels, 4-way select 2 levels). The merge into the prediction adds
  one AND-OR level (``l1_hit ? l1_data : pb_data``). ``pc_p1`` drives 16 more comparators:
  one more buffer level. Estimate: about 0.15 ns on the 1.8 ns P1 path, 1.95 ns, inside
  2.5 ns; the fallback (probe in P2, one bubble per covered miss) is not needed and not built.
  Not synthesized yet: this is an estimate with the budget of the architecture.
* P3 check: 16:1 mux of tag and data by a registered index, one 63-bit compare, into P4
  registers (about 1.0 ns).
* T1: a 59-bit increment from registers (about 0.7 ns) and the chain-table read, in parallel;
  candidate muxes into T2 (about 1.1 ns). T2: 10-bit compares against 8 + 1 + 16 + 2 tags
  (about 0.5 ns), free-entry count and the queue's write muxes (about 0.6 ns).
* E1: head mux, L1-BTB fold and 16:1 set mux of the shadow, four and sixteen 10-bit compares,
  the decision into E2 (about 1.2 ns).
* E2 request to the port: priority logic and the RAM address mux (as a demand lookup, about
  0.5 ns plus RAM setup). Grant to reservation: LRU victim (from registers, precomputed in the
  cycle) and the entry's write enables (about 0.6 ns from the grant).
* R2: the L2-BTB's P4 compare (about 1.2 ns) into the PB fill enables and the T1 register.
* Clock enable: initial-trigger valid (the P4 hit, about 1.2 ns) through an OR into the clock
  gate's enable (set-up before the edge).

Performance events
------------------

================================ ==========================================================
event                            counted when
================================ ==========================================================
``EVT_L1BTB_DEMAND_MISS`` (1)    a block that missed the L1-BTB and the arrived PB entries
                                 got its entry at P4 (own L2-BTB hit, or the reserved PB
                                 entry it waited for), in a cycle without external redirect
``EVT_PFB_HIT`` (2)              a P2 block, not killed, that hit an arrived PB entry in P1
``EVT_BTB_PF_ISSUE`` (14)        the prefetcher's L2-BTB read was granted
``EVT_L3BTB_PF_HIT`` (20)        a prefetch read of the current generation was answered by
                                 an L3-BTB hit that fills its entry (X3; not for an entry
                                 dropped by its mark)
``EVT_PF_SUPPRESS`` (21)         an initial trigger that yields an address was dropped by
                                 the suppression test (T1)
``EVT_PFB_UNUSED`` (22)          at least one PB entry left the buffer unused (reservation
                                 victim or L1-BTB write invalidation with ``used`` clear) or
                                 a reservation was dropped at its answer by its ``drop`` bit
================================ ==========================================================

The prediction unit registers the first two on ``bpu_evt_o``; the prefetcher registers the
others on ``pf_evt_o``; ``wk_core`` ORs them into the counter event vector. A *useless
prefetch* in the performance figures is an ``EVT_PFB_UNUSED`` count.

Interfaces
----------

Types in ``wk_bpu_pkg`` (so that the prediction unit compiles without the prefetcher):
``PF_IDX_W`` = log2(``PFB_ENTRIES``), ``PF_L2_WAY_W`` = log2(``L2BTB_WAYS``).

============================== ========================================================================
type                           fields
============================== ========================================================================
``wk_bpu_pf_trig_t``           ``valid``, ``pc`` (``wk_vaddr_t``), ``data`` (``wk_bpu_btb_data_t``),
                               ``taken``, ``biased``
``wk_bpu_pf_probe_t``          ``hit``, ``pend``, ``idx``, ``data``, ``l2_valid``, ``l2_way``
``wk_bpu_pf_chk_t``            ``valid``, ``idx``, ``pc``
``wk_bpu_pf_late_t``           ``hit``, ``data``, ``l2_valid``, ``l2_way``
``wk_bpu_pf_l1wr_t``           ``valid``, ``pc``, ``way`` (one-hot, ``L1BTB_WAYS`` bits)
``wk_bpu_pf_l2req_t``          ``valid``, ``pc``
``wk_bpu_pf_l2rsp_t``          ``valid``, ``hit``, ``way``, ``data``
============================== ========================================================================

============================= ===== ========================================================
port of ``wk_btbpf``          dir   meaning
============================= ===== ========================================================
``clk_i``, ``rst_ni``         in    core clock, asynchronous active-low reset
``csr_pf_enable_i``           in    ``WKCTRL.BTB_PREFETCH``
``csr_l3_enable_i``           in    ``WKCTRL.L3BTB`` (ignored without an L3-BTB)
``csr_supp_enable_i``         in    ``WKCTRL.PF_SUPPRESS``
``rob_flush_i``               in    ``wk_flush_t``; ``FLUSH_FENCE_I`` empties everything
``bpu_pf_probe_pc_i``         in    P1 PC
``pf_bpu_probe_o``            out   P1 probe answer (combinational from registers)
``bpu_pf_chk_i``              in    P3 check of a waited-for entry
``pf_bpu_chk_o``              out   its answer (combinational)
``bpu_pf_trig_i``             in    initial trigger (P4 or P2)
``bpu_pf_l1_wr_i``            in    every L1-BTB write, in its cycle
``pf_bpu_l2_req_o``           out   L2-BTB read request, held until granted (from a register)
``bpu_pf_l2_gnt_i``           in    granted in this cycle
``bpu_pf_l2_rsp_i``           in    answer, two cycles after the grant
``pf_bpu_l3_req_o``           out   L3-BTB read request (X3), held until granted
``bpu_pf_l3_gnt_i``           in    granted in this cycle
``bpu_pf_l3_rsp_i``           in    answer, three cycles after the grant
``pf_pmu_busy_o``             out   clock enable of the prefetcher's gated part
``pf_evt_o``                  out   ``wk_events_t``, registered; bits ``EVT_BTB_PF_ISSUE``,
                                    ``EVT_L3BTB_PF_HIT``, ``EVT_PF_SUPPRESS``,
                                    ``EVT_PFB_UNUSED``
============================= ===== ========================================================

The matching ports of ``wk_bpu`` carry the same types with the opposite directions
(``bpu_pf_probe_pc_o``, ``pf_bpu_probe_i``, ``bpu_pf_chk_o``, ``pf_bpu_chk_i``,
``bpu_pf_trig_o``, ``bpu_pf_l1_wr_o``, ``pf_bpu_l2_req_i``, ``bpu_pf_l2_gnt_o``,
``bpu_pf_l2_rsp_o``, ``pf_bpu_l3_req_i``, ``bpu_pf_l3_gnt_o``, ``bpu_pf_l3_rsp_o``). The inputs default to zero when left unconnected, so that a testbench
of the prediction unit alone sees a prefetcher that never hits, never waits and never reads.

Verification
------------

Bound checkers in ``dv/assertions/btbpf`` (list ``wk_btbpf_sva.f``, bound by
``wk_btbpf_bind.sv``, included in ``dv/assertions/wk_core_sva.f``): queue count within its size
and no write beyond it; no two valid queue entries with equal compressed tags; the L2 request
holds its address until granted; a grant only for a request; one reservation at most per edge,
into an entry that was not reserved; a fill or free only of a reserved entry; arrived implies
valid; the P1 probe's hit vector one-hot or zero; the reservation victim one-hot; no two valid
PB entries with equal tags; the clock enable high whenever any stage or the queue holds work;
after ``fence.i`` everything empty; at most three reserved entries; a ``drop`` bit only on a
reserved entry, and a dropped answer fills nothing and sends no chain trigger; X3 holds one
read, its request holds until granted and its answer comes three cycles after the grant;
a suppression-table write only from a training event or the aging step, at most one training
write per cycle; no trigger dropped with ``csr_supp_enable_i`` low. The L2 port checker
(``wk_bpu_l2btb_sva``) adds the arbitration rules, one port use per cycle and both wait
bounds; the L3 port checker (``wk_bpu_l3btb_sva``) the L3-BTB's.

The two corner cases of the requirements are forced at every cycle offset by the unit test's
directed phases (``dv/unit/btbpf/wk_btbpf_dir.svh``, ``doc/testplan_bpu.rst``): a reservation
granted in cycle G with a demand lookup of the same block from G - 4 to G + 3 (its own L2-BTB
copy landing in the grant, R1, R2 or fill cycle; in the grant cycle; with the read in R1 or
R2; after the fill) and a branch mispredict or a non-fence ROB flush one cycle before, in,
and one cycle after that lookup, for an L2-BTB hit and miss; and fence.i with an arrived, a
reserved, an E2 and a queued entry at once, at the grant, R1, R2 and arrival of the
reservation, with and without a grant in the fence cycle. The top-level programs reach these
states by timing only: ``bpu_fencei_pf`` sweeps the callee's delay so that fence.i finds the
return block's prefetch queued, in flight or arrived (it checks the path and the buffer hits,
not which state each trial met), and ``perf_region`` makes demand lookups meet reserved
entries (late prefetches) without a redirect at a chosen offset.

What was run: Verilator and slang lint, Verible format and the Yosys elaboration check of both
configurations; the top-level programs ``br_patterns``, ``fencei_smc``, ``isa_rvc``,
``perf_branch``, ``perf_fletcher``, ``rand_br_1`` and ``perf_l2btb`` (every retired
instruction compared with Spike, every checker above bound). The prefetcher has its own
cycle-model unit test (``make test-btbpf``, ``test-btbpf_sensor``) and the prediction-unit
test models the per-set pseudo-LRU of the L2-BTB (``make test-bpu``); both pass. Measured with
the TAGE-class and indirect predictors in: bubbles per L2-BTB hit 3.000 on both configurations
(12384 cycles for 24 iterations of 129 blocks, one demand miss and one override per block;
``make test-top_<cfg>_perf_l2btb``). The program's earlier timing, from two call sites,
reported 3.001 (edge-application) and 2.998 (sensor-gateway) although a trace of
edge-application showed every iteration of both runs at 516 cycles: the difference came from
the front end's head start into the chain when each run read mcycle (``doc/testplan.rst``,
requirement figures). Demand misses removed by the prefetcher on the region-transition kernel:
44 % on edge-application (judged) and 21 % on sensor-gateway (printed;
``make test-top_<cfg>_perf_region``). Not run: synthesis and timing (the figures above are
estimates).

Next release (suppression, drop mark, L3-BTB read slot), what was run: Verilator and slang
lint of both configurations, Verible format, ``make elab-sensor``. The prefetcher's unit test
with its model of this section (``make test-btbpf``, ``test-btbpf_sensor``) passes on both
configurations. Top-level figures on edge-application
(``make test-top_edge_perf_bias``, ``test-top_edge_perf_region``): useless prefetches (event
22) on the strongly biased program fall from 1025 to 2 with suppression on (99 %, target at
least 40 %, met; 261 triggers suppressed); the region-transition kernel, measured with the
two settings interleaved (Bias-aware suppression, Measuring), 16 iterations each: 2125 demand
misses with the prefetcher off, 1010 with suppression on and 1006 with it off, reductions of
52 % and 52 % (target at least 25 %, met), a difference of 0.2 percentage points (target at
most 2, met), 8 triggers suppressed in the chunks with suppression on, none with it off. The
earlier program, which ran the settings one after the other, gave 51 % and 54 % (3.7 points)
on the same RTL. On sensor-gateway (printed only): 2097, 1576 and 1569 misses, 24 % and 25 %,
0.3 points, 19 triggers suppressed (``make test-top_<cfg>_perf_region``; the sensor-gateway
run with that target's testbench command on the build of this tree before its last two RTL
changes, a declaration moved and header comments).
