L1 data cache
=============

The L1 data cache (``rtl/dcache``, top ``wk_dcache``) serves the load-store unit: one access
per cycle in the memory pipeline (M2 array read, M3 compare), line fills from the bus
interface, write-backs, a stream prefetcher and a clean engine, and the PTE reads and A/D
updates of the page-table walkers. It runs on ``clk_i`` with the synchronized active-low reset
``rst_ni``. Sizes are parameters that default from ``wk_cfg_pkg`` and are
checked at elaboration. The LSU side of every interface is described in the load-store unit
section; this section gives the cache's own rules, enough to write a reference model of it.

.. contents::
   :local:

Organisation
------------

================== ========================== ==========================================
item               edge-application           sensor-gateway
================== ========================== ==========================================
size, ways         32 KiB, 4 ways             4 KiB, 2 ways
sets               128 (index VA[12:6])       32 (index VA[10:6])
synonym bits       1 (VA[12])                 none
tag                PA[55:12], 44 bits         PA[55:11], 45 bits
data               8 banks of 512 x 64 bits,  8 banks of 64 x 64 bits, three
                   two ``fakeram_256x64``     ``fakeram_64x22`` each (24 macros,
                   each (16 macros)           ``MACRO``: flops would be 4,096 bits
                                              per bank)
tag array          4 x 2 x (64 x 44), banks   2 x (32 x 45), one
                   by the synonym bit, one    ``fakeregfile_32x46`` per
                   ``fakeregfile_64x64`` per  way; two copies (4 macros)
                   way and bank; two copies
                   (16 macros)
MSHRs              4                          1
write-back buffer  2 lines                    2 lines
stream prefetcher  4 streams, 8 lines ahead   4 streams, 8 lines ahead
================== ========================== ==========================================

Lines are 64 bytes, write-back, write-allocate, tree pseudo-LRU. Parameters: ``BYTES``
(``DCACHE_BYTES``), ``WAYS`` (``DCACHE_WAYS``), ``MSHRS`` (``DCACHE_MSHRS``), ``WBB``
(``WBB_ENTRIES``), ``PF_STREAMS`` (streams the prefetcher tracks, 1 to 8, default 4) and
``PF_DIST`` (lines a prefetch runs ahead of the stream's last demand line, 1 to 16, default
8). Elaboration checks: ``BYTES`` and ``WAYS`` powers of two, ``WAYS`` from 2 to
8, at most one synonym bit (``BYTES / WAYS`` at most 8 KiB), ``MSHRS`` from 1 to
``min(WAYS, 4)`` (the read ID space has four D-cache IDs, and every MSHR of one set must find
its own victim way), ``WBB`` from 1 to 2, and every value equal to the ``wk_cfg_pkg`` value
that sizes the shared types.

VIPT. The set index is taken from the virtual address. Index bits above the page offset
(edge: VA[12]) are *synonym bits*: one physical line could sit in two sets. The tag holds every
physical address bit from bit 12 (or from the top index bit, if lower) upward, so a tag
compare against the physical address is exact whichever set the line sits in. Every access
reads the tags of its set and of the other synonym set (the *alias set*) in M2, and a miss
that finds its line in the alias set at M3 evicts that copy before it fetches the line (alias
check), so a physical line is cached at most once.

Modules
~~~~~~~

One module per file in ``rtl/dcache`` (file list ``rtl/dcache/wk_dcache.f``, in dependency
order):

=================== ==========================================================================
module              function
=================== ==========================================================================
``wk_dc_pkg``       interface types (LSU, walker port, fill events), pipeline op kinds, geometry
``wk_dcache``       top: the arrays, MSHRs, write-back buffer, clean engine, prefetcher and
                    access pipeline wired together; the wake-up and busy outputs
``wk_dc_tag``       tag RAMs (per way, by synonym bit), valid, dirty, prefetched and
                    pseudo-LRU flops, victim choice of M3 and of the prefetch allocation
``wk_dc_data``      eight data banks, bank arbitration of the M2 read, write buffer and fill
                    write
``wk_dc_pipe``      access pipeline: M3 compare (own and alias set), way select, LSU outcome,
                    allocation (demand and prefetch), prefetch training, evictions and clean
                    reads at M3, dirty and pseudo-LRU updates, store merge
``wk_dc_slot``      M1 slot arbitration, M2 register and array reads, install cycle, M3
                    register
``wk_dc_walk``      walker ops at M3 (outcomes), fill-failed records, results per walker
``wk_dc_wbuf``      M4 (AMO ALU, A/D compare) and the write buffer, store-done pulse
``wk_dc_amo``       AMO ALU
``wk_dc_mshr``      MSHRs: lookup, allocation, steps, line reads, beats, fill events, frees
``wk_dc_fillsel``   choice of the fill write of the cycle over every MSHR's beats
``wk_dc_wbb``       write-back buffer
``wk_dc_clean``     clean engine
``wk_dc_pf``        stream prefetcher (stream table, offer)
``wk_dc_pfchk``     the offered line's presence check (the prefetcher's tag copy) and PMP
                    check, before its MSHR allocation
=================== ==========================================================================

Arrays
~~~~~~

* **Tags**: ``wk_ram_1r1w`` per way (``SETS`` x tag bits), one read port and one write port,
  built from the platform's register-file macros (the wrapper's ``MACRO`` parameter: below
  its flop limit the wrapper would build flops, and a tag array read by every access is a
  large flop array with its read multiplexers: 113,377 flop cells in the edge-application
  netlist). Edge-application: each way's bank is 64 x 44 bits in one ``fakeregfile_64x64``
  (20 bits unused); sensor-gateway: each way is 32 x 45 bits in one ``fakeregfile_32x46``.
  (One word of all ways per bank would need fewer macros, 64 x 176 bits in three, but an
  install writes one way and the wrapper writes whole words, so it would need the other ways'
  tags read first.) The read port serves the lookup of the access in M2 (every way of the
  set), the write port the install, which thus takes no pipeline slot (below). With a synonym
  bit each way's tags are two RAMs of ``SETS/2`` words, one per value of the synonym bit, both
  read at the same address (the index bits below the synonym bit) in every M2 read: one
  returns the set's tags, the other the alias set's; the registered synonym bit selects at
  M3. An install writes the bank of its set only. Every read reads both halves, which is the
  price of an alias check without an extra slot.
* **Prefetcher's tag copy**: a second set of the same RAMs, written by every install with the
  same word (the install is the only tag write), read only by the stream prefetcher's
  presence check (stream prefetcher section). Evictions and clean victims change only the
  valid bits, which both readers take from the flops.
* **Tag readers.** The M2 lookup reads copy 0 in its M2 cycle. Every other reader: the alias
  check is part of the M2 lookup (both synonym halves are read by every M2 read); a walker op
  takes an M2 slot like an LSU access (it needs the data banks as well); an eviction (alias
  copy or dirty victim) and a clean read take an M2 slot (they read the whole line from the
  banks in the same cycle, and only a slot gives them all eight banks); the prefetcher's
  presence check reads its own copy. So no reader but those that need the banks anyway costs
  a load a slot, and a prefetch costs none: with one read port, the check would need a cycle
  without an M2 op, and a streaming load loop leaves none (the check of the design before this
  one, made in such cycles after the allocation, held a prefetch MSHR until then). The copy
  costs 8 macros in edge-application (2 in sensor-gateway); a check sharing the install's
  tag-write cycle would need the read port in that cycle, which belongs to the M2 op.
* **Valid, dirty, prefetched and pseudo-LRU bits in flops** (``SETS`` x ``WAYS`` each,
  ``WAYS-1`` tree bits per set), read at M3 with the current state (valid bits of the set and of
  the alias set), so a change at the end of one cycle is seen by the access in M3 in the next.
  The prefetched bit marks a line a prefetch brought that no demand access has used yet.
