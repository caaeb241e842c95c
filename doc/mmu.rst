Memory management unit
======================

The MMU (``rtl/mmu``) translates Sv39 virtual addresses for fetch and for loads and stores,
walks page tables through the D-cache, sets the A and D bits of leaf PTEs in hardware when
``menvcfg.ADUE`` is set (Svadu), and checks PMP. This section is the specification of what is
built, stage by stage; `Not built`_ lists what is still missing.

.. contents::
   :local:

Parts and sizes
---------------

============== ================= =====================================================
part           edge / sensor     organisation
============== ================= =====================================================
ITLB, DTLB     32 / 8 entries    fully associative flops, 4 KiB, 2 MiB and 1 GiB pages,
                                 tree pseudo-LRU; one module ``wk_tlb`` used twice
L2 TLB         512 / 64 entries  4-way set-associative, one ``wk_ram_1p`` per way (128 /
                                 16 sets of ``wk_tlb_entry_t``), valid bits in flops,
                                 all three page sizes, round-robin replacement
walkers        2 / 1             ``N_WALK``; each serves one miss of either TLB at a
                                 time; a second miss of the same 4 KiB page merges; PTE
                                 reads and A/D updates through one D-cache port
walk cache     8 / 4 entries     level-1 non-leaf PTEs (pointer to the last-level
                                 table) with their ASID, round-robin replacement
PMP            8 regions         ``wk_pmp``: TOR, NA4, NAPOT, lock; 4-byte granularity;
                                 one ``wk_pmp_check`` per TLB lookup port and walker,
                                 four more on the ITLB's demand port (fetch window)
stale flag     one per walker    set by a generation advance (``sfence.vma`` commit,
                                 ``satp`` change) during the walk (generation rule)
============== ================= =====================================================

Modules: ``wk_mmu`` (top: the two TLBs, request arbitration, the L2 TLB stages, merging,
walkers, walk cache, generation advance, ``sfence.vma`` capture, events, busy), ``wk_tlb``,
``wk_tlb_plru`` (tree pseudo-LRU of one TLB), ``wk_mmu_l2tlb`` (L2 TLB), ``wk_mmu_ptw`` (one
walker), ``wk_mmu_wcache`` (walk cache), ``wk_pmp`` (decoded regions) and ``wk_pmp_check``
(one check port). Parameters: ``ITLB_ENTRIES``, ``DTLB_ENTRIES``, ``L2TLB_ENTRIES``,
``N_WALK`` (``WALKERS``), ``WCACHE_ENTRIES``, ``PMP_REGIONS`` of ``wk_cfg_pkg``; the number of
TLB entries must be a power of two from 4 to 64, the L2 TLB's a power of two of at least 8.
The 128 x 96-bit way arrays of the edge configuration are above the flop limit and map to
ASAP7 macros through ``wk_ram_1p`` (existing shapes of ``wk_ram_macro_pkg``); the sensor
configuration's 16 x 96-bit ways are flops.

Translation context
-------------------

Translation is on for an access when ``satp.MODE`` is Sv39 and the access's privilege is S or U:
the fetch privilege is the current privilege, the load/store privilege is ``ld_st_priv`` of
``wk_csr_state_t`` (MPP when ``mstatus.MPRV`` is set, else the current privilege). Otherwise the
access is Bare: physical address = VA[55:0], and a non-zero VA[63:56] is an access fault.

Under Sv39, a virtual address whose bits [63:39] are not all equal to bit 38 is a page fault of
the access (canonical check), found in the TLB lookup without a walk.

Debug Module window
~~~~~~~~~~~~~~~~~~~

The Debug Module's 4 KiB window at physical address 0 (doc/debug.rst) has its own rule, checked
in the same lookup by both TLBs on every port (``ctx.dbg`` is ``csr_state.debug_mode``):

* In debug mode, a fetch, load or store whose virtual address is in the window (VA[63:12]
  zero) is untranslated, also under Sv39 with ``mstatus.MPRV`` and ``dcsr.mprven``
  (``ld_st_priv`` S or U): the physical address is the virtual address, with no permission,
  PMP or PMA check and no fault, and no fetch-window PMP refusal. The fetch unit reads such a
  line uncached (doc/ifu.rst), the LSU makes the load or store a device access (the PMA table
  has the window outside cacheable memory), and the bus interface sends it to the Debug Module
  (doc/biu.rst). An AMO, LR or SC there is the access fault that every atomic access to
  device memory takes in the LSU (``EXC_STORE_ACCESS``, ``EXC_LOAD_ACCESS`` for LR).
* Any other access whose physical address is in the window is an access fault of its kind:
  every access outside debug mode (Bare or translated), and in debug mode an access
  translated to a physical address in the window. A fetch there was already a fault (the
  window is not cacheable); loads and stores now fault as well (``EXC_LOAD_ACCESS``,
  ``EXC_STORE_ACCESS``), and so does a walker's PTE read or A/D update at a window address
  (an access fault of the walk, as a PMP refusal).

Timing: the window test of the virtual address (52 bits zero) is taken from the lookup
register, in parallel with the entry compare; it selects the untranslated address and the
no-fault result at the end. The test of the physical address (44 bits zero) runs in parallel
with the PMP check, which is deeper.

TLB entry and lookup
--------------------

An entry holds valid, VPN[26:0] (VA[38:12]), ASID[15:0], G, the page size (4 KiB, 2 MiB,
1 GiB), PPN[43:0] and the leaf permission bits R, W, X, U, A, D as read from the PTE. An entry
matches a lookup when it is valid, its ASID equals ``satp.ASID`` or G is set, VPN[26:18]
matches, and VPN[17:9] (unless 1 GiB) and VPN[8:0] (only for 4 KiB) match. At most one entry
matches (a fill invalidates every entry its page overlaps: see Misses). The physical address takes the PPN bits
above the page size and the VA bits below it.

The lookup checks the permissions of the matching entry against the access in the same cycle
(a page fault of the access's kind on failure), in this order (the privileged specification's:
permissions before A and D):

* fetch: X, and U = 1 exactly when the privilege is U (S never executes U pages);
* load (and LR): R, or X with ``mstatus.MXR``; U pages need U, or S with ``mstatus.SUM``;
  S pages are not accessible from U;
