Memory management unit
======================

The MMU (``rtl/mmu``) translates Sv39 virtual addresses for fetch and for loads and stores,
walks page tables, and checks PMP and PMA. Status: specified; the RTL is not built yet (see
``known_issues.rst``). Until it lands, the fetch unit and the LSU translate in Bare mode through
their TLB port groups (physical address = virtual address bits 55:0, a non-zero bit above 55
is an access fault) and the core runs M-mode code only; ``satp`` is stored with its WARL rules
and an Sv39 write has no effect on translation yet.

.. contents::
   :local:

Parts and sizes
---------------

============== ================= =====================================================
part           edge / sensor     organisation
============== ================= =====================================================
ITLB, DTLB     32 / 8 entries    fully associative flops, 4 KiB, 2 MiB and 1 GiB pages,
                                 pseudo-LRU; one module ``wk_tlb`` used twice
L2 TLB         512 / 64 entries  4-way set-associative in ``wk_ram_1p``, 4 KiB and
                                 2 MiB pages (1 GiB pages live in the walk cache)
walkers        2 / 1             each one walk at a time; duplicate misses merge
walk cache     8 / 4 entries     non-leaf PTEs (level 2 and level 1) with their ASID
PMP            8 regions         TOR, NA4, NAPOT, lock; granularity 4 bytes
PMA            table in wk_pkg   cacheable main memory regions; all else device
============== ================= =====================================================

Translation
-----------

Fetch: the ITLB is read with the fetch PC in F1 in parallel with the I-cache tag and data
read (VIPT, index within the page offset); F2 compares the physical tag with the ITLB's PPN.
Loads and stores: the DTLB is read in M2 with the virtual address computed in M1, in parallel
with the D-cache arrays (the synonym bit is a virtual index bit); M3 compares. A TLB hit adds
no cycle. The effective privilege of loads and stores comes from ``wk_csr_state_t``
(``ld_st_priv`` with MPRV), with SUM and MXR; permissions (R, W, X, U, A, D) are checked from
the cached PTE bits. A missing A bit, or a missing D bit on a store, is handled by the walker
(see A/D update).

Miss: a TLB miss sends the virtual page to the L2 TLB (one read, two cycles with the compare);
an L2 TLB miss allocates a walker unless a walker already walks the same virtual page, in
which case the requester waits on that walker (merging). A fetch miss holds the fetch unit; a
load or store miss sends the op back to the LQ/SQ to replay when the walker answers (the same
wakeup as a cache fill).

Walks
-----

A walker starts at the deepest hit of the walk cache or at ``satp.PPN``, reads one 8-byte PTE
per level through the D-cache (a probe; on a miss, an uncached read over AXI with the walker's
ID, without allocating), and checks each PTE as the privileged specification says (V, R/W
reserved combination, leaf at each level with the superpage alignment, the reserved and
N/PBMT bits zero). The result is a leaf (installed in the L2 TLB and the requesting TLB) or a
page fault of the original access (instruction, load or store/AMO page fault, ``tval`` the
virtual address). PMP is checked on every PTE address (access fault of the original access on
failure); an AXI error on a PTE read is an access fault of the original access.

A/D update: when the leaf's A bit is clear, or D is clear for a store, the walker performs an
atomic read-modify-write of the PTE in the D-cache that re-checks the PTE (it must still be
the same valid leaf) and sets the bits, the same behaviour as Spike's hardware A/D update in
the configuration the testbench runs it in; the walk then completes with the updated PTE.

sfence.vma and satp
-------------------

``sfence.vma`` (at the ROB head) and ``satp`` writes invalidate the TLBs and the walk cache
selectively as the privileged specification defines (by virtual address and/or ASID; an
ASID-selective fence keeps global mappings; ``rs1`` and ``rs2`` both x0 flushes everything) and
advance a generation count.
A walk in flight when the generation advances completes its memory reads but installs
nothing, and its requester retries: this is the corner case of a fill returning after a satp
write or sfence.vma.

PMP and PMA
-----------

PMP is checked for fetch (F2), loads and stores (M3, from the physical address of the DTLB
and the PMP configuration decoded into address ranges in flops, so the check is a comparison
and adds no stage) and PTE reads. Regions are prioritised by index; a locked region applies to
M mode. An access that fails is an access fault with ``tval`` the virtual address. The PMA
table makes an access cacheable or device; fetch from device memory and AMO/LR/SC to device
memory are access faults.

Interfaces
----------

===================================== =================================================
signal group                          meaning
===================================== =================================================
``ifu_mmu_itlb_*`` / ``mmu_ifu_*``    fetch translation request (F1) and result (F2)
``lsu_mmu_dtlb_*`` / ``mmu_lsu_*``    load/store translation request (M2) and result (M3)
``mmu_dc_probe_*`` / ``dc_mmu_*``     PTE probe and A/D read-modify-write in the D-cache
``mmu_biu_walk_*`` / ``biu_mmu_*``    PTE reads over AXI, one per walker
``csr_state_i``                       privilege, MPRV, SUM, MXR, satp, PMP configuration
``flush_i``, ``rob_mmu_sfence_*``     sfence.vma operands, satp write
``mmu_pmu_busy_o``                    clock-gate enable for the walkers
===================================== =================================================