* **Data**: eight ``wk_ram_1p`` banks of 64-bit words without write mask, RAM macros in both
  configurations (edge-application: each 512 x 64 as two ``fakeram_256x64`` macros;
  sensor-gateway: each 64 x 64 as three ``fakeram_64x22``, through the wrapper's ``MACRO``,
  since a flop bank there was 26,500 cells). Word *k* (address
  bits [5:3]) of way *w* lives in bank *k* XOR *w*, at bank address {set, *w*}. A load reads
  word *k* of every way at once (banks *k* XOR *w*, one per way, all different); a whole line
  of one way is read or written in one cycle (its eight words are in eight banks); a fill beat
  (two words) uses two banks; a store one.

Pipeline
--------

============ ==============================================================================
stage        work in the cycle
============ ==============================================================================
M1           slot arbitration: one access is granted the M2 slot (an eviction, a clean read, a
             walker op, else the LSU request); the request is registered into M2
M2           tag RAM read of every way of the set and of the alias set; data bank reads;
             per-bank arbitration against the write buffer and the fill writes; the LSU drives
             the physical address and the kill for its access
M3           tag compare with the M2 physical address (own set and alias set), valid bits,
             hit way; way select of the data (one AND-OR over the banks, select = hit way
             rotated by the word index); MSHR match; write-back-buffer match; outcome; MSHR
             allocation and victim choice (a clean victim is invalidated here); valid, dirty,
             prefetched and pseudo-LRU updates; store merge into the write buffer; AMO operands
             registered
M4           AMO only: the AMO ALU computes the new value into the write buffer (a walker's
             A/D update: the compare with the PTE the walk read, and the A/D set)
write buffer one entry (set, way, word, 64-bit word): written into its bank in the first
             cycle its bank is free of the M2 read, or when it waited a cycle (then it wins)
install      its own cycle, beside the slot: tag write (write port of both tag copies),
             valid, pseudo-LRU, MSHR free, in any cycle whose M2 tag read is not to the same
             RAM word
prefetch     the offered line's tag-copy read and PMP check (cycle of the offer), then its
             presence compare and MSHR allocation (next cycle), beside the slot (stream
             prefetcher section)
============ ==============================================================================

Slot arbitration (M1, fixed priority): eviction, clean read, walker op, LSU (see `Walker
port`_). The grant to the LSU, ``lsu_dc_req_gnt_o``, depends only on the cache's registered
state, not on the request. Only two kinds of internal op use the slot: evictions (a dirty
victim or an alias copy) and clean reads. A line fill costs the slot nothing: its data goes
through the fill write path of the banks, its tag through the tag RAMs' write port, and a
prefetch is checked on its own tag copy and allocates its MSHR directly. Eviction and clean reads are
granted only when no store write or AMO is in M2, M3, M4 or the write buffer (the line read must
include every accepted write), when no other eviction or clean read is in M2 or M3, and when
the write-back buffer has a free entry.

Install cycle. An MSHR whose four beats are written and reported installs at an edge of its
own: tag write through the write port (both copies), valid set, prefetched bit, way made most
recent (not for a line marked prefetched: see step 7), MSHR freed (free pulse), all at that
edge. It waits while the M2 tag read of the cycle is to the same RAM word: its
set, or with a synonym bit its alias set, which shares the word address. So the read returns the
tag that the valid bits say at its M3 (old tag and invalid way, or, one cycle later, new tag and
valid way), without relying on the RAM's read-during-write behaviour. An access in M3 during the
install cycle read the old tags: the way is still invalid for it and the MSHR still matches, as
before the install.

Bank arbitration (M2): the M2 access reads its banks (a load, store write or AMO: the four
words *k* of the set; an eviction or clean read: the eight words of one way; a store probe, a
probe: none). The write buffer and one fill write (one beat, two banks) write their banks
when free. The fill write picks, over all MSHRs, the first arrived and unwritten beat whose two
banks neither the M2 read nor the write buffer take this cycle (``bank_busy_o`` of
``wk_dc_data``, from registers); else the bus beat of the cycle if its banks are free (written
in its arrival cycle). A load takes the four banks of one half of the eight (the half of word
*k*), a beat the two banks of one half (beat *j* of way *w*: banks 2\ *j* XOR *w* and
2\ *j* + 1 XOR *w*), so while a stream's loads walk one half the beats of the other half are
written. A beat waits for free banks at most four cycles; then the first arrived beat is
offered whatever its banks, loses once and, *aged*, wins its banks in the next cycle: an aged
write wins over the M2 read, which is then preempted (its outcome is ``DC_RETRY``); the write
buffer wins over a fill write. Eviction and clean reads are never preempted. So a load and a
store or fill to different banks proceed in the same cycle, a fill write costs a load its
banks only after four cycles without a free half, and no write waits more than a cycle after
it is offered regardless.

Timing at 2.5 ns. The LSU with its cache (edge-application) was synthesized with the
project's flow settings (slang front end, no ABC) and timed with OpenSTA on the ASAP7 RVT
slow-corner libraries and the macros' liberty views, ideal clock, no wire load, 500 ps on every
port: 84,700 cells (11,600 flops, 20 RAM macros), worst register-to-register arrival 1.22 ns
(slack 1.25 ns), worst port path 1.41 ns. Paths of this unit, arrival times:

* M3 tag path: tag RAM output (218 ps), 44-bit compare, AND with the valid bit, hit vector,
  pseudo-LRU update or miss decision and MSHR allocation: 1.22 ns (the worst internal path).
  The same hit vector, rotated by the word index into eight bank selects, drives the eight-way
  AND-OR of the bank words (``dc_lsu_rdata_m3_o``) into the LSU's result register.
* M3 load result in the LSU (forwarding select, alignment, extension): 1.07 ns (see the
  load-store unit section); the forwarding selection is decided in M2, M3 only multiplexes.
* Bank output to the write-back buffer: 0.51 ns; store merge into the write buffer is shorter
  than the tag path.
* M2: bank arbitration and RAM address multiplexers from registers, about 0.5 ns.

Placement and wires will lengthen these; the slack of about half the cycle leaves room for
them. No stage needed to be split.

The figures above were measured before the install moved to its own cycle and the prefetcher
to its direct allocation; those changes were not timed after synthesis (a synthesis of
``wk_dcache`` alone with the same settings was started but had not finished when this was
written). Their paths, by gate depth:

* Fill write choice (M2): the banks of the M2 read and the write buffer (``bank_busy_o``, from
  the M2 registers and the write buffer's register) select, over 16 candidate beats, the
  first whose two banks are free (an 8:1 bit select and a priority encoder), then the beat's
  way, set and 128-bit data (16:1) into the bank arbitration: about 1.2 ns, a RAM address and
  data path of the same kind as the old fixed choice plus the priority encoder.
* Install: the last fill write's go (bank arbitration) to the MSHR's install candidate, the
  compare of its set with the tag read address of the cycle (registers), and the tag RAM's
  write enable, the valid and pseudo-LRU flops and the MSHR's free: about 0.5 ns after the
  fill write's go.
* Prefetch allocation: enabled only without an M3 allocation, so the demand allocation's
  enable, the end of the M3 tag path (1.22 ns above), selects between the two allocations'
  fields at the MSHRs' inputs: two gate levels more on that path. The prefetch's own terms
  (the MSHR compare of its line, the victim of its set from the flops, the write-back-buffer
  compare) start from registers.
* Prefetch check stage: the tag copy's output (a macro read) and the valid flops of its set,
  eight 44-bit compares and an OR into the allocation's enable, in parallel with the M3 tag
  path; the offer's PMP check (eight regions' compares and a priority select) registered into
  the stage. The same-edge reuse adds the install's go (from registers and a set compare) to
  the prefetch allocation's enable and MSHR index. The tag RAMs in macros: a macro read
  (about 220 ps) and the wrapper's output multiplexer (the held word) before the M3 compare,
  about what the flop array's read multiplexer cost. None of this was timed after synthesis.