* store, SC and AMO: W and the same U rule;
* then A must be set, and D for a store, SC or AMO. With ``menvcfg.ADUE`` = 0 (its reset value)
  a clear bit is a page fault (Svade). With ``menvcfg.ADUE`` = 1 the access misses instead and
  its walk sets the bit (see `A and D bits`_); the walk's answer replaces the entry that hit, so
  a page is never held twice. A store, SC or AMO that needs D starts that walk only when it is
  the oldest op in the ROB (``lsu_mmu_dtlb_oldest_i``, from the LSU's M2 op and the ROB head):
  D must not be set for a store that may be squashed. A younger one misses without a walk and
  is replayed from the ROB head, where it is the oldest.

Each TLB also has a one-entry fault register: the VPN, ASID and kind (page or access fault) of
the last walk that ended in a fault for it. A lookup of that page reports the fault without a
walk, with one exception: an access fault that ended an A/D update (PMP refused the PTE write,
or the update's line fill failed) holds only for the access it was walked for, so the register
also keeps that walk's access kind, privilege, SUM and MXR, and a lookup that differs in any of
them misses and walks again (its own permission checks, which come before the update in the
privileged specification's walk, then decide). The register is cleared by any flush other
than a replay (so a trap handler that repairs the PTE is seen by the retried access) and by a
generation advance. A walk's answer in the cycle of such a flush is still written (the answer
wins), so the next lookups of the page may see it until the next clear.

ITLB in the fetch pipeline: ``wk_tlb`` with two lookup ports and registered results. F1: the
F1 access's PC (a register of the sequencer) is compared with every entry, the permissions and
the PMP regions of the whole fetch window are checked (see PMP), and the result is registered;
F2: the physical address, fault and miss are used by the I-cache tag compare (the I-cache is VIPT with its index inside the page
offset, so the tag and data read of F1 need no translation). A hit adds no cycle, so an L1-BTB
taken hit keeps its zero-bubble fetch. Port 1 translates the fetch-directed prefetch probes
(PF1 to PF2); a probe that misses or faults is dropped, and only port 0 starts walks.

DTLB in the load pipeline: ``wk_tlb`` with one combinational lookup port in M2, from the M2
virtual address register: compare, permission check, PMP check of the physical address, and the
physical address to the D-cache (which registers it and compares its tags in M3), to the SQ
search and to the PMA check. The D-cache set index is virtual (VIPT with one synonym bit), so
the M1 array read does not wait for the translation and a hit keeps the three-cycle
load-to-use. An LQ replay uses the physical address stored at its first pass and does not
translate again.

Timing (2.5 ns): the F1 and M2 lookups start from registers. The match is a 27-bit and a
16-bit equality per entry (about six gate levels), the select an AND-OR of 32 one-hot terms
(five levels), the permission check a few gates on the selected bits in parallel with the
physical-address select, and the PMP check two 54-bit magnitude compares per region (see PMP)
and an eight-way priority pick: about 35 gate levels in all, within the cycle at ASAP7 speed.
The fetch window's four further word checks run in parallel with the first, behind a 4-bit
increment of the word index (about four more gate levels), and their first-refused pick is a
four-input priority encoder into the F2 register. Not measured by synthesis.

Misses
------

A lookup that finds neither an entry nor the fault register reports a miss. Each TLB holds
one outstanding miss (a register: VPN and ASID). A miss while none is outstanding
sets it and raises the TLB's request to the walker arbiter (valid/ready); a miss while one is
outstanding sends nothing. The register clears when its walk answers (fill or fault) or on a
generation advance; the request is counted once as ``EVT_ITLB_MISS`` or ``EVT_DTLB_MISS``.
A fill writes the pseudo-LRU victim and, in the same cycle, invalidates every other entry whose
page overlaps the filled page in an address space both can match (either global, or the same
ASID): a PTE rewritten without an ``sfence.vma`` can make a walk return a superpage that
covers a page still held, and two matching entries would OR their translations. Pages are
aligned, so two overlap exactly when one's VPN lies in the other (``tlb_vpn_match`` both ways,
two 27-bit compares per entry on the registered walk answer).

Fetch: the IFU's F2 replay loop reissues the access every cycle until the ITLB hits or faults
(doc/ifu.rst, ITLB miss); the walk's answer ends it.

Loads and stores: a DTLB miss in M2 does not access the D-cache (the M2 kill); the load or store
waits in its LQ or SQ entry and looks the DTLB up again after the DTLB's next answer event,
``mmu_lsu_dtlb_wake_o``: a register, high in the cycle after a walk's answer (fill or fault)
reached the DTLB or after a generation advance (doc/lsu.rst, DTLB miss). An LR, SC or AMO that
misses, and with ``menvcfg.ADUE`` set every op that misses (its walk may write A or D, which a
younger op that has already executed must see), is replayed from the ROB instead
(``lsu_rob_replay_*``, ``FLUSH_REPLAY``): when it is the oldest, the ROB flushes and refetches it,
by which time the walk has usually filled the DTLB; if not, it misses and replays again.

L2 TLB and walker allocation, in two stages:

====== ===================================================================================
stage  work
====== ===================================================================================
L0     a round-robin arbiter (``wk_arb_rr``) grants one request, from the ITLB or the DTLB,
       when L1 is empty or empties in this cycle, no walker writes the L2 TLB in this cycle
       and the generation does not advance; the set VPN[SetW-1:0] of every way is read
       (with the set's valid bits)
L1     the four ways are compared (VPN by page size, ASID or G): a hit answers the
       requester with the entry, unless ``menvcfg.ADUE`` is set and the entry's A bit is
       clear, or its D bit for a store walk that may set D (the oldest op): then the lookup
       is a miss, and the entry is invalidated when its walk starts (the walk's leaf, with
       the bit set, replaces it); a miss merges into a walk in flight whose 4 KiB page and
       ASID are the same and that is not stale (the walk answers both TLBs), else
       reads the walk cache and starts the lowest-numbered free walker, else waits in L1 (the
       read data and valid bits stay as read; nothing else reads the arrays meanwhile)
====== ===================================================================================

The L2 TLB is filled with every leaf a walker answers (one per cycle; when two walkers answer
in one cycle the lowest-numbered one fills, the other leaf is not kept). A 2 MiB or 1 GiB leaf
is stored at the set of the 4 KiB page that was walked; it then matches any address of its range
that indexes that set, and another page of the range that misses walks again (a walk-cache hit
or two PTE reads). ``sfence.vma`` and the L2 TLB: the tags and ASIDs are in RAM and only the
valid bits and a superpage bit per entry (set by the fill with a 2 MiB or 1 GiB leaf) are in
flops, so the fence acts on those in its commit cycle, without reading the RAM. With rs1 = x0
(either rs2) every entry is invalidated. With rs1 = VA (either rs2) every way of the VA's set
VPN[SetW-1:0] is invalidated, since a 4 KiB entry that maps the VA can only lie there, and every
superpage entry, since one that covers the VA lies at the set of whichever of its pages was
walked. Both invalidate more than the fence selects (other ASIDs, other pages of the set, global
entries for an ASID fence), which the privileged specification allows; selecting by ASID would
need the ASIDs in flops (16 bits per entry) or a scan of the sets.

Answer: a leaf is written into every TLB the walk serves (the PLRU victim, an invalid entry
first; for a miss that was a hit needing A or D, the entry that hit); a fault sets the TLB's
fault register (and drops the entry that hit, for such a miss: its PTE changed, or PMP refused
the A/D write, and the fault must answer the access, not the old entry). A TLB fill also marks the entry most recently
used. Fills, the fault register and the outstanding-miss register are written at the end of
the answer cycle; a lookup in the next cycle sees them.

Walks
-----

``wk_mmu_ptw`` (one per walker, on the gated walker clock) runs one walk at a time. The request
carries the page (VPN, ASID), the access that missed (kind, privilege, SUM, MXR) and whether
the walk may set D (a store, SC or AMO that is the oldest op):

====== =================================================================================
state  action
====== =================================================================================
IDLE   takes a request from L1: VPN, ASID, access, requester mask (the stale flag is
       cleared), and the start from the walk cache read in L1 with VPN[26:9] and the ASID (a hit:
       level 0 with the cached pointer; a miss: level 2 with ``satp.PPN``); the start is
       kept, for a walk that starts again
CHK    PTE address = pointer x 4096 + VPN[level] x 8; PMP check of the 8-byte read with S
       privilege (a failure, or a PTE address in the Debug Module's window, is an access
       fault of the original access). The check has a
       cycle of its own so that the D-cache offer of DREQ is a register (it feeds the
       cache's slot arbitration, ahead of the LSU's grant)
DREQ   the read is offered to the D-cache walker port (valid/ready, ``DCW_RD``)
DRSP   the cache's outcome, two cycles after the grant: the PTE (data array with the write
       buffer merged, or an MSHR's line buffer), go to the PTE checks; not in the cache, an
       MSHR or the write-back buffer: REQ; in the other synonym set: DREQ with the synonym
       bit toggled; preempted: DREQ; an MSHR or the write-back buffer holds the line: WAIT;
       the line buffer's beat has a bus error: access fault
WAIT   until the cache's wake-up (an MSHR freed or a write-back answered), then DREQ or UREQ;
       a wake-up in the outcome cycle goes there at once
REQ    the read of memory on ``mmu_biu_walk_*`` (valid/ready, a single 8-byte beat over AXI
       with the walker's ID, no allocation)
RSP    the PTE arrives (``biu_mmu_walk_valid_i``); SLVERR or DECERR is an access fault of the
       original access; otherwise the PTE checks
UCHK   PMP check of an 8-byte write of the PTE with S privilege (a failure is an access
       fault of the original access, as in Spike)
UREQ   the A/D update is offered to the D-cache (``DCW_AD``: the PTE as read, and
       whether D is set too)
URSP   written: the answer is the new PTE; changed (the PTE is no longer the value read):
       the walk starts again at its start level; retry: UREQ; wait: WAIT; fault (the line
       fill the update waited for returned SLVERR or DECERR, nothing was written): an
       access fault of the original access (fetch, load, or store/AMO), answered as a
       failing PTE read is, and nothing is installed
ANS    the answer is offered to the TLBs for one cycle (none from a stale walk), then IDLE
====== =================================================================================

PTE checks, as the privileged specification's translation algorithm: V clear, or W set with R
clear, is a page fault; bits [63:54] not zero (no Svnapot or Svpbmt) is a page fault; R or X set
is a leaf: at level 1 or 2 the PPN bits below the page size must be zero (misaligned superpage:
page fault); R, W and X all clear is a pointer: a pointer at level 0, or with D, A or U set, is a
page fault; else the walk goes down one level with the PTE's PPN (to CHK). A level-1 pointer is
written into the walk cache (VPN[26:9], ASID, PPN) unless the walk is stale.

A leaf is answered as read, except that with ``menvcfg.ADUE`` set it is updated first (UCHK)
when its A bit is clear, or its D bit is clear and the walk may set D, and its permissions
grant the access that missed (the lookup's rules, U, SUM and MXR included): A is never set for
an access that faults on its permissions. The leaf's permissions are checked again by the
lookup, so one leaf serves every access kind and privilege; a leaf answered with A or D clear
is installed and its lookups fault (ADUE 0) or walk again (ADUE 1, a later access kind).

Walker memory path
~~~~~~~~~~~~~~~~~~

The walkers read PTEs through the D-cache, so page-table stores are seen without cleaning the
cache. The cache's walker port (doc/dcache.rst, Walker port) comes after the cache's install,
eviction and clean-read ops and before the prefetcher and the LSU in the slot arbitration; the
walkers share it round robin (``wk_arb_rr`` in ``wk_mmu``), each with one op in flight. A
read that hits returns the word with the cache's write buffer merged, so every store the cache
has accepted is seen; a line an MSHR is fetching is served from its line buffer once the beat
has arrived (stores to it wait for the install, so the buffer is current), else the walker
waits; a line in the write-back buffer is never read from memory while it is there (the walker
waits for the write response, after which memory holds it); only a line in none of these is
read from memory over AXI, with the walker's ID and without allocating. A line in the other
synonym set (VIPT, edge configuration) is probed there. Stores still in the store queue are
not seen; ``sfence.vma`` (and a ``satp`` write) wait until it has drained (see below).

A and D bits
~~~~~~~~~~~~

``menvcfg.ADUE`` (bit 61, reset 0) selects the scheme. ADUE = 0: a leaf with A clear, or D
clear for a store, SC or AMO, is a page fault of the access (Svade). ADUE = 1: the walker sets
them (Svadu) with an atomic read-modify-write in the D-cache (``DCW_AD``): the cache
allocates the line like an AMO (a miss fetches it, an alias copy is evicted first), reads the
PTE at M3, compares it at M4 with the value the walk read, and only if it is the same valid leaf
writes it back with A (and D) set through its write buffer, one op on the line; the walker is
told "written" when the word reaches its bank, so every later access sees the new PTE. If the
PTE changed meanwhile (a store of this hart), nothing is written and the walk starts again. If
the line fill the update waited for returned SLVERR or DECERR, nothing is written and the cache
answers ``DCW_FAULT``: the walk ends with the access fault of the original access, as for a
failing PTE read. As the privileged specification requires, A may be set for a speculative
access (a walk from a load or fetch on a wrong path), but D is set only for the oldest op: a
store, SC or AMO whose page needs D walks only when it is the ROB head in ``RUN``
(``lsu_mmu_dtlb_oldest_i``; it is replayed until then), and an answer without D for a younger
store installs the leaf with D clear.

The D update is exact: once such a walk is requested, the op performs before anything younger
and before any interrupt. No interrupt is taken before an ``FU_LSU`` head that the LSU has
been given, as the walking op is (doc/rob.rst), and the op's DTLB-miss replay flushes back to
the op itself, which is dispatched first and is the head again, still given; it misses and
replays until the walk has answered, then hits and performs. An
``sfence.vma`` or ``satp`` write (the only generation advances) is serializing and younger, so
such a walk never becomes stale. What remains is allowed and matches the co-simulation's Spike,
which also sets D in its walk before the access: a store whose physical address PMP then
refuses (an access fault after D is set; the privileged specification checks PMP on the
access, after the translation), and an SC that fails (whether a failed SC sets D is
unspecified). ``mmu_dirty_irq`` stresses this: timer interrupts while S-mode stores, byte
stores and AMOs hit pages with D clear, each handler comparing the D bits with the stores that
retired.

Spike with ``_svadu`` behaves the same way for every retired access (its walk sets A, and D
for a store, before the access; its ``menvcfg.ADUE`` resets to 0 and is the only writable bit
of ``menvcfg`` with the extension; both checked with the served ``spike`` 0.0.5.dev20). The
co-simulation therefore runs Spike with ``_svadu`` in ``WK_ISA`` (the scoreboard, the
standalone ``--log-commits`` cross-check and the Spike runs of the programs) and every access
and PTE value read back is compared. A speculative A update of the core that Spike does not
make (a wrong-path load) is allowed by the specification but would differ if a program read
that PTE; the programs do not.

sfence.vma, satp and the generation rule
----------------------------------------

``sfence.vma`` issues on the memory queue; in M1 the LSU sends its operands to the MMU
(``lsu_mmu_sfence_*``: VA[38:12] of rs1, rs2[15:0] and whether rs1 and rs2 are x0). The MMU
keeps the operands of one fence (cleared by a flush); a second fence before the first commits
turns the kept operands into a full flush (rs1 = rs2 = x0), which flushes at least what either
fence needs. The ROB's commit pulse comes in the cycle after the commit (its ``PRE`` state), one
cycle before the fence's refetch flush, so the committed fence applies its own operands; the
flush then clears them. A flush that kills a fence before it commits (its own trap: an
``sfence.vma`` is serializing, so no older op can flush it) clears them with no pulse.
``mmu_sfence_sel`` checks through the TLB miss counters that each form invalidates exactly the
entries it selects in the ITLB and the DTLB.

At the ROB head the fence waits until the committed stores have drained from the store queue
into the D-cache (``lsu_rob_sq_empty_i``, as for ``fence``), which the walkers read:
every page-table store older than the fence is seen by the walks after it, the ordering the
privileged specification gives ``sfence.vma``. No D-cache clean is needed. Then it commits, the
ROB pulses ``rob_mmu_sfence_o``, and the next instruction is refetched. In that cycle the MMU:

* invalidates the TLB entries the fence selects, as the privileged specification defines:
  rs1 = x0 and rs2 = x0 every entry; rs1 = x0, rs2 = ASID every non-global entry of that ASID;
  rs1 = VA, rs2 = x0 every entry that maps VA (any ASID, global ones too); rs1 = VA, rs2 = ASID
  every non-global entry of that ASID that maps VA;
* invalidates the walk-cache entries by the same rule (VA compared on VPN[26:9]; walk-cache
  entries carry no G bit, so an ASID fence also flushes pointers of global tables, which is
  allowed) and the L2 TLB entries by the rule given in `Misses`_ (the whole L2 TLB for
  rs1 = x0; the VA's set and every superpage entry for rs1 = VA);
* advances the generation.

A write of ``satp`` waits at the ROB head for the same drain (so an address-space switch without a
fence, with ASIDs, walks the tables stored before it), then commits; the MMU
sees it as a change of the MODE, ASID or PPN broadcast in ``csr_state_i`` in the next cycle and
advances the generation; it flushes nothing, since entries carry their ASID. The CSR write
refetches the next instruction.

Generation rule: the commit of an ``sfence.vma`` and a change of ``satp`` are generation
advances. Each walker has a stale flag: taking a request clears it (sets it when an advance comes
in that cycle), and an advance in any later cycle of the walk sets it; it stays set until the
walker takes its next request. So every walk in flight at an advance is stale, whatever the
number of advances before its end: no generation count is kept, so none can wrap. A stale walk
finishes its memory read (an AXI read cannot be cancelled) but writes nothing into any TLB,
fault register or the walk cache, and does not take merges; in the advance's own cycle the
walk's answer, walk-cache fill and merge are already blocked. The generation advance also
clears both TLBs' outstanding-miss and fault registers, so the access that caused the walk
misses again with the new state and starts a new walk: the instruction that started the stale
walk has been flushed by the fence or CSR write and is refetched (fetch) or reissued
(load/store) after it. This is the corner case of a fill that
returns after a ``satp`` write or an ``sfence.vma``: the stale walk's answer is dropped at any
cycle of the walk.

PMP
---

``wk_pmp`` registers, every cycle, the decoded form of each region from the ``pmpcfg`` and
``pmpaddr`` registers of ``wk_csr_pmp``: mode, permissions, lock, and for TOR the bounds
``pmpaddr[i-1]`` (zero for entry 0) and ``pmpaddr[i]``, for NA4 and NAPOT the base and a mask of
the address bits to compare (NAPOT: the trailing ones of ``pmpaddr`` and the bit above them are
masked). A CSR write refetches the next instruction, so the one-cycle delay is never seen.

A check port takes a physical address, a size, the access kind and the privilege. The address is
checked at 4-byte granularity on its first and its last 4-byte word (an 8-byte access covers two
words); a region matches an access when it matches both words; a region that matches only one of
them makes the access fail (partial match). The lowest-numbered matching region decides: the
access needs its R, W or X bit, except in M mode when the region is not locked. With no region
matching, M mode succeeds and S and U fail. Failure is an access fault of the access's kind.

Check points: fetch in the ITLB's F1 cycle (port 0 over the whole fetch window, below; the
probe port on the first word), loads, stores, LR, SC and AMOs in the DTLB's M2 lookup, every PTE
read of the walkers (S privilege, read) and every A/D update (S privilege, write). The M2 check
uses the LSU's effective privilege (with MPRV).

Exact fetch PMP. A fetch access reads a window of up to nine parcels (18 bytes: eight
instruction starts and the second half of a 32-bit instruction at the last) from any 2-byte
alignment, inside one 64-byte line, so inside one page: it touches at most five 4-byte words.
Port 0 of the ITLB checks word 0 with the access's own check (a refusal faults the whole access,
its first instruction, as before) and words 1 to 4 with four more check ports in the same F1
cycle; the physical word addresses are word 0's with the word index incremented inside the line
(a word past the window's end is never used). The first refused word gives the first window
parcel in it (``wk_fetch_pmp_t``: parcel = 2k - PA[1] for word k), registered with the F1
result into F2 (``mmu_ifu_itlb_pmp_o``) and carried into F3 with the window. The F3 aligner
(``wk_ifu_align``) writes the instructions before that parcel as usual; the first instruction
with a parcel at or after it (one that starts there, or a 32-bit one that starts one parcel
before and straddles into it) is written as an instruction access fault (upper half, so
``xtval`` = PC + 2, when it straddles), nothing after it, and fetch halts until the redirect,
as for any fetch fault. This is what Spike does: it fetches and executes every instruction
before the refused word and takes the access fault on the parcel in it. A refused parcel past
the window's valid parcels belongs to the next access, which checks it itself. No F-stage
bubble is added: the extra checks are in parallel with the existing one, and the F3 change is a
mask on the items already selected.

Interfaces
----------

========================================= =================================================
signal group                              meaning
========================================= =================================================
``ifu_mmu_itlb_*`` / ``mmu_ifu_itlb_*``   fetch lookup (F1) and result (F2), two ports
``lsu_mmu_dtlb_*`` / ``mmu_lsu_dtlb_*``   load/store lookup and result (M2, combinational)
``lsu_mmu_sfence_*``                      operands of an issued ``sfence.vma`` (M1)
``rob_mmu_sfence_i``                      the ``sfence.vma`` commits (one cycle)
``mmu_ifu_itlb_pmp_o``                    F2: first window parcel PMP refuses (port 0)
``lsu_mmu_dtlb_oldest_i``                 M2: the lookup's op is the oldest in the ROB
``mmu_lsu_dtlb_wake_o``                   a walk answered the DTLB or the generation advanced
                                          (register, the cycle after)
``mmu_dc_walk_*`` / ``dc_mmu_walk_*``     PTE reads and A/D updates through the D-cache:
                                          valid, ``wk_dcw_req_t``, ready; results per
                                          walker ID (``wk_dcw_rsp_t``); wake-up
``mmu_biu_walk_*`` / ``biu_mmu_walk_*``   PTE reads over AXI (D-cache misses), one port per
                                          walker
``csr_state_i``                           privilege, MPRV (``ld_st_priv``), SUM, MXR, satp
``csr_mmu_adue_i``                        ``menvcfg.ADUE``
``csr_mmu_pmp_cfg_i``/``_addr_i``         PMP registers
``rob_flush_i``                           flush (clears the fault registers, except a replay)
``mmu_csr_events_o``                      ``EVT_ITLB_MISS``, ``EVT_DTLB_MISS``
``mmu_pmu_busy_o``                        clock-gate enable for the walkers: high while a walk,
                                          an L2 TLB lookup or a TLB miss is outstanding
========================================= =================================================

``mmu_pmu_busy_o`` is the walkers' clock enable for the power controller; until that controller
exists, ``wk_core`` leaves it on a named wire. The TLB lookups themselves are part of the fetch
and load pipelines and follow their clocks.

Bound checkers (``dv/assertions/mmu``): the TLB walk request and the PTE read hold their
payload until accepted and a walker has one read outstanding; at most one TLB entry matches a
lookup; the PLRU victim is one-hot; the arbiter grant is one-hot, only to a requester and only
when L1 can take it; an L1 miss that leaves goes to exactly one walker, a free one; a TLB gets
at most one answer per cycle and only while its miss is outstanding; no lookup, walk or answer
starts in a generation-advance cycle and a stale walk never answers or fills the walk cache;
a walk allocated before any number of advances neither answers nor takes a merge (followed on
the MMU's clock, not the walkers' gated one);
``mmu_pmu_busy_o`` is low only with every walker idle, no miss outstanding and L1 empty; a
walker's D-cache op holds its payload until taken, has at most one op in flight and a result
only for it, an idle walker offers nothing, and an A/D update is offered only under
``menvcfg.ADUE``. The cache side of the walker port has its own checker
(``dv/assertions/dcache/wk_dc_walk_sva.sv``, doc/dcache.rst).

Unit testbench
--------------

``dv/unit/mmu/tb_mmu.sv`` (``make test-mmu_edge``, ``make test-mmu_sensor``, one build per
configuration) runs ``wk_mmu`` as ``wk_core`` connects it, the walkers' clock gated by
``mmu_pmu_busy_o`` through ``wk_clock_gate``, and compares every lookup result with its own
reference model, written from the privileged specification (Sv39 virtual-address translation,
PMP, ``SFENCE.VMA``) and this section; expected values never come from the RTL, and the
testbench reads only the MMU's ports. The test never enters debug mode: the model faults every
access and every PTE address in the Debug Module's window (its random page tables map leaves
there).

Agents, all in one cycle loop (inputs driven after the rising edge, outputs sampled at the
falling edge):

* fetch: ITLB port 0 reissues its access in most cycles until the answer is not a miss (the F2
  replay loop); the result is the registered one of the previous cycle's lookup;
* fetch-directed probes: ITLB port 1 looks random addresses up; a probe never starts a walk;
* loads and stores: a pool of four ops (load or store, 1 to 8 bytes, aligned), one looked up
  in most cycles on the combinational DTLB port, each until it hits or faults (LSU replays);
  one in seven shares the fetch's page, which makes the two TLBs miss on the same page;
* CSR state: privilege U, S or M, ``mstatus.MPRV`` and MPP (``ld_st_priv`` formed as the CSR
  file does), SUM, MXR, ``satp`` with three ASIDs (0x0001, 0x02A5, 0xFFFF) or Bare; every change
  comes with a flush (trap, xret or refetch); random flushes of every kind besides;
* ``sfence.vma``: all four rs1/rs2 forms, the operands in one cycle and the commit pulse one to
  seven cycles later with its refetch flush in the same cycle, the cycle before (the ROB's
  order, ``rob.rst``) or the cycle after; a second fence before the first commits;
* walker memory (``tb_mmu_mem.svh``): per walker port random backpressure, a random latency
  per read (one in twenty long) so that answers of the two walkers come back out of order,
  SLVERR/DECERR by address range; the read returns the memory image at the accepting cycle;
* the D-cache's walker port (``tb_mmu_dc.svh``, doc/dcache.rst, Walker port): random ready, a
  result one to six cycles after the grant (most two), ops of both walkers in flight, and the
  wake-up. The cache is a set of lines whose data is the memory image the model reads, each
  line absent, held in synonym set 0 or 1, being filled by an MSHR (its beat arrived or not,
  with or without a bus error), in the write-back buffer, or a fill that failed; fills and
  write-backs end after a random time with a wake-up, lines change state at random, spurious
  wake-ups besides. A read is answered ``DCW_DATA``, ``DCW_MEM``, ``DCW_ALIAS`` (edge
  configuration only: sensor-gateway's cache has no synonym bit), ``DCW_WAIT``, ``DCW_FAULT``
  (only for lines of the bus-error ranges, or of a fill that fails once: another requester's,
  or one an update allocated; in every phase with ``menvcfg.ADUE`` clear that is not memory
  only, each walker's PTE reads find another requester's failed fill until one of them is
  answered ``DCW_FAULT``, so that each walker's read ``DCW_FAULT`` is reached with ADUE clear)
  or, at random, ``DCW_RETRY``; an update ``DCW_DONE`` (A, and D with ``set_d``, written into
  the image), ``DCW_CHANGED`` (the image differs from the PTE the walk read; at random the
  model first rewrites the PTE, as a store of this hart would), ``DCW_WAIT`` (absent, in
  15 % to 50 % of a phase's updates because the line was evicted since the walk read it, or in
  the other set: an MSHR is allocated, whose fill fails in 15 % to 50 % of a phase's
  allocations), then
  ``DCW_FAULT`` for the update offered again after a failed fill, or ``DCW_RETRY``. One phase
  in twelve answers every read ``DCW_MEM``. The model checks the walker side: an op only from a
  walker with none in flight, aligned; after ``DCW_ALIAS`` the read offered again with ``syn``
  toggled; after ``DCW_WAIT`` the same op not offered before a wake-up (one in the outcome's
  cycle counts); after ``DCW_FAULT`` of an update, no further update in that walk;
* ``menvcfg.ADUE``: 0 in the first phase, 1 in the second, random in the others; the DTLB
  lookup's ``lsu_mmu_dtlb_oldest_i`` is set for one lookup in five, and for three in five of a
  store's replays (a store replayed from the ROB head).

Reference model (``tb_mmu_ref.svh``). For a lookup (VA, kind, size, CSR state, cycle) it gives
the set of allowed results. A TLB may hold any translation that was valid at some time since
the last ``sfence.vma`` that covers it, so the model keeps every value each PTE word has held
(``tb_mmu_image.svh``) and walks the tables over all of them: a path is allowed when its leaf
(or the PTE that faults) held its value after the last fence that selects it (VA in the leaf's
page and ASID, global leaves kept by ASID fences) and each pointer above it after the last
fence with rs1 = x0 that selects it (a VA fence orders only leaf PTEs). A global leaf found
through another address space's tables is allowed too. The walk follows the specification's
steps: PMP of each 8-byte PTE read with S privilege and a bus error are access faults; V clear,
W without R, bits [63:54], a pointer at level 0 or with D, A or U set are page faults; the leaf
check (X; R or X with MXR; W; U pages from U, or from S for loads and stores with SUM; S pages
never from U), misaligned superpages, A clear or D clear on a store (Svade) are page faults;
then PMP of the physical address with the effective privilege, and fetch outside cacheable
memory, are access faults. Bare mode (and M) and non-canonical VAs must never miss. PMP
changes happen only between phases, followed by ``sfence.vma`` x0, x0 as the specification
requires. With ``menvcfg.ADUE`` set (Svadu) a leaf with A clear, or D clear for a store, gives
no result (the lookup must miss: its walk sets the bit) unless PMP refuses the update's 8-byte
write of the PTE with S privilege, which is an access fault; D is updated only for the oldest
op. A ``DCW_FAULT`` of the D-cache outside the bus-error ranges (a failed fill) allows an access
fault for every walk through that PTE until the first flush other than a replay, or
generation advance, after the walk's answer (these clear the fault registers; the answer
comes in the cycle after the outcome and is written at the end of its cycle, so a clear in
either cycle leaves the fault held). The fault register answers an A/D update's access fault
only to a lookup of the same kind and context as the walk's, so PMP refusing the update's
write allows the access fault only for a lookup that passes the leaf's permission checks and
needs the update (A clear, or D clear for a store; a store that is not the oldest op too,
answered from the register of the oldest one's walk); any other lookup of the page walks
again and its own checks decide.

A/D update checker (``tb_mmu_adchk.svh``): every ``DCW_AD`` offered must set a clear bit (A, or
D with ``set_d``), with ``menvcfg.ADUE`` set, on a PTE that PMP lets S mode write, and the
model's walk of some access that missed in the last 3000 cycles must reach that PTE address
with that value and pass the leaf's permission check for its access (A is never set for an
access that faults); ``set_d`` only for a store that was the oldest op. At the end of each phase
every PTE the walkers updated must differ from the value software last wrote only in A and D
being set.

Stimulus (``tb_mmu_ptgen.svh``): random tables per ASID with 1 GiB, 2 MiB and 4 KiB leaves,
pointers, invalid and reserved encodings, random R/W/X (W without R too), U, A, D, RSW and
misaligned superpages; a global level-1 table and a global 1 GiB leaf in every root. During a
phase PTEs are rewritten (one every 150 cycles on average), with fences, ``satp`` writes, CSR
changes and flushes at random. Eight phases (``+phases``) of 40 000 requests (``+requests``) in
all, each with its own PMP configuration (eight entries: OFF, TOR, NA4, NAPOT, locked ones,
some over page-table pages), bus-error ranges and memory timing.

Directed trials: for the DTLB and the ITLB, a ``satp`` write (ASID 0x0001 to 0x02A5, which maps
the page elsewhere) and each ``sfence.vma`` form after the leaf PTE is rewritten, forced at
every relative cycle from the first lookup of a three-level walk to one cycle after its fill
(fixed memory latency): the first answer after the event, and the lookups after it, must be the
new state's (the model's window then allows only that one, which the trial also checks). Last,
an overlap trial per TLB: a 4 KiB page is looked up, its root PTE becomes a 1 GiB leaf without a
fence, another page of that range outside the first 2 MiB is looked up (a walk fills the 1 GiB
leaf), then the first page again: either translation is allowed. The trials of a ``satp``
write and each fence form run three times for each TLB: with every PTE read answered
``DCW_MEM`` (the memory path), with every PTE held in the D-cache (``DCW_DATA``), and with
``menvcfg.ADUE`` set and the leaves' A and D clear, so that the walk ends in an A/D update
(``DCW_DONE``; the DTLB lookups are stores of the oldest op, which set D too), all with fixed
latencies; the event is forced at every relative cycle from the first lookup to one after the
answer of the undisturbed walk. Then an A/D update fault trial per TLB: ADUE set, the leaf's A
clear and its line absent, the update's fill fails (``DCW_WAIT``, then ``DCW_FAULT`` for the
update offered again after the wake-up): the first answer must be an access fault.

Held-walk trials (generation rule, any number of advances): for the DTLB and the ITLB, a page of
ASID 0x0001 maps to one physical page through one pair of level-1 and level-0 tables; the new
state maps it to another through a second pair. The page is looked up and the memory agent holds
its walk's level-2 read for 200 + 8 N cycles while N generation advances are made: either a
``satp`` write to a second root of the same ASID (new tables) and N - 1 ``sfence.vma`` x0, rs2
(rs2 x0 and the ASID alternately), or a rewrite of the level-2 PTE and N ``sfence.vma`` x0, x0,
one to three cycles apart, for N = 1, 2, 7, 8, 9, 15, 16, 17 and 24. The lookups go on until the
held read has been answered, no walk is in flight and 60 more cycles have passed: every answer
must be one the model allows (only the new page), one must come after the held read's answer,
and the held read must have been answered after the last advance (the walk was in flight across
all of them).

Checks besides the model: a watchdog fails a request unanswered for 4000 cycles and a clock
enable that stays high 3000 cycles after the requests stop; ``mmu_pmu_busy_o`` must be high
while a PTE read or a D-cache op is outstanding; one read per walker port, 8-byte aligned. The bound checkers
of ``dv/assertions/mmu`` are compiled in, with two added for the walker handshakes:
``wk_mmu_walk_sva`` (in every ``wk_mmu_ptw``: a request only to a ready walker, with a requester
and start level 2 or 0; a merge only into a busy walk that offers it; a read only within a
walk, aligned and known; no walk-cache fill from a PTE response with a bus error; at most one
answer per walk, to a requester) and ``wk_mmu_port_sva`` (on ``wk_mmu``'s PTE read ports: the
address held until accepted, aligned, one read outstanding, a response only for it, and
``mmu_pmu_busy_o`` high while a read is requested or outstanding).

Coverage (``tb_mmu_cov.sv``, covergroups with ``--coverage-user`` and counters): result by port
and kind, every fault reason, page size, walk length and walk-cache hit, merge (both TLBs
answered by one walk), generation drop (a walk in flight at a fence or ``satp`` write), both
walkers busy, out-of-order PTE answers, bus errors, each fence form, ``satp`` writes and two
fences in flight; the D-cache outcomes by op, walker and phase (ADUE 0: every read outcome;
ADUE 1: every read and update outcome), printed as ``COVER dcache`` counts. The test fails when
a bin is never reached. Figures printed: cycles per walk
level (total and in the walker), walk-cache hits, requests answered at their first lookup,
miss-to-answer latency and the share of lookups per port that are not a miss.

Results (``make test-mmu_edge``, seed 41). The first runs, before the walkers read through the
D-cache, completed 40,002 requests, 180 directed trials and 278,117 checked lookups with no
difference from the model, then failed both overlap trials on the bound checker
``a_hit_onehot`` (``wk_tlb_sva``): a 1 GiB leaf filled after a PTE rewrite left two entries of
the DTLB (and of the ITLB) matching the first page. A fill now invalidates every entry its page
overlaps (`Misses`_). With that fix and the walkers' D-cache port in place (the test answers it
as a cache that holds no PTE line, so every PTE read reaches its memory agent): 40,001 requests
in 169,385 cycles, 372,500 checks with no error and no coverage hole before the overlap
trials, every directed trial checked (a satp write and each ``sfence.vma`` form at cycles 0 to
26 of a walk, an undisturbed walk answering 25 cycles after the first lookup, both overlap
trials); 53.0 % of requests answered at their first lookup, 38.1 cycles from a miss to its
answer on average. ``make test-mmu_sensor`` (seed 43) runs the same trials.

With the D-cache walker-port model, the A/D update, the walker ending the walk on an update's
``DCW_FAULT`` and the fault-register rule for A/D update faults: ``make test-mmu_edge`` (seed
41) PASS, 40,001 requests in 210,624 random-phase cycles, 482,344 checks, no error, no
coverage hole (a read ``DCW_FAULT`` with ADUE clear 11 times on walker 0 and 8 on walker 1),
all 700 directed trials checked, 499 A/D updates checked (286 with D), 30,847 D-cache ops
(8,218 PTE reads answered from the cache), 52.1 % of requests answered at their first lookup,
48.3 cycles from a miss to its answer on average. ``make test-mmu_sensor`` (seed 43) PASS,
40,002 requests in 262,978 cycles, 594,601 checks, no error, no coverage hole, 700 directed
trials, 465 A/D updates checked (268 with D), 69.5 % at the first lookup, 95.6 cycles from a
miss to its answer. The undisturbed directed walk answers 28 cycles after the first lookup
over the memory path, 16 over the D-cache path and 20 with the A/D update on both. Seed 43
reaches a case the model allows: an update's ``DCW_FAULT``, a trap flush in the walk's answer
cycle, and a load of the same kind and context answered from the fault register after the
flush (the answer is written at the end of its cycle; the walk was not stale). Off the fixed
seeds (the same builds run by hand on seeds 1 to 3): no model or checker error on any; edge
seeds 2 and 3 leave update bins with ADUE set unreached (walker 1's ``DCW_CHANGED``; on seed 3
also walker 1's ``DCW_WAIT`` and ``DCW_FAULT`` and both walkers' ``DCW_RETRY``), sensor seed 2
the result ``PMP of A/D update``; seed 1 on both and sensor seed 3 have no hole. The ADUE 0
read bins are reached on all of them.

With the held-walk trials: on the walkers that compared a captured 3-bit generation with the
current one, ``make test-mmu_edge`` (seed 41) failed exactly the trials with 8, 16 and 24
advances, on both TLBs and both forms, 60 errors each (the old table's page answered after the
held read: the count had wrapped and the stale walk looked current). With the stale flag:
``make test-mmu_edge`` (seed 41) PASS, 495,196 checks, no error, no coverage hole, the 36
held-walk trials checked; ``make test-mmu_sensor`` (seed 43) PASS, 608,385 checks, no error, no
coverage hole, the 36 held-walk trials checked. At the top level, ``mmu_stale_walk`` (a walk
held on AXI across a ``satp`` write and 7, then 15 fences) failed on edge-application before the
flag (``a_stale_no_merge`` in the first run: the load after the fences merged into the held
walk) and passes on both configurations with it; the sensor-gateway fences do not wait for the
held walk there, since the program's code and data use global entries that its ASID fences
keep. The earlier ``mmu_*`` and ``rand_mmu_*`` programs pass on both configurations.

Not covered: the real D-cache (its walker port is a model written from doc/dcache.rst; the
cache's own side of the port is checked by ``test-dcache`` and the top-level programs);
``menvcfg.ADUE`` changed while a walk is in flight (it changes only between phases, with no walk
in flight); ``stval`` (the MMU answers a fault kind; the IFU and LSU report the VA);
``mmu_csr_events_o``; PMP changes while walks are in flight; reset under traffic.

Not built
---------

* An A/D update whose line fill fails (``DCW_FAULT`` in URSP) is reached by no top-level
  program: the testbench's error windows fail the walk's own PTE read first, and an error
  injected on one line of normal memory (the device's ``RDERR_LINE``) is not known to the
  co-simulation's Spike, which would not fault. The MMU unit testbench's directed A/D update
  fault trials and the D-cache unit test's walker trials reach it; the bound checker
  ``a_dc_ad_fault`` checks the walker's answer.

What was run for the D-cache walker path, the A/D update and the exact fetch PMP: the nine
``mmu_*`` programs (``mmu_ad``, ``mmu_ptstore`` and ``mmu_pmp_fetch`` among them) and
``isa_ldst``, ``isa_amo``, ``fence_order``, ``fencei_smc``, ``trap_mem``, ``trap_fetch``,
``csr_rules``, ``axi_err``, ``pm_qch_accept`` and ``perf_ptrchase`` on both configurations
through the Spike co-simulation (Spike with ``_svadu``), with the bound checkers on; the
standalone Spike ``--log-commits`` cross-check of the edge-application retire logs of those
programs; ``test-spike_programs``; the unit tests ``test-mmu_pmp``, ``test-mmu_tlb``,
``test-csr``, ``test-dcache``, ``test-dcache_sensor``, ``test-ifu_fetch`` and
the LSU bring-up test of the time (since replaced by ``test-lsu_<cfg>``); lint and the Yosys elaboration of both configurations. Not run:
synthesis and timing (the path estimates above are not measured), the rest of the top-level
suite, the MMU unit testbench of translation (not written).

What was run for selective ``sfence.vma`` in the L2 TLB, the exact D bit, the failing A/D fill
and read-only FIOM: ``mmu_sfence_sel`` and ``mmu_dirty_irq``, the nine other ``mmu_*``
programs, ``rand_mmu_1`` to ``rand_mmu_3``, ``axi_err``, ``trap_mem`` and the five ``irq_*``
programs on both configurations through the Spike co-simulation with the bound checkers on,
and ``csr_rules`` and ``csr_access`` on both, ``csr_custom`` and ``csr_counters`` on
edge-application; the standalone Spike ``--log-commits`` cross-check of the retire logs of
both configurations of the other ``mmu_*`` programs (``mmu_sfence_sel`` reads event
counters, ``mmu_dirty_irq`` the testbench device), ``rand_mmu_*``, ``axi_err`` and
``trap_mem``; ``mmu_dirty_irq`` on the reference core of the scoreboard self-test; the unit
tests ``test-mmu_pmp``, ``test-mmu_tlb``, ``test-mmu_edge``, ``test-mmu_sensor`` and
``test-csr``; lint and the Yosys elaboration of both configurations. Not run: synthesis and
timing of the L2 TLB's fence logic (a set decode and an AND with the superpage bits per valid
bit, not measured), the rest of the top-level suite, the scoreboard self-tests as a whole.
