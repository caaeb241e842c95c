L1-BTB prefetcher
=================

The L1-BTB prefetcher (``rtl/btbpf``, top ``wk_btbpf``) moves BTB entries from the L2-BTB
into a prefetch buffer ahead of demand, along the path a branch did not take. It implements
the metadata-free scheme of "Prefetching for Hierarchical Branch Target Buffers", sections V.B
to V.E, with this core's sizes. Status: specified; the RTL is not built yet (see
``known_issues.rst``). The prediction unit's L2-BTB port and its P2 stage are built so that the
prefetcher attaches to them without changing their timing.

.. contents::
   :local:

Parts and sizes
---------------

=================== ================ ===============================================
part                edge / sensor    holds
=================== ================ ===============================================
trigger generator   --               combinational, in the prefetcher's first stage
chain table         4 / 2 slots      chain tag, counter (init ``CHAIN_DEPTH`` = 6)
prefetch queue      8 / 4 entries    block address, chain tag, generation
prefetch engine     --               shadow tags, PB reservation, L2-BTB requests
prefetch buffer     16 / 4 entries   an L1-BTB entry plus reserved and arrived bits,
                                     chain tag, generation; fully associative, LRU
shadow tag arrays   --               compressed tags of the L1-BTB and the PB
=================== ================ ===============================================

Triggers and prefetch addresses
-------------------------------

An **initial trigger** is a demand lookup that hits the L2-BTB (at P4) or the prefetch buffer
(at P2) with an entry whose branch is a conditional branch with the alternate-direction bit
set, or a call (direct or indirect). A **chain trigger** is a prefetch-buffer fill, carrying
the chain tag of its request. Addresses, following Table I of the reference:

================================ ============================================ ======================
branch of the entry              initial trigger                              chain trigger
================================ ============================================ ======================
conditional, alternate bit set   the direction not predicted: fall-through    both taken target and
                                 when predicted taken, target when not        fall-through
conditional, alternate bit clear none                                         taken target
call (direct or indirect)        fall-through (the return point)              BTB target
jump (direct or indirect)        none                                         BTB target
return                           none                                         none
================================ ============================================ ======================

The fall-through of a block is the address after its branch (branch PC plus the branch
length, which the BTB entry's offset and type give), or the next 32-byte boundary for a block
without a branch. The predicted direction for an initial trigger at P4 is the final (TAGE
where present) prediction; at P2 it is the bimodal prediction.

Chain table
-----------

``CHAIN_SLOTS`` (M) slots, each a chain tag and a counter. An initial trigger allocates the
next slot round-robin (evicting whatever chain held it), takes the tag
``(previous tag + 1) mod 2M`` and sets the counter to ``CHAIN_DEPTH``. The slot of a tag is
``tag / 2`` (a shift). A chain trigger whose tag matches its slot's current tag decrements the
counter and, if the counter was non-zero, generates its addresses with the same tag; a chain
trigger whose slot was reallocated (tag mismatch) generates nothing. A chain extends only while
its counter is non-zero, its entry was found in the L2-BTB and not the L1-BTB, and its branch
is not a return.

Prefetch queue and engine
-------------------------

The queue holds up to ``PFQ_ENTRIES`` block addresses with their chain tags; a chain trigger
of a bidirectional branch enqueues two. When full, new addresses are dropped (counted as a
dropped prefetch). The engine takes the queue head when:

1. the shadow tags say the block is in neither the L1-BTB nor the prefetch buffer (else the
   prefetch is cancelled and the chain ends there); the shadow arrays have the same sets, ways
   and replacement as the L1-BTB and the PB, store compressed tags (a 10-bit fold of the block
   address tag) and are written with every L1-BTB and PB write, so they never miss an entry
   that is present; a false match only cancels a prefetch;
2. a prefetch-buffer entry can be reserved (an invalid one, or the LRU among arrived entries):
   the engine reserves it with the block address before the L2-BTB read, so a demand lookup
   of the same block in the meantime finds the reservation;
3. the L2-BTB port is free of demand reads in that cycle: demand always wins the port.

The L2-BTB read takes three cycles; the answer fills the reserved entry (arrived) and is fed
back as a chain trigger. An L2-BTB miss (or a partial-tag miss) frees the reservation.

Prefetch buffer and demand
--------------------------

The buffer is probed at P2 by a demand lookup that missed the L1-BTB. A hit on an arrived
entry gives the prediction at the end of P2 (one bubble instead of the L2-BTB's three),
promotes the entry into the L1-BTB (the L1 victim goes to the L2-BTB as usual), frees the
buffer entry and counts a prefetch-buffer hit. A hit on a reserved entry that has not arrived
makes the demand wait for it instead of issuing its own L2-BTB read: the prefetch was issued
earlier, so it returns no later than a demand read would.

Flush and fence.i
-----------------

A mispredict, resteer or override does not touch the prefetcher: prefetches are not on the
speculative path state. ``fence.i`` (``FLUSH_FENCE_I``) empties the queue, the buffer and the
chain table and advances a two-bit generation count; every request in flight carries the
generation it was issued in and its answer is dropped if the generation has changed, so no
stale entry is installed after the fence. The control CSR bit ``WKCTRL.BTB_PREFETCH`` disables
the triggers; entries already in the buffer still serve demand. The power controller gates the
prefetcher's clock when the queue is empty, no request is in flight and no trigger is
possible (prefetcher disabled), raising the enable a cycle before a trigger arrives.

Timing at 2.5 ns
----------------

Stage 1 (the trigger cycle) computes the prefetch address from the entry: a 59-bit increment
or the entry's target, and the chain-table lookup. Stage 2 enqueues. The engine reads the
shadow tags (flops, the L1-BTB's set index and the PB's 16-entry compare) in one cycle and
reserves and issues in the next. The P2 probe of the buffer is a 16-entry tag compare and a
mux, the same depth as the L1-BTB's way select.

Performance events
------------------

``EVT_PFB_HIT`` (a demand lookup hit the prefetch buffer) and ``EVT_L1BTB_DEMAND_MISS`` (a
lookup missed the L1-BTB while the L2-BTB hit) give the measure of the requirement: on the
region-transition kernel the prefetcher removes at least 25% of L1-BTB demand misses compared
with the prefetcher disabled by its control bit.

Interfaces
----------

============================= ===== ====================================================
signal group                  dir   meaning
============================= ===== ====================================================
``bpu_pf_trigger_*``          in    demand hit at P2 (PB) or P4 (L2-BTB): entry, predicted
                                    direction, which structure
``bpu_pf_l1_write_*``         in    every L1-BTB write (set, way, tag) for the shadow tags
``pf_bpu_l2_req_*``/``_gnt``  o/i   L2-BTB read request, granted when demand does not use
                                    the port; read data returns three cycles after grant
``bpu_pf_probe_*``            in    P2 probe of the prefetch buffer (block address)
``pf_bpu_probe_*``            out   hit, arrived, entry; promote on hit
``flush_i``                   in    ``wk_flush_t`` (``FLUSH_FENCE_I`` empties everything)
``csr_state_i``               in    ``WKCTRL.BTB_PREFETCH``
``pf_pmu_busy_o``             out   clock-gate enable for the prefetcher
============================= ===== ====================================================