LSU access interface
--------------------

Request in M1: ``lsu_dc_req_valid_i`` with ``lsu_dc_req_i`` (``wk_dc_req_t``). This is an
offer for one cycle, not a valid/ready handshake: the access enters M2 at the edge where
``lsu_dc_req_valid_i`` and ``lsu_dc_req_gnt_o`` are both high; an offer that is not granted is
withdrawn or changed freely. Fields:

============ ===============================================================================
field        meaning
============ ===============================================================================
``kind``     ``DC_LOAD`` (load, LR), ``DC_STPROBE`` (store address: is the line present),
             ``DC_STWRITE`` (committed store or SC: write bytes), ``DC_AMO``
``vidx``     virtual address bits [``VIDX_W``-1:0] (set, word and byte offset)
``size``     log2 bytes (AMO: 2 or 3)
``be``       byte enables within the 64-bit word (``DC_STWRITE``)
``wdata``    ``DC_STWRITE``: data in its byte lanes; ``DC_AMO``: operand in the low bytes
``amo_op``   ``wk_op_e`` of the AMO
``priv``     privileged access, for ``AxPROT[0]`` of a fill
``atomic``   ``DC_STWRITE`` of an SC (reported with the done pulse)
``sq_idx``   ``DC_STWRITE``: the store-queue entry, reported with the done pulse
============ ===============================================================================

M2 (the cycle after the grant): ``lsu_dc_paddr_m2_i`` is the physical address of the access;
``lsu_dc_kill_m2_i`` high drops it (no response, no state change).

M3 (two cycles after the grant): ``dc_lsu_rsp_m3_o`` (``wk_dc_rsp_t``: ``valid``, ``outcome``,
``mshr``), ``dc_lsu_rdata_m3_o`` (the 64-bit word of the hit way), ``dc_lsu_fbdata_m3_o`` (the
64-bit word from a fill buffer). ``valid`` is high exactly for a granted, not killed access.

Outcomes, by kind (``L`` is the line of the physical address, ``m`` the MSHR that holds it):

============ ================================================================================
kind         outcome
============ ================================================================================
any          ``DC_RETRY`` when the M2 read was preempted, or (``DC_STWRITE``) when the write
             cannot be accepted (below). Nothing changes; the LSU offers the access again.
DC_LOAD      ``DC_HIT``: ``rdata`` is the word. Else ``m`` exists: its beat holding the word
             has arrived without error: ``DC_FILLBUF``, ``fbdata`` is the word; arrived with
             error: ``DC_FAULT``; not arrived: ``DC_MISS`` with ``m`` (the word comes with the
             fill event of that beat). Else a free MSHR is allocated: ``DC_MISS`` with the new
             ``m``; none free: ``DC_FULL``.
DC_STPROBE   ``DC_HIT``: present, or ``m`` exists and all four beats arrived without error.
             Else ``DC_MISS`` with ``m`` (existing or allocated): wait for its free event,
             which carries the error flag. ``DC_FULL`` as for loads.
DC_STWRITE   ``DC_HIT``: accepted into the write buffer; it is written later and reported by
             ``dc_lsu_done_o``. Accepted only if the write buffer is empty or is written in
             this cycle and no AMO is in M4. A ``DC_STWRITE`` that is in M2, or is granted,
             in a cycle where a ``DC_STWRITE`` in M3 is not accepted is answered ``DC_RETRY``
             (and so refuses the next one in turn): store writes are accepted in request
             order. The requester offers a refused write again only after all its granted
             writes have been answered.
             Miss: ``DC_MISS`` with ``m`` (existing or allocated; wait for its free event, then
             offer again) or ``DC_FULL``.
DC_AMO       ``DC_HIT``: ``rdata`` is the old word; M4 computes and writes the new word, done
             pulse with ``atomic`` and the new word. Accepted only with the write buffer
             empty or written in this cycle and no AMO in M4 (two AMOs to one word apply in
             order), else ``DC_RETRY``. Miss as for ``DC_STWRITE``.
============ ================================================================================

A hit updates the pseudo-LRU bits of the set (the hit way becomes most recent). An accepted
store write or AMO sets the line's dirty bit at M3. Data visibility: a ``DC_LOAD`` sees every
write whose done pulse came in a cycle before the load's M2 cycle and no write whose done pulse
comes in or after it; a ``DC_STWRITE`` or ``DC_AMO`` merges over the write buffer's word when it
holds the same word, so writes to one word apply in acceptance order.

Store-write completion: ``dc_lsu_done_o`` (``wk_dc_done_t``: ``valid``, ``atomic``, ``sq_idx``,
``wdata``) pulses in the cycle the write buffer writes its bank, in acceptance order; ``wdata``
is the whole new 64-bit word.

Walker port
~~~~~~~~~~~

The page-table walkers of the MMU read PTEs and make their A/D updates through the cache
(doc/mmu.rst, Walker memory path, A and D bits). Ports: ``mmu_dc_walk_valid_i`` with
``mmu_dc_walk_req_i`` (``wk_dcw_req_t``: ``kind``, walker ``id``, PTE ``paddr``, synonym
bit ``syn`` of the set to probe, and for an update the PTE value ``pte`` the walk read and
``set_d``), ``dc_mmu_walk_ready_o`` (valid/ready: the op enters M2 at the edge where both are
high; ready depends only on registered state), ``dc_mmu_walk_rsp_o[id]`` (``wk_dcw_rsp_t``:
``valid``, ``outcome``, ``data``, one result per op, on the walker's own index) and
``dc_mmu_walk_wake_o`` (an MSHR was freed or a write-back was answered this cycle). The walker
ops use the M2 slot, the tag compare of both synonym sets and the data banks like an LSU access;
their set index is the physical index with ``syn`` as the synonym bit, their tag and offset
come from ``paddr`` (an op of a walker is physically addressed: it has no M2 address from the
LSU and is never killed).

Priority and starvation. A walker op comes after the eviction and clean-read ops, and before
the LSU; installs and prefetch allocations take no slot and never hold it up. The walkers hold
their offer until taken and have one op in flight each, so they take at most two slots in
three (two walkers, a result two cycles after the grant), and the LSU is never locked out. A
walker offer waits only in a cycle where an eviction or clean read is granted, and such an op
is granted only while no other one is in M2 or M3: the two cycles after a grant grant none.
So an offer waits at most one cycle. The bound checker ``wk_dc_walk_sva`` asserts that an
offer is taken within 2 cycles, that the LSU is not granted while a walker offers, one op per
walker in flight and a result only for it, and that a walker's write never pulses
``dc_lsu_done_o``.

``DCW_RD`` (read of the 8-byte PTE, no allocation), outcome at M3:

============ ================================================================================
outcome      when
============ ================================================================================
DCW_RETRY    the M2 bank read was preempted, or an AMO is in M4 (its word is not in the write
             buffer yet): offer again
DCW_DATA     hit: the word of the hit way, with the write buffer's word merged when it holds
             the same word (every accepted store and AMO is seen); or an MSHR holds the line
             and the beat with the word arrived without error: the line-buffer word (stores to
             the line wait for its install, so the buffer is current)
DCW_WAIT     an MSHR holds the line and the beat has not arrived, or the write-back buffer
             holds the line (memory is stale until its write response): offer again after
             ``dc_mmu_walk_wake_o``. Waiting, not serving from the write-back buffer, keeps
             its data read port to the MSHR copy (step 3 of an MSHR)
DCW_FAULT    an MSHR holds the line and the beat arrived with a bus error
DCW_ALIAS    the line is in the other synonym set: offer again with ``syn`` toggled
DCW_MEM      in none of these: the walker reads memory over AXI (its own bus-interface port
             and ID); nothing is allocated
============ ================================================================================

``DCW_AD`` (A/D update) is an AMO to the PTE's word without an LSU: it hits and is accepted
under the AMO rule (write buffer empty or written this cycle, no AMO in M4; else
``DCW_RETRY``), or misses: an MSHR holds the line (``DCW_WAIT``), a free MSHR is allocated (as
for any miss, with the alias eviction and write-back-buffer copy: ``DCW_WAIT``), or none is free
(``DCW_WAIT``; it counts as a waiting demand miss for the prefetcher's last-MSHR rule). An
accepted update sets the line's dirty bit at M3 like any accepted write, registers the old word,
and at M4 compares it with ``pte``: equal, the word with A (bit 6) and, with ``set_d``, D (bit 7)
set goes to the write buffer, and ``DCW_DONE`` with the new word comes in the cycle the write
buffer writes its bank (no ``dc_lsu_done_o`` pulse); different, nothing is written and
``DCW_CHANGED`` with the word comes at M4. The compare is a 64-bit equality on M4 registers,
next to the AMO ALU, which is longer.

A fill that fails. The MSHR of an update's line may free with a bus error (SLVERR or DECERR on
a beat): nothing is installed, and an update offered again would only allocate the same failing
fill. So the cache keeps a *fill-failed record* per walker ID (``wk_dc_walk``): an update
answered ``DCW_WAIT`` because it allocated an MSHR, or because an MSHR holds
its line (a demand load's or a prefetch's fill counts the same), records that MSHR and the line
(*pending*); an update of the recorded line answered ``DCW_RETRY`` keeps it. When that MSHR frees,
the record becomes *failed* if the free pulse carries the error, else it is dropped. The
walker's next update of the recorded line with a failed record is answered ``DCW_FAULT`` at M3
(no allocation, nothing written, the record dropped), and the walker raises the access fault of
the original access (doc/mmu.rst, A and D bits). Any other op of that walker (a PTE read, or an
update of another line) drops the record, so it never answers a later, unrelated update: every
walk starts with a PTE read (doc/mmu.rst, walker states), and a walk that is abandoned while it
waits (a generation change) leaves a record that the next walk's first read drops. The record
is three registers per walker (state, MSHR index, line address); its line compare is on the M3
line, in parallel with the MSHR compare.

The wake-up is every MSHR free and every write-back response: an op told to wait offers again
after the next one (a wake-up in the cycle of the outcome counts), so it never waits for an
event that has passed.

Fill events and MSHR status
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``dc_lsu_fill_o`` (``wk_dc_fill_t``: ``valid``, ``mshr``, ``beat``, ``data`` 128 bits,
  ``err``): one beat of the line of MSHR ``mshr`` arrived this cycle (from the bus interface, or
  copied from the write-back buffer). Every beat of every MSHR is reported exactly once, in the
  cycle it arrives or, for a line served from the write-back buffer, in a later cycle without a
  bus beat.
* ``dc_lsu_mshr_free_o[m]`` pulses when MSHR *m* is freed: the line is installed, or
  (``dc_lsu_mshr_err_o[m]`` high in the same cycle) a beat had an error and nothing is
  installed. A freed MSHR may be allocated again from the next cycle.
* ``dc_lsu_mshr_avail_o``: at least one MSHR is free (registered state).

Miss handling
-------------

MSHR state: line address, critical address (the physical address of the access that
allocated it), set (with its synonym bits), victim way, privilege, the steps below, the
*prefetched* mark of an MSHR a prefetch allocated and no demand access has matched, and a
64-byte line buffer with per-beat arrived, error and written flags. The line of every MSHR is
absent from the arrays (both synonym sets) from its allocation until its install, except an
alias copy that the MSHR evicts first (step 1): a demand allocation misses at M3, a prefetch
allocation's line was checked absent before it (stream prefetcher section), and only the
MSHR of a line installs it. So an access never hits a line an MSHR holds. One MSHR per line: a miss
to a line that an MSHR holds is a secondary miss and only waits (loads in the LQ, stores in the
SQ); MSHRs merge without limit.

Allocation (M3 of the miss, or the stream prefetcher's direct allocation): the lowest free
MSHR. Victim: the first
invalid way of the set not reserved by another MSHR of the same set, else the pseudo-LRU way,
else (reserved) the first way not reserved. An invalid victim needs no eviction; a valid clean
victim is invalidated at the allocation (an accepted write sets the dirty bit at its own M3,
so no write can still dirty it, and an access behind this one sees the way invalid at its
M3); only a dirty victim needs the eviction op. ``EVT_DCACHE_MISS`` pulses on
``dc_csr_events_o`` for each demand allocation, ``EVT_DC_PF_ISSUE`` for each prefetch
allocation.

The M3 of a demand allocation also knows whether the alias set holds the line (alias check,
from the M2 read of both banks) and whether the write-back buffer holds it (its duplicate-line
compare serves the M3 line when the M3 op is not an eviction). No other op can put the line
into the alias set or the write-back buffer while the MSHR holds it: only its MSHR installs the
line, and the alias copy, which is not there, is the only source of a push of that line. A
prefetch allocation checks the write-back buffer with a second compare of its own, and the
arrays (both synonym sets) in its presence check before it. Steps of an MSHR; only the
evictions use the M2 slot:

1. **Alias eviction** (the alias set held the line at M3): step 2 for the alias way, with
   the tag checked again at its M3.
2. **Eviction** of a given set and way: read the tag and the whole line (eight banks) in M2;
   at M3, if the way is valid (for an alias eviction: and still holds the MSHR's line): a dirty
   line goes to the write-back buffer, and the way is invalidated. If the write-back buffer
   already holds that line (a previous write-back still on the bus), the eviction is answered
   retry and done again later, so the buffer never holds two copies of a line.
3. **Write-back buffer copy** (after 1, or when M3 found the line there): if the write-back
   buffer holds the line, its data is copied into the line buffer (all beats arrived, no
   error; reported as fill events) and no bus read is made.
4. **Line read**: ``dc_biu_rd_valid_o`` with ``wk_line_rd_req_t`` (``paddr`` the critical
   address, ``mshr`` the MSHR index, ``instr`` 0, ``priv``); valid/ready, the payload held until
   accepted. An allocation that needs neither 1 nor 3 presents its read from the next cycle
   (the request register is loaded at the allocation edge, behind any MSHR already waiting to
   present). Beats arrive on ``biu_dc_rd_valid_i``/``biu_dc_rd_beat_i`` (no ready; critical
   beat first, then wrapping). At the 2:1 clock ratio of the integration spec a beat comes at
   most every second cycle, but the cache takes a beat in every cycle: back-to-back beats occur
   after a stall of the crossing and when the AXI clock is faster.
5. **Victim eviction** (step 2 for a dirty victim), any time after allocation; one op of an
   MSHR is in flight at a time, 1 before 5.
6. **Fill writes**: each beat is written into the victim way (two banks) once the victim is
   evicted and no beat of the line had an error; one beat per cycle
   over all MSHRs, chosen by the banks it needs (bank arbitration above).
7. **Install** when all four beats are written and reported: in its own
   cycle (install cycle above) it writes the tag, sets valid, sets the prefetched bit if a
   prefetch allocated the MSHR and no demand access has matched it, makes the way most recent
   unless it sets the prefetched bit, and frees the MSHR (free pulse) at that edge (the way was
   invalid, so its dirty bit is clear). A line marked prefetched is left where the pseudo-LRU
   bits point (its way was their victim, or an invalid way): an unused prefetch is the next
   victim of its set, and its first demand hit makes it most recent. A prefetch that runs past
   the end of a loop's data (a stream stops only ``PF_DIST`` lines after its last demand line)
   thus does not push the loop's own lines out: with the data as large as the cache
   (sensor-gateway's Fletcher program, 4 KiB in 4 KiB), a line made most recent there made each
   later miss of its set evict a line the loop still needed, and the loop missed on every line
   of every pass (see the stream prefetcher's figures). A line with an error beat is never installed: the MSHR is freed (free pulse, with error) once
   all four beats have arrived and been reported and no op of it is in flight.

The alias eviction precedes the write-back buffer copy, and only an MSHR for a line installs
that line, so the copy sees every dirty copy: a fill never reads stale data from memory.

Errors: ``err`` on a beat is passed on with its fill event; a load waiting for that beat takes
an access fault (the LSU), a load whose beat arrived without error gets its data, stores and
AMOs waiting on the MSHR see the free pulse with error. Nothing of the line is installed. A
write-back error (``biu_dc_wr_rsp_i.err``) is recorded by the bus interface; the cache frees
the entry as for a good response.

Stream prefetcher
-----------------

``wk_dc_pf`` tracks ``PF_STREAMS`` streams of sequential lines, each in one 4 KiB page, and
fills free MSHRs ahead of demand. It is enabled by ``wkctrl.STREAM_PREFETCH``
(``csr_dc_pf_en_i``, reset on); disabled, it offers nothing and drops every stream. During a
clean it offers nothing and drops every stream as well, so the quiesce that asked for the
clean finds no offer once the clean is done (no demand access trains it before the core
stops), and a standing offer counts in ``dc_pmu_busy_o`` (it may allocate an MSHR at the very
edge where the power controller would see the cache quiet).

Training. Each M3 demand access (a load or store probe not answered ``DC_RETRY``) that
missed the cache, or hit a line still marked prefetched, is registered and applied in the
next cycle with its line, its synonym bit, its privileged bit and its privilege mode (PMP
below). The lowest stream that explains
it trains: the same line as the stream's last demand line (no change); for a stream without
a direction, the next or the previous line (the direction is set: ascending or descending);
for a stream with a direction, a line up to ``2 * PF_DIST`` lines ahead of its last demand
line in that direction (the last line moves there, and the next line to prefetch stays
ahead of it); for a stream that reached the end of its page (last line within ``PF_DIST`` of
the end), the first line of the following page (the last line of the previous page,
descending), with the other synonym bit where the index has one (the adjacent page of a
virtually contiguous stream has the other VA[12]), which moves the stream to that page; lines
of that page it has offered already (below) stay offered, and it goes on from the next one. A
miss that no stream explains and no MSHR holds allocates a stream (round robin) with no
direction.

Issue. A stream with a direction offers its next line while that line is at most ``PF_DIST``
lines ahead of the last demand line, no clean is requested, and an MSHR may be taken (below),
and the line is inside the stream's page, or in the adjacent page in its direction for a
stream whose last demand access was M mode. An M-mode access is untranslated (the effective
privilege of loads and stores is M), so the lines after it in physical memory are the lines
the program reads next; the adjacent page's lines go through the same PMA (cacheable) and PMP
checks as every prefetch, and a stream of translated accesses, whose next physical page is
unknown, stops at its page end and waits for demand to cross. (Before this rule a stream
restarted at every page boundary only when demand missed there, an MSHR turnaround with
nothing in flight per 4 KiB of a streaming loop; and on edge-application the continuation
compared the synonym bit for equality, so it never matched and the stream was trained anew
from two misses.) The offer's set index takes the adjacent page's synonym bit (the other
value); its line address the adjacent page number, kept per stream (written when the
direction is set and when the stream moves to a page); the offer is registered state, with the stream's privileged bit and
privilege mode. It needs no pipeline op. The offer is taken into the *check stage*
(``wk_dc_pfchk``, one register) when that stage is empty, and the stream moves on at that
edge. In the cycle of the offer:

* the prefetcher's copy of the tags is read at the offered set (both synonym halves: the set
  and its alias set); an install writing the same word in that cycle is returned by the read
  (the RAM wrapper's read-during-write rule), one in a later cycle is seen as below;
* the line is checked against PMP with the stream's privilege mode (`Stream-prefetch PMP`_).

From the next cycle on, the stage compares its line with the tags read, under the current
valid bits of its set and of the alias set (flops):

* found (a valid way with the line's tag in either set): the line is cached; the stage
  empties and the prefetch is dropped, with no MSHR taken and no read;
* denied by PMP: the stage empties, the prefetch is dropped;
* else the stage offers the line to the direct MSHR allocation until it is taken. In that
  cycle the cache compares the line with every MSHR's (held already: taken, nothing
  allocated) and allocates the lowest free MSHR for it, with the stream's privilege, the first
  beat of its walk as critical address (offset 0 ascending, 0x30 descending), its victim chosen
  from the valid, dirty and pseudo-LRU flops of its set (a second read of them) and the
  write-back buffer checked by a second compare (held there: the line is copied, as for a
  demand miss). The allocation is not made, and the stage waits, in a cycle whose M3
  allocates (one allocation port: the demand wins), evicts or cleans (a push of the line and
  its valid clear must come before the allocation's checks), or holds a store write or AMO
  (its dirty bit, set at that edge, must be seen by the victim choice), or while no MSHR may be
  taken. The line read is presented from the next cycle, as for a demand miss.

Why a check made once stays true while the stage waits. The tags read stay on the copy's output
(the RAM holds them until its next read, at the next offer). Only an MSHR of a line installs
that line, and an MSHR holding the stage's line makes the stage's offer taken from the cycle
after that MSHR's allocation, long before its install (its memory read lies between). So no
install of the stage's line can come after the read without the stage leaving first: a line
found absent stays absent. A tag that changed since the read can only make the stage see a line
that has left (its way evicted and refilled with another line whose valid bit is set): a
prefetch dropped, never a line cached twice. An eviction of the line since the read clears its
valid bit, which the stage reads live: the line is then absent and, if the eviction pushed it
into the write-back buffer, copied from there. With one offer taken into an empty stage, a
line is checked at most every second cycle, several times the rate at which MSHRs free.

Every prefetch MSHR is thus allocated for a line absent from the arrays, as a demand MSHR is:
it serves demand accesses that match it as any MSHR (a secondary miss), writes its beats and
installs; nothing is checked after the allocation, and no prefetch of a cached line takes an
MSHR or a memory read. The stage and the offer count in ``dc_pmu_busy_o``; disabled or during
a clean, the stage empties.

The last free MSHR: demand reservation. A demand access refused for want of an MSHR (an LSU
access answered ``DC_FULL``, or a walker's A/D update finding no MSHR) starts a reservation that
holds until an MSHR has been free for 16 cycles with neither another such refusal nor a demand
allocation (each of them restarts the count). While it holds, a prefetch takes an MSHR only if
one stays free after its edge: never the last free MSHR, and, with none free, never the MSHR
installing at that edge (the same-edge reuse of the section above is then refused). So every
MSHR free while a demand waits is seen as ``dc_lsu_mshr_avail_o`` in the next cycle unless
another demand access or a walker takes it in its free cycle, and a load in ``WAIT_MSHR`` leaves
that wait at the edge after ``dc_lsu_mshr_avail_o`` (bound checker ``wk_dc_resv_sva`` bound into
``wk_dc_pipe``: a refusal starts the reservation, a prefetch under it leaves an MSHR free, a free
pulse under it gives a free MSHR in the next cycle; and ``a_wait_mshr_wake`` in
``wk_lsu_lq_sva``, on the LQ's clock). The LQ checker does not bound the wait from the free
pulse itself: a freed MSHR that another demand access or a walker takes in its free cycle is
never reported, and no checker states how often that can repeat for one load. A demand allocation restarts the count instead of
ending the reservation: several refused accesses are woken by the same free and come back one
by one (a load that is not the LQ head replays only in a cycle without an issued load), and the
first to allocate must not hand the next freed MSHR to a prefetch before the others have been
offered again. Between demand accesses the ordinary oldest-first choices of the LSU and the
cache decide; a prefetch wins a freed MSHR over a woken demand only after that demand has not
come back within 16 free cycles (then it is refused again and starts a new reservation, which
again gives it the next free). A stale reservation
(the refused access was flushed, or found its line brought meanwhile) costs the prefetcher one
MSHR for at most 16 free cycles. With one MSHR (sensor-gateway) a prefetch takes the only MSHR
only while no reservation holds.

Stream-prefetch PMP
~~~~~~~~~~~~~~~~~~~

A prefetch reads a line no instruction asked for, so it must not read a line that PMP denies
to the demand accesses that trained its stream (the load-store unit checks each demand access
itself). Each stream keeps the privilege mode of its last demand access: U for an access
without the privileged bit, else M if the effective privilege of loads and stores
(``csr_dc_ld_st_priv_i``: the privilege with ``mstatus.MPRV`` applied) is M, else S. (A
privilege change flushes the pipeline, so the two agree for a demand access at M3; a flushed
access that reaches M3 across the change takes the stricter of the two modes, S for M.) The
cache decodes the PMP registers (``csr_dc_pmp_cfg_i``, ``csr_dc_pmp_addr_i``) with the MMU's
decoder ``wk_pmp`` (a write is seen one cycle later) and checks each offered line in the cycle
of its offer with the MMU's ``wk_pmp_check``, as a load of the stream's mode:

* the check of the line's first 8 bytes decides, and
* the prefetch is denied as well if any enabled region has a bound strictly inside the line
  (a TOR bound whose word offset in the line is not 0, or a NAPOT or NA4 region smaller than a
  line that lies in it): then the words of the line may differ in their PMP decision. Without
  such a bound every word of the line is matched by the same regions, so the first word's
  decision is every word's.

A denied line is dropped in the check stage before any MSHR or read; the stream moves on, so
it skips the denied lines and continues past them inside its page. The check's result is
registered with the line into the check stage: ``wk_pmp_check`` (eight regions, two 52-bit
compares each, a priority select) and the bound compares run in parallel from the offer's
registers, about as long as the tag compare of M3.

Use. The first demand access to a line a prefetch brought counts ``EVT_DC_PF_HIT``: a hit on
a way marked prefetched (the mark is cleared), or a match on an MSHR a prefetch allocated that
no demand access had matched (the MSHR is marked as demanded, so its install does not mark
the line). A demand access that matches a prefetch MSHR waits for its beats like any
secondary miss; a prefetch never changes a value: it only brings a line as a demand miss
would, and a fill error on a prefetched line is seen only by demand accesses that match it
(they would have fetched the same line with the same error).

Timing. The stream table (4 x about 60 bits of flops) and the offer are registered state; the
offer's selection is a priority encoder over four comparisons of 7-bit offsets; training
compares the registered demand line with each stream's page (44 bits), its page plus and
minus one (two 44-bit incrementers on the registered line) and 7-bit offsets. The direct
allocation crosses M3 in one place: it is enabled only without an M3 allocation, so the demand
allocation's enable (the end of the M3 tag path) selects between the two allocations' fields
at the MSHRs' inputs, two gate levels after it; the rest (the MSHR compare of the offered
line, the victim of its set, the write-back-buffer compare) starts from registers. The check
stage's presence compare starts at the tag copy's output (a macro read, about 220 ps) and the
valid flops: eight 44-bit compares and an OR, in parallel with the M3 tag path and shorter
than it, into the allocation's enable. The tag copy's read address is the offer's set
(registers) and its read enable the offer with the stage empty (registers): no M3 term reaches
the RAM.

Sensor-gateway Fletcher figure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make CFG=sensor test-top_sensor_perf_fletcher`` (Fletcher-64 over a 4 KiB buffer, four timed
passes; sensor-gateway: 4 KiB 2-way, one MSHR). With the prefetch allocated directly and
prefetched lines installed most recent, it printed IPC 1.078 (15,311 cycles for 16,519
instructions), and the AXI agent counted 875 line reads over the whole program. A scratch
monitor bound into ``wk_dcache`` for that run (not part of the project) counted, over the whole
program (53,935 cycles): 707 prefetch allocations, of which 601 installed and 106 were dropped
by their presence probe (the line was cached), 171 demand allocations, 532 LSU answers
``DC_FULL``, and the only MSHR held by a prefetch in 37,631 cycles (70 %). The buffer did not
stay resident: the streams ran up to ``PF_DIST`` lines past its end into lines the program
never reads, each installed as most recent, and from then on every miss of a set evicted a
buffer line that the pass still needed, so each pass missed on nearly all its 64 lines and the
one MSHR, mostly held by prefetches, set the pace. With a prefetched line installed where the
pseudo-LRU bits point (Miss handling, step 7), the same target prints IPC 1.314 (12,566 cycles)
with 645 line reads over the whole program: the buffer's own lines are no longer pushed out by
unused prefetches, but prefetches of lines already cached still hold the only MSHR for a
memory read each. A variant that looked the offered line up before allocating the MSHR (with
one MSHR only, the tag read in a cycle without an M2 op) printed IPC 1.798 (9,185 cycles, 210
line reads); see `Check-first variant and the hang`_ for the hang seen with it. With the
presence check of this section (the prefetcher's tag copy, before every prefetch allocation, in
every configuration) the same target prints IPC 1.816 (9,095 cycles for 16,519 instructions;
the AXI agent counted 213 read bursts over the whole program). The figure is printed only; the
target (1.6) is judged on edge-application, which printed 2.792 before these changes. Merged
with the load-store unit's streaming changes the same target prints IPC 1.829 (9,031 cycles; 210
read bursts), and edge-application's ``make test-top_edge_perf_fletcher`` 2.792.

Check-first variant and the hang
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The variant named above (one MSHR, the offered line looked up in a cycle without an M2 op, the
allocation at its M3) stopped ``test-lsu_sensor`` (seed 12) with no commit for 20,000 cycles
and an empty ROB. Traced on the variant's RTL rebuilt unchanged (the hang depends on the random
initial state, so any added signal or monitor moved it away; the unchanged build was run under
a debugger and stopped at the watchdog, and the port trace of the test, ``+trace_from``, gave
the cycles):

* The last operations: a misaligned load at the ROB head traps (the test's last instruction),
  the ROB empties at cycle 522,751 of the test's core model. In the same cycle the done pulse
  of a random quiesce clean (the power controller's request, ``pmu_lsu_dclean_req``) arrives.
* The test's core model, in that one step, lowers the quiesce request (its done came) and, since
  the program is over, starts its end: the fence.i clean request and, by its random choice, a
  new quiesce request. Both are nonblocking assignments to the same request in one step, so
  the quiesce request never falls.
* The load-store unit's clean sequencer (``wk_lsu_evt``) has given the done and waits in its
  HOLD state for the served request (the quiesce one) to fall before it samples new requests.
  It stays in HOLD: the quiesce request stays high, the fence.i request is never sampled, and
  the core model waits for both dones. At the watchdog: sequencer HOLD with the quiesce request
  served and the fence.i request not, the cache idle (no MSHR, no clean, empty write-back
  buffer), the SQ empty.

The rule that deadlocks is the requester's: a clean request is a four-phase handshake (held until
done, lowered at the edge of its done pulse and kept low for at least one cycle before a new
request), and the test's model of the power controller breaks it when its end-of-test step
falls in the cycle of a quiesce done. The sequencer's rule is needed: a request still high after
its done may be the old one, and a clean that began before a new request (a fence.i whose
older stores are still in the SQ) must not answer it, so the sequencer cannot take a high
request after a done as a new one. The RTL requesters keep the handshake: the power
controller's request is a state of its sequencer that ends at the done, the ROB's a state of
its commit that ends at the done. The D-cache variant only moved the clean's timing: with it,
the last quiesce done of seed 12 fell in the cycle of the program's end. The directed test
``make test-lsu_clean_order`` (``dv/unit/lsu/tb_lsu_clean_order.sv``) drives the shipped
``wk_lsu_evt`` into that order: a quiesce done in the cycle the fence.i clean is requested and a
new quiesce request after one low cycle (both served, each by a clean begun after its request),
and the quiesce request held through its done (no done and no clean while it stays high, both
served once it falls). The LSU unit test's core model now keeps the handshake: in a step
whose quiesce done lowers the request, its end of program does not start (nor raise a new
quiesce request) before the next step, so the request is low for at least one cycle, as the
power controller's and the ROB's are.

The check of this section (the prefetcher's tag copy) does not have the variant's timing, and
the LSU unit tests pass with it on seeds 1 to 16 (sensor-gateway) and 1 to 8 (edge-application):
the binaries of ``make test-lsu_sensor`` and ``make test-lsu_edge`` run with
``+verilator+seed+N`` (the registered seeds, 12 and 11, among them). The variant's RTL on the
current load-store unit passed seeds 1 to 60 of ``test-lsu_sensor`` (the hang needs the model's
end in the cycle of a quiesce done, which no timing of those seeds gave).

MSHR occupancy
--------------

``dc_csr_occ_o`` (``wk_evt_count_t``, ``EVT_OCC_W`` = 3 bits) is the number of valid read
MSHRs at the start of the cycle (registered state, a four-input population count);
``EVT_DC_MSHR_OCC`` in ``dc_csr_events_o`` is set when it is non-zero. The core carries the
count to the CSR file; an hpm counter selecting event 17 adds it each cycle, so the mean
misses in flight over a span are the counter's increase over the cycles.

Cycle budget of a miss on a streaming read (core cycles, AXI clock at half the core clock, the
line read at once, a clean or invalid victim), by construction of the RTL; "before" is the
design before the prefetcher's check stage, the same-edge reuse and the page crossing:

================================================ ====== ====== ===============================
step                                             before now    where
================================================ ====== ====== ===============================
demand miss: M3 allocation to the line read      1      1      request register loaded at the
presented at the bus interface's port                          allocation edge
prefetch: offer to the allocation                0      1      the check stage: tag-copy read
                                                               and PMP in the offer's cycle,
                                                               compare and allocation in the
                                                               next (a stage waiting for an
                                                               MSHR holds its checked line, so
                                                               in a stream this cycle is
                                                               hidden behind the MSHR's own)
prefetch: allocation to the line read presented  1      1      as for a demand miss
read presented to the first beat's fill event    --     --     bus interface, the two AR and R
                                                               FIFO crossings and the memory:
                                                               outside the cache (27.7 measured
                                                               in the unit test at 8 AXI
                                                               cycles of memory latency)
first beat to the last beat                      6      6      one beat per AXI cycle
fill beat to the loads waiting for it            0      0      fill event in the beat's arrival
                                                               cycle; a load in M3 then is
                                                               answered from the line buffer
fill beat to the data array                      0-4    0-4    written in its arrival cycle if
                                                               its two banks are free of the
                                                               M2 read and the write buffer,
                                                               else in the first such cycle,
                                                               at most four (then it wins);
                                                               the line's last beat in its
                                                               arrival cycle (it wins)
last fill write to the free pulse                1      1      install in the next cycle, in
                                                               its own tag-write cycle
free to the next allocation by a prefetch        1      0      a checked line waiting in the
                                                               check stage takes the MSHR at
                                                               its install edge
a stream's 4 KiB page end (M-mode streams)       ~37    0      the stream prefetches into the
                                                               adjacent page instead of
                                                               waiting for demand to miss there
================================================ ====== ====== ===============================

Not cut: the MSHR is freed in the cycle after its last beat, not at that beat's edge. Freeing at
the last beat's edge puts the beat's bank arbitration (its write must happen for the line to be
installed) in front of the tag write, the valid, pseudo-LRU and MSHR flops and the free pulse to
the load-store unit, a path a synthesis of ``wk_dcache`` alone showed 21 ps too long; and the
load-store unit would see a line's last fill event and its free pulse in one cycle, which its
side of the interface does not allow today (a line copied from the write-back buffer reports its
beats before it frees). Fills keep their bank rule: a beat waits for banks the loads do not use
(a streaming load uses four banks of one half, a beat two of the other half, see bank
arbitration), and only the line's last beat takes its banks from a load (0.23 loads per line in
the unit test, each offered again), since its write lets the MSHR go.

Before the changes of the streaming release a line cost 5 cycles in the cache plus the slot: the
install was an M2 op (2 cycles from the last fill write to the free pulse), a prefetch needed an
M2 op granted after the install (2 cycles from the free to its allocation at M3), the last beat
waited for a free bank or an aged write, and every line took two slots from the loads (install
and prefetch op), so the slot rather than the MSHRs limited the stream (3.26 MSHRs busy, 74 %).

Streaming-read figure
~~~~~~~~~~~~~~~~~~~~~

Requirement: four misses in flight at 80 % of the AXI read bandwidth. Top level:
``make test-top_edge_perf_stream`` (``perf_stream``: every double word of 128 KiB read in
order, first beat 8 AXI cycles after AR, AXI clock at half the core clock) and
``make test-top_edge_perf_stream_fast`` (the same with an always-ready slave); unit test:
``make test-dcache`` (``dc_stream_pf_lat8_*``).

Where the slot went before these changes (``perf_stream``, a scratch slot monitor bound into
the cache's pipeline and the LSU's M1 for one run, counts over the whole program, 2,048
lines): per line 8.2 loads issued, 1.0 install op and 1.0 prefetch op in the slot, 1.9 LSU
offers refused for them, 1.05 loads preempted by an aged fill write (``DC_RETRY``), and 2.5 LQ
replays in all (the refused and preempted loads offered again); 13.3 cycles per line, 60.1 %
of the R channel, 2.56 read MSHRs busy on average (``EVT_DC_MSHR_OCC``). The fast run: 61.5 %,
1.88 busy.

Measured on the design before the prefetcher's check stage, the same-edge reuse and the page
crossing: ``perf_stream`` 76.1 % of the R channel with 3.56 read MSHRs busy, ``perf_stream_fast``
74.8 % and 2.65 busy (the known-issues list of that design); the unit test 87 % and 3.81 busy
at the same latency. With this design ``perf_stream`` prints 61.4 % with 2.56 MSHRs busy (13.0
cycles per line; every line was prefetched, 0.999 prefetch hits per line): worse, not traced
on that tree alone; ``perf_stream_fast`` printed 99.4 % with 2.73 busy. Merged with the
load-store unit's streaming changes (load-store unit, Streaming-read figures) the same targets
print 99.2 % with 3.848 busy (``make test-top_edge_perf_stream``, 8.061 cycles per line, no
load refused for want of an MSHR) and 99.2 % with 2.732 busy (``perf_stream_fast``), with and
without the demand reservation of `Stream prefetcher`_ (identical cycle counts): the suspect
once named for the loss (a prefetch reusing an MSHR at its install edge while a refused load
waits for ``dc_lsu_mshr_avail_o``) does not occur in these runs; the reservation closes it as
a liveness rule. Of the cache alone: sensor-gateway's ``perf_stream`` 24.9 % with its one MSHR
(23.4 % before; not run on the merged tree). The unit test (``make test-dcache``, seed 61)
prints 88 % and 3.98 busy (``dc_stream_pf_lat8_*``, ascending and descending alike), with 965 of
its 1,114 prefetch allocations taking the MSHR that installed in the same cycle. With a fast
memory the MSHRs turn over so quickly that the mean busy count stays below 3.5 at any bandwidth
the one load port can consume (Little's law: 3.5 busy at a hold of about 29 cycles needs a line
every 8.3 cycles, 96 % of the R channel).

Write-back buffer
-----------------

``WBB`` entries, each a line address and 512 bits of data. An eviction or clean read pushes a
dirty line at its M3. The oldest entry not yet sent is presented on ``dc_biu_wr_valid_o`` with
``wk_line_wr_req_t`` (``paddr`` the line address, ``wbb`` the entry index, ``data``) and held
until ``dc_biu_wr_ready_i``; the entry stays until its response ``biu_dc_wr_valid_i`` with
``biu_dc_wr_rsp_i.wbb``. Lines of entries are all different. A miss to a line in the buffer
is served from it (step 3).

Clean engine
------------

``lsu_dc_clean_req_i`` (level, held until done) starts a clean: the engine finds the first set
with a dirty way (a priority encoder over the per-set OR of the dirty bits, so clean sets are
skipped) and its first dirty way, and issues a clean read through the M2 slot: at M3 the line
goes to the write-back buffer and its dirty bit is cleared (it stays valid). One clean read is
in flight at a time. When no dirty bit is set, no clean read is in flight and the write-back
buffer is empty, ``dc_lsu_clean_done_o`` pulses for one cycle; the requester then lowers the
request. Stores must not be written during a clean (the LSU drains the SQ first), else the
clean lasts until they stop.

AMO ALU
-------

M4 computes, on the 32-bit lane (``size`` 2, selected by address bit 2) or the whole word: swap,
add, xor, and, or, signed and unsigned min and max of the old value and the operand, and merges
the result into the word for the write buffer. The old word goes to the LSU at M3.

Ports of wk_dcache
------------------

=============================== ===== ===================================================
port                            dir   meaning
=============================== ===== ===================================================
``clk_i``, ``rst_ni``           in    clock, asynchronous active-low reset
``lsu_dc_req_valid_i``          in    M1 access offer ``lsu_dc_req_i`` (``wk_dc_req_t``)
``lsu_dc_req_gnt_o``            out   the offer enters M2 at this edge
``lsu_dc_paddr_m2_i``           in    ``wk_paddr_t`` of the access in M2
``lsu_dc_kill_m2_i``            in    drop the access in M2
``dc_lsu_rsp_m3_o``             out   ``wk_dc_rsp_t`` of the access in M3
``dc_lsu_rdata_m3_o``           out   hit word (64 bits)
``dc_lsu_fbdata_m3_o``          out   fill-buffer word (64 bits)
``dc_lsu_done_o``               out   ``wk_dc_done_t``: a store write or AMO reached its bank
``mmu_dc_walk_valid_i``         in    walker op ``mmu_dc_walk_req_i`` (``wk_dcw_req_t``)
``dc_mmu_walk_ready_o``         out   the walker op enters M2 at this edge
``dc_mmu_walk_rsp_o[2]``        out   ``wk_dcw_rsp_t`` per walker ID
``dc_mmu_walk_wake_o``          out   an MSHR freed or a write-back answered
``dc_lsu_fill_o``               out   ``wk_dc_fill_t``: fill beat event
``dc_lsu_mshr_free_o[MSHRS]``   out   MSHR freed
``dc_lsu_mshr_err_o[MSHRS]``    out   with the free: the fill had an error
``dc_lsu_mshr_avail_o``         out   an MSHR is free
``lsu_dc_clean_req_i``          in    clean every dirty line, held until done
``dc_lsu_clean_done_o``         out   clean finished (one-cycle pulse)
``dc_biu_rd_valid_o``           out   line read ``dc_biu_rd_req_o`` (``wk_line_rd_req_t``)
``dc_biu_rd_ready_i``           in    line read accepted
``biu_dc_rd_valid_i``           in    fill beat ``biu_dc_rd_beat_i`` (``wk_line_rd_beat_t``)
``dc_biu_wr_valid_o``           out   write-back ``dc_biu_wr_req_o`` (``wk_line_wr_req_t``)
``dc_biu_wr_ready_i``           in    write-back accepted
``biu_dc_wr_valid_i``           in    write-back response ``biu_dc_wr_rsp_i``
``csr_dc_pf_en_i``              in    stream prefetcher enable (``wkctrl``)
``csr_dc_pmp_cfg_i``            in    pmpcfg bytes of the PMP regions (stream-prefetch PMP)
``csr_dc_pmp_addr_i``           in    pmpaddr words of the PMP regions
``csr_dc_ld_st_priv_i``         in    effective privilege of loads and stores (``wk_priv_e``)
``dc_csr_events_o``             out   ``wk_events_t``: ``EVT_DCACHE_MISS``,
                                      ``EVT_DC_PF_ISSUE``, ``EVT_DC_PF_HIT``,
                                      ``EVT_DC_MSHR_OCC``
``dc_csr_occ_o``                out   busy read MSHRs (count of ``EVT_DC_MSHR_OCC``)
``dc_pmu_busy_o``               out   an MSHR, write-back entry, clean, pipeline op,
                                      prefetch offer or prefetch check is active
=============================== ===== ===================================================

The request, response and event types are in ``wk_dc_pkg`` (``rtl/dcache/wk_dc_pkg.sv``).
Combinational paths from inputs to outputs: ``lsu_dc_kill_m2_i`` and ``lsu_dc_paddr_m2_i`` only
into M3 registers; ``biu_dc_rd_beat_i`` to ``dc_lsu_fill_o`` (the beat is reported in its
arrival cycle); none other.

Reset: every valid, dirty, pseudo-LRU, MSHR, write-back and pipeline valid bit is cleared;
tags, data and line buffers are not reset.

Assertions
----------

Bound checkers in ``dv/assertions/dcache`` (``wk_dcache_bind.sv``):

* ``wk_dc_mshr_sva``: no two valid MSHRs hold the same line; an allocation takes a free MSHR
  for a line no MSHR holds; a fill beat only for an MSHR that sent its read, each beat once;
  the line read request holds its payload until accepted; an install only of a valid MSHR
  whose four beats have arrived.
* ``wk_dc_wbb_sva``: no two write-back entries hold the same line; a push only into a free
  buffer without a copy of its line; the write-back request holds its payload until accepted;
  a response only for an entry that was sent.
* ``wk_dc_pf_sva``: the offer is taken only while it stands, no offer while disabled, known
  control state.
* ``wk_dc_pfchk_sva``: an offer is taken only into the empty check stage; the stage offers its
  line to the allocation only with the line absent from the tags read and PMP passed, and is
  taken only while it offers; nothing taken while disabled; known control state.
* ``wk_dc_walk_sva`` (``wk_dc_walk_bind.sv``, bound into ``wk_dc_pipe``): the walker port rules
  of `Walker port`_ (offer taken within 2 cycles, no LSU grant while a walker offers, one op per walker in flight, a result only for it, no store-done pulse from a
  walker's write).
* ``wk_dcache_sva``: ``dc_lsu_rsp_m3_o.valid`` exactly two cycles after a grant that was not
  killed in M2; the write buffer and a fill write never write the same bank in a cycle; clean
  done only while requested; control outputs never unknown.

Known limitations
-----------------

* The alias check and alias eviction are built but cannot be exercised through the LSU until
  translation exists: in Bare mode the virtual index bit equals the physical one, so a line
  never sits in its other synonym set. A test of the cache alone can drive ``vidx`` and the
  physical address independently.
* The streaming figures (``perf_stream``) are limited at an 8-cycle first-beat latency by the
  MSHRs' turnaround, about 27 of whose cycles per line are spent between the line read and its
  first beat (the two clock crossings and the memory). A stream of translated (S- or U-mode)
  accesses still stops at its 4 KiB page end until demand misses the next page's first line;
  only an M-mode stream prefetches across.
* A prefetched line whose PMP decision differs between its words (a region bound inside the
  line) is never prefetched, even where the stream's mode may read it.
* A committed store whose line is refetched at drain time and whose fill then fails is dropped
  and reported (``wkbuserr`` DRAIN, the line in ``wkbuserraddr``, ``bus_error_irq_o``;
  doc/lsu.rst, Drain): the SQ never waits on a line whose fills fail.
