Registers
=========

Every control and status register (CSR) that Wicklow-CPU implements, from the privileged
specification (machine and supervisor levels, RV64, Sv39) with Zicntr and Zihpm, plus three
custom machine-mode registers. The CSR file is ``wk_csr`` in the commit unit (``rob.rst``);
``sw/wk_csr.h`` gives the addresses and fields to C code.

.. contents::
   :local:

Access rules
------------

A CSR instruction is an illegal-instruction exception (``mcause`` 2, ``mtval`` the encoding)
when:

* the address is not in the tables below;
* the current privilege is below the address's level, bits [9:8] (0 U, 1 S, 3 M);
* it writes (``CSRRW``/``CSRRWI``, or ``CSRRS``/``CSRRC`` and their immediate forms with a
  non-zero ``rs1`` field or ``zimm``) a read-only address, bits [11:10] = 3;
* it reads a counter view (``cycle``, ``time``, ``instret``, ``hpmcounterN``) in S or U with
  the counter's ``mcounteren`` bit clear, or in U with its ``scounteren`` bit clear;
* it accesses ``satp`` in S with ``mstatus.TVM`` set;
* it accesses a debug-mode register (0x7B0 to 0x7BF) outside debug mode (`Debug mode`_);
* it accesses ``fflags``, ``frm`` or ``fcsr`` while the FPU is absent (parameter
  ``FPU_PRESENT`` = 0; ``wk_core`` sets it to 1) or ``mstatus.FS`` is Off.

Fields that are not listed read zero and ignore writes. WARL fields keep a legal value as
stated for each. Reads have no side effects. A write takes effect when the instruction
commits; the next instruction is fetched again, so it sees the new state.

Reset values are given for every register: the core leaves reset in M mode with every CSR at
the value listed (the same values as the reference model).

Unprivileged and user-level
---------------------------

========== ================ ====== =====================================================
address    name             access meaning
========== ================ ====== =====================================================
0x001      ``fflags``       URW    FP accrued exceptions [4:0] NV DZ OF UF NX (FPU only)
0x002      ``frm``          URW    FP rounding mode [2:0], any value (FPU only)
0x003      ``fcsr``         URW    ``frm`` [7:5], ``fflags`` [4:0] (FPU only)
0xC00      ``cycle``        URO    view of ``mcycle``
0xC01      ``time``         URO    the ``time_i`` input of the core
0xC02      ``instret``      URO    view of ``minstret``
0xC03-C1F  ``hpmcounter3``  URO    views of ``mhpmcounter3`` to ``mhpmcounter31``
           to ``31``
========== ================ ====== =====================================================

A write to ``fflags``, ``frm`` or ``fcsr`` sets ``mstatus.FS`` to Dirty. All reset to 0. The
flags of every committed FP op are ORed into ``fflags``. An FP op that raises a flag, and every
op that writes an FP register (FP loads and moves included), sets ``mstatus.FS`` to Dirty; other
FP ops leave FS as it is.

Supervisor level
----------------

========== ================ ====== =====================================================
address    name             access meaning
========== ================ ====== =====================================================
0x100      ``sstatus``      SRW    view of ``mstatus``: SIE, SPIE, SPP, FS, SUM, MXR
                                   writable; UXL and SD read
0x104      ``sie``          SRW    ``mie`` AND ``mideleg``; writes only where ``mideleg``
                                   is set
0x105      ``stvec``        SRW    as ``mtvec``
0x106      ``scounteren``   SRW    [31:0] all writable (CY, TM, IR, HPM3 to HPM31)
0x10A      ``senvcfg``      SRW    reads zero, writes ignored (FIOM [0] read-only 0)
0x140      ``sscratch``     SRW    64 bits
0x141      ``sepc``         SRW    [63:1], bit 0 reads zero
0x142      ``scause``       SRW    64 bits as written (interrupt bit 63, code)
0x143      ``stval``        SRW    64 bits
0x144      ``sip``          SRW    ``mip`` AND ``mideleg``; only SSIP is writable, where
                                   ``mideleg`` is set
0x180      ``satp``         SRW    MODE [63:60], ASID [59:44], PPN [43:0]
========== ================ ====== =====================================================

``satp`` is WARL: MODE 0 (Bare) and 8 (Sv39) are accepted; a write of any other MODE leaves the
whole register unchanged. ASID has 16 writable bits, PPN 44. All reset to 0. A write waits at the
ROB head until the D-cache is clean (the walkers read memory), then commits; a change of MODE,
ASID or PPN advances the MMU's generation (walks in flight install nothing) but flushes no TLB
entry (entries carry their ASID); software executes ``sfence.vma`` after changing page tables,
as the privileged specification requires (``mmu.rst``).

``senvcfg.FIOM`` and ``menvcfg.FIOM`` are WARL and read-only 0 here: a fence's I/O sets then
order only I/O accesses, as without the bit. The co-simulation's Spike (``spike`` 0.0.5.dev20)
keeps both at 0 (a write of 1 reads back 0; of ``menvcfg`` only ADUE is writable), so the two
agree on every value a program can read.

Machine level
-------------

========== =================== ====== ==================================================
address    name                access meaning
========== =================== ====== ==================================================
0xF11      ``mvendorid``       MRO    0 (not a registered vendor)
0xF12      ``marchid``         MRO    parameter ``MARCHID``, default 0
0xF13      ``mimpid``          MRO    parameter ``MIMPID``, default 0
0xF14      ``mhartid``         MRO    the ``hart_id_i`` input
0xF15      ``mconfigptr``      MRO    0 (no configuration structure)
0x300      ``mstatus``         MRW    fields below
0x301      ``misa``            MRW    read-only value below; writes are ignored
0x302      ``medeleg``         MRW    exception delegation, writable bits below
0x303      ``mideleg``         MRW    interrupt delegation: SSI [1], STI [5], SEI [9]
0x304      ``mie``             MRW    SSIE [1], MSIE [3], STIE [5], MTIE [7], SEIE [9],
                                      MEIE [11]
0x305      ``mtvec``           MRW    BASE [63:2], MODE [0] (0 direct, 1 vectored); bit 1
                                      reads zero
0x306      ``mcounteren``      MRW    [31:0] all writable
0x30A      ``menvcfg``         MRW    ADUE [61] writable, the rest zero (FIOM [0] read-only
                                      0). ADUE resets to 0 (as Spike's with Svadu): A and D
                                      clear in a leaf are page faults (Svade); ADUE 1: the
                                      walkers set them (Svadu, doc/mmu.rst)
0x320      ``mcountinhibit``   MRW    CY [0], IR [2], HPM3 to HPM31 [31:3] writable; [1] zero
0x323-33F  ``mhpmevent3``      MRW    event number, see `Performance events`_
           to ``31``
0x340      ``mscratch``        MRW    64 bits
0x341      ``mepc``            MRW    [63:1], bit 0 reads zero
0x342      ``mcause``          MRW    64 bits as written (interrupt bit 63, code)
0x343      ``mtval``           MRW    64 bits
0x344      ``mip``             MRW    pending interrupts, below
0x3A0      ``pmpcfg0``         MRW    configuration of PMP entries 0 to 7
0x3A2      ``pmpcfg2``         MRW    entries 8 to 15 (zero with 8 entries)
0x3A4-3AE  ``pmpcfg4``         MRW    even addresses: entries 16 to 63, read zero
           to ``14``
0x3B0-3EF  ``pmpaddr0``        MRW    PMP addresses; entries from ``PMP_ENTRIES`` upward read
           to ``63``                  zero
0x7A0      ``tselect``         MRW    trigger number, below ``DBG_TRIGGERS`` (4 edge, 2 sensor);
                                      a write of a larger number is ignored
0x7A1      ``tdata1``          MRW    the selected trigger's ``mcontrol6`` or disabled type,
                                      `Triggers`_
0x7A2      ``tdata2``          MRW    the selected trigger's compare address, 64 bits
0x7A3      ``tdata3``          MRW    0; writes ignored
0x7A4      ``tinfo``           MRW    0x0100_0040: version 1 [31:24], type 6 only [15:0];
                                      writes ignored
0x7A5      ``tcontrol``        MRW    MPTE [7], MTE [3], `Triggers`_
0xB00      ``mcycle``          MRW    cycle counter, 64 bits
0xB02      ``minstret``        MRW    instructions retired, 64 bits
0xB03-B1F  ``mhpmcounter3``    MRW    event counters, 64 bits; from ``3 + HPM_N`` upward zero
           to ``31``
========== =================== ====== ==================================================

The odd ``pmpcfg`` addresses (0x3A1 to 0x3AF) and 0xB01 do not exist on RV64 and are illegal.
All reset to 0 except ``misa``, ``mhartid``, the read-only fields of ``mstatus`` and ``tdata1``
(every trigger resets disabled, 0xF000_0000_0000_0000); ``tdata2`` has no reset value and takes
part in no match until its trigger is written.

Triggers
~~~~~~~~

Sdtrig (RISC-V External Debug Support 1.0), doc/debug.rst gives the matching rules.
``tdata1`` of the selected trigger, type 6 (``mcontrol6``):

========= ============ =======================================================================
bits      field        meaning
========= ============ =======================================================================
[63:60]   type         6; a write of any other type disables the trigger (reads type 15)
[59]      dmode        written only in debug mode (0 otherwise); a trigger with dmode set is
                       written (``tdata1``, ``tdata2``) only in debug mode. A write that sets
                       dmode is ignored while the previous trigger chains into this one
                       without dmode
[26:16]   (several)    uncertain, hit1, vs, vu, hit0, select, size: read 0 (hit bits not built,
                       select 0 address, size 0 any)
[15:12]   action       0 breakpoint exception, 1 enter debug mode (only with dmode set); any
                       other value writes 0
[11]      chain        the trigger and the next fire only together; written 0 when the next
                       trigger has dmode set and this write does not
[10:7]    match        0 equal, 1 NAPOT, 2 greater or equal, 3 less than; any other value
                       writes 0
[6]       m            fires in M mode
[5]       uncertainen  reads 0
[4]       s            fires in S mode
[3]       u            fires in U mode
[2]       execute      instruction addresses
[1]       store        store, SC and AMO addresses
[0]       load         load, LR and AMO addresses
========= ============ =======================================================================

A disabled trigger reads type 15 with its dmode bit. ``tcontrol``: MTE [3] is cleared and
copied to MPTE [7] by a trap into M mode; ``mret`` copies MPTE to MTE. Reset 0. While MTE is
clear, or ``mstatus.MIE`` is clear, action-0 triggers do not fire in M mode; with breakpoints
delegated (``medeleg`` [3]), action-0 triggers fire in S mode only while ``sstatus.SIE`` is set.

mstatus
~~~~~~~

======= ======== ===== =================================================================
bits    field    reset behaviour
======= ======== ===== =================================================================
1       SIE      0     S interrupt enable
3       MIE      0     M interrupt enable
5       SPIE     0     SIE before the last trap to S
7       MPIE     0     MIE before the last trap to M
8       SPP      0     privilege before the last trap to S (0 U, 1 S)
12:11   MPP      0     privilege before the last trap to M; WARL: a write of 2 gives 0 (U)
14:13   FS       0     FP state Off/Initial/Clean/Dirty, writable (S mode is implemented)
17      MPRV     0     loads and stores use the privilege in MPP
18      SUM      0     S-mode access to U pages
19      MXR      0     loads from executable pages
20      TVM      0     ``satp`` access and ``sfence.vma`` in S are illegal
21      TW       0     ``wfi`` outside M is illegal
22      TSR      0     ``sret`` in S is illegal
33:32   UXL      2     read-only: XLEN 64 in U
35:34   SXL      2     read-only: XLEN 64 in S
63      SD       0     read-only: FS is Dirty
======= ======== ===== =================================================================

UBE, SBE, MBE (little-endian), VS and XS read zero. ``sstatus`` shows SIE, SPIE, SPP, FS, SUM,
MXR, UXL and SD of the same register.

misa
~~~~

MXL [63:62] = 2 (RV64) and the extension bits A [0], C [2], I [8], M [12], S [18], U [20],
plus D [3] and F [5] when ``FPU_PRESENT`` is 1: ``0x8000_0000_0014_112D`` in ``wk_core``
(``0x8000_0000_0014_1105`` without the FPU). The register is read-only: writes are ignored.

medeleg
~~~~~~~

Writable bits, as in the reference model: 1 instruction access fault, 2 illegal
instruction, 3 breakpoint, 4 load misaligned, 5 load access fault, 6 store/AMO misaligned, 7
store/AMO access fault, 8 ECALL from U, 9 ECALL from S, 12 instruction page fault, 13 load
page fault, 15 store/AMO page fault, 18 software check, 19 hardware error (the last two are
never raised). Instruction address misaligned [0] reads zero: with C always present no
instruction address can be misaligned (see Traps in the commit unit's description). ECALL
from M [11] and every other bit read zero.

mip and sip
~~~~~~~~~~~

======= ====== ==============================================================================
bit     field  source
======= ====== ==============================================================================
1       SSIP   software bit, writable in ``mip``, and in ``sip`` when delegated
3       MSIP   ``irq_m_soft_i``, read-only
5       STIP   software bit, writable in ``mip`` (M-mode timer emulation)
7       MTIP   ``irq_m_timer_i``, read-only
9       SEIP   software bit, writable in ``mip``, OR-ed with ``irq_s_ext_i`` when read; in the
               read-modify-write of ``CSRRS``/``CSRRC`` only the software bit takes part
11      MEIP   ``irq_m_ext_i``, read-only
======= ====== ==============================================================================

The interrupt lines are synchronized (two stages), so a read shows a line two to three cycles
after it changes.

mtvec and stvec
~~~~~~~~~~~~~~~

BASE [63:2] holds any 4-byte-aligned address. MODE [1:0] is WARL: bit 0 is stored, bit 1
reads zero (a write of 2 gives direct, 3 vectored). In vectored mode an interrupt goes to
BASE + 4 x code; exceptions always go to BASE.

PMP
~~~

``PMP_ENTRIES`` (8) entries, a granularity of 4 bytes (the reference model is run with the
same). Each ``pmpcfg`` byte: R [0], W [1], X [2], A [4:3] (0 Off, 1 TOR, 2 NA4, 3 NAPOT),
L [7]; [6:5] read zero. WARL and lock rules:

* a write of W = 1 with R = 0 stores W = 0;
* an entry with L set ignores writes to its ``pmpcfg`` byte and its ``pmpaddr``; ``pmpaddr``
  of entry i also ignores writes while entry i+1 is locked with A = TOR;
* ``pmpaddr`` holds bits [55:2] of the address, 54 bits; bits [63:54] read zero.

L is cleared only by reset. The MMU checks every fetch, load, store, LR, SC, AMO and page-table
read against these entries (``mmu.rst``, PMP): the lowest-numbered matching entry decides, a
locked entry also binds M mode, an S or U access that matches no entry fails, and a failure is
the access fault of the access (of the original access for a page-table read).

Counters
~~~~~~~~

``mcycle`` counts every core clock cycle in which the commit unit is clocked: the cycles of WFI
light idle and of the Q-Channel stopped state are not counted (the back-end clock is stopped),
and neither are the events. ``minstret`` counts every retired instruction (a trap, including
``ecall`` and ``ebreak``, retires nothing). An explicit write takes precedence over the
increment of the same instruction. Each counter stops while its ``mcountinhibit`` bit is set.
The op that writes ``mcountinhibit`` is counted under the old value.

Ordering of CSR reads. Every CSR instruction executes at the ROB head, after every older
instruction has retired, so a counter read is exact for the instructions before it. A read of
``cycle``, ``time``, ``instret`` or ``hpmcounterN`` that the current privilege may make
(``mcounteren``/``scounteren``), with ``rs1`` or ``zimm`` zero, does not serialize the
pipeline: younger instructions dispatch and execute behind it. Every other CSR instruction
still serializes: it dispatches into an empty ROB and nothing younger dispatches until it
commits. That includes every write, every read of another CSR, a counter read that traps, and
the reads of the machine counters ``mcycle``, ``minstret`` and ``mhpmcounterN``, which
measurement code uses with nothing younger in flight.

Performance events
~~~~~~~~~~~~~~~~~~

``mhpmevent3`` to ``mhpmevent(2 + HPM_N)`` (``HPM_N`` = 8: ``mhpmevent3`` to ``mhpmevent10``)
hold an event number in [4:0]; a write of a number at or above 31 (``EVT_COUNT``) stores 0 (no
event). Counter
``mhpmcounter(3+n)`` adds one in each cycle in which its event occurs.

====== ======================== ==============================================================
number event                    counted when
====== ======================== ==============================================================
0      none                     never
1      L1-BTB demand miss       an L1-BTB lookup missed and was served by the L2-BTB (its own
                                lookup, or a prefetch-buffer entry it waited for)
2      prefetch-buffer hit      a demand lookup hit the L1-BTB prefetch buffer
3      L2-BTB override          the L2-BTB overrode the P1 prediction
4      TAGE override            the TAGE predictor overrode the bimodal prediction
5      I-cache miss             an I-cache demand miss
6      D-cache miss             a D-cache demand miss
7      branch mispredict        the branch unit reported a mispredict
8      ITLB miss                an ITLB miss
9      DTLB miss                a DTLB miss
10     ordering replay          the ROB's ``FLUSH_REPLAY`` flush of a load that a store's
                                address search found in violation (one per replay)
11     resteer                  a decode-time resteer
12     load replay              a load-shadow cancel and replay in the issue queues
13     indirect override        the indirect target predictor overrode the BTB target
14     BTB prefetch issued      the L1-BTB prefetcher issued an L2-BTB read
15     D-cache prefetch issued  the stream prefetcher issued a line prefetch
16     D-cache prefetch hit     a demand access hit a line a stream prefetch brought
17     read-MSHR occupancy      adds the number of occupied D-cache read MSHRs each cycle
18     L3-BTB demand read       the L3-BTB port was granted to a demand lookup (a block that
                                missed the L1-BTB and the arrived prefetch-buffer entries)
19     L3-BTB demand hit        a block that missed the L2-BTB got its entry from the L3-BTB
                                (P5)
20     L3-BTB prefetch hit      a prefetch read that missed the L2-BTB was answered by an
                                L3-BTB hit
21     prefetch suppressed      an initial trigger of a strongly biased conditional was
                                dropped by the suppression table
22     unused prefetch          a prefetch-buffer entry left the buffer (evicted or
                                invalidated) without a demand use, or a reservation was
                                dropped at its answer
23     replay: MSHR busy        an LQ replay entered the load pipe (M1) after its load waited
                                for a free MSHR (answer ``DC_FULL``)
24     replay: line             an LQ replay entered M1 after its load was not performed
                                without a bank conflict: a retry without the preemption flag,
                                a load parked for the LQ head's replay, or no cache slot (the
                                slot went to an internal op of the cache or to the drain of a
                                full SQ)
25     replay: fill bank        an LQ replay entered M1 after a fill write preempted its bank
                                read (answer ``DC_RETRY`` with the preemption)
26     replay: DTLB             an LQ replay entered M1 after its load waited for the DTLB
27     replay: store            an LQ replay entered M1 after its load waited for an older
                                store (address, data, or leaving the SQ)
28     D-cache presence check   a stream prefetch's presence check read the prefetcher's tag
                                copy (no pipeline slot)
29     D-cache walker op        a page-table walker's PTE read or A/D update took the slot
30     D-cache install          an MSHR installed its line (tag write port, no slot)
====== ======================== ==============================================================

Each unit drives its own bit of the event vector; every event number from 1 to 30 is
implemented (18 to 20 stay zero in sensor-gateway, which has no L3-BTB). Events 23 to 30
account for the load pipe's slots that do not complete a demand load: each LQ replay counts
once under its cause (23 to 27, one cycle after its M1), and the cache's own uses of its tag
port and slot count in 28 to 30.

Debug mode
----------

Debug-only range 0x7B0 to 0x7BF (RISC-V External Debug Support, "Core Debug Registers"): every
access outside debug mode is illegal; 0x7B4 to 0x7BF are illegal in debug mode too. The
registers are in ``wk_csr_debug`` (``debug.rst``, debug mode in the core).

========== ================ ====== =====================================================
address    name             access meaning
========== ================ ====== =====================================================
0x7B0      ``dcsr``         DRW    debug control and status (below)
0x7B1      ``dpc``          DRW    PC of the instruction where debug mode was entered and
                                   where ``dret`` resumes; bit 0 reads zero; reset 0
0x7B2      ``dscratch0``    DRW    scratch for the debug ROM; reset 0
0x7B3      ``dscratch1``    DRW    scratch for the abstract program; reset 0
========== ================ ====== =====================================================

dcsr (0x7B0)
~~~~~~~~~~~~

======= ========== ===== ===============================================================
bits    field      reset behaviour
======= ========== ===== ===============================================================
31:28   debugver   4     read-only: version 1.0 of the debug specification
17:16   ebreakvs/u 0     read-only zero (no hypervisor extension)
15      ebreakm    0     ``ebreak`` in M enters debug mode (cause 1) instead of trapping
13      ebreaks    0     the same in S
12      ebreaku    0     the same in U
11      stepie     0     read-only zero: no interrupt is taken while stepping
10      stopcount  0     ``mcycle``, ``minstret`` and the event counters stop in debug mode
9       stoptime   0     ``stoptime_o`` is high in debug mode (the SoC's timer stops)
8:6     cause      0     read-only: 1 ebreak, 2 trigger, 3 haltreq, 4 step, 5 resethaltreq;
                         written at entry
5       v          0     read-only zero
4       mprven     0     ``mstatus.MPRV`` takes effect in debug mode
3       nmip       0     read-only zero (no non-maskable interrupt)
2       step       0     ``dret`` steps one instruction, then debug mode is entered again
1:0     prv        3     privilege before entry, written at entry; ``dret`` returns to it;
                         writable, 2 is stored as U (as ``mstatus.MPP``)
======= ========== ===== ===============================================================

The fields written at entry are ``cause`` and ``prv``; every other field changes only by a CSR
write (from the debugger's abstract commands or program buffer, in debug mode).

Custom registers
----------------

Machine-mode read/write range 0x7C0 to 0x7FF; addresses 0x7C3 to 0x7FF are illegal.

wkctrl (0x7C0)
~~~~~~~~~~~~~~

======= ================= ===== ===============================================================
bits    field             reset behaviour
======= ================= ===== ===============================================================
0       BTB_PREFETCH      1     L1-BTB prefetcher enable
1       STREAM_PREFETCH   1     D-cache stream prefetcher enable
2       FETCH_PREFETCH    1     fetch-directed I-cache prefetch enable
3       TAGE              1     TAGE-class direction predictor enable (off: bimodal only)
4       ITTAGE            1     indirect target predictor enable (off: the BTB entry's target)
5       LOAD_WAIT         1     load-wait predictor enable (off: every load issues
                                speculatively past older unknown store addresses)
6       L3BTB             1     L3-BTB enable (off: no L3-BTB lookup, prefetch read or
                                victim insertion; stale-copy removals still apply); no
                                effect without an L3-BTB (sensor-gateway)
7       PF_SUPPRESS       1     bias-aware prefetch suppression enable (off: no trigger is
                                dropped; the suppression table still trains and ages)
======= ================= ===== ===============================================================

Read/write; bits [63:8] read zero. The enables reach the units in ``wk_csr_state_t.wkctrl``
after the write commits.

wkbuserr (0x7C1)
~~~~~~~~~~~~~~~~

======= ========= ===== ===================================================================
bits    field     reset behaviour
======= ========= ===== ===================================================================
0       PENDING   0     an imprecise bus error was recorded; drives ``bus_error_irq_o``; write
                        1 to clear (also clears OVERFLOW)
1       OVERFLOW  0     a further error arrived while PENDING was set; write 1 to clear
3:2     RESP      0     BRESP of a recorded write-back error (2 SLVERR, 3 DECERR); 0 for a
                        store-drain error; read-only
7:4     ID        0     AXI write ID of a recorded write-back error; 0 for a store-drain
                        error; read-only
8       DRAIN     0     the recorded error is a store-drain error (below); read-only
======= ========= ===== ===================================================================

Two sources report imprecise errors: the bus interface, for a write-back whose write response
is SLVERR or DECERR; and the load-store unit, for a committed store dropped at its drain because
the refill of its line returned an error (the store had been probed, the line was evicted before
the store drained, and the new fill failed; see the load-store unit section). The refill's read
response is not kept, so a drain error records RESP and ID as 0 and sets DRAIN; the address is
the dropped store's line.

An error reported while PENDING is clear sets PENDING and records RESP, ID, DRAIN and the line
address; while PENDING is set it only sets OVERFLOW, so the record is the first error since the
last clear. When both sources report in the same cycle with PENDING clear, the bus interface's
error is recorded and OVERFLOW is set. The record (RESP, ID, DRAIN and ``wkbuserraddr``)
changes only when an error is recorded with PENDING clear: while PENDING is set every read of
it returns the recorded error.

The write value is formed as for every CSR (``CSRRW`` the operand, ``CSRRS``/``CSRRC`` from the
old value), and its one bits clear: bit 0 clears PENDING and OVERFLOW, bit 1 OVERFLOW. A clear
leaves RESP, ID, DRAIN and ``wkbuserraddr`` as they were (the cleared record) until the next
error is recorded.

A read and its clear are atomic (RISC-V Zicsr, CSRRW): an op reads ``wkbuserr`` in EX1 and its
write is applied in the cycle after its commit (doc/rob.rst, CSR access). From the read of an op
that writes ``wkbuserr`` (``csrrw``, ``csrrwi``, and ``csrrs``, ``csrrsi``, ``csrrc``,
``csrrci`` with a source other than ``x0`` or 0) until its write is applied, the status does
not change: an error reported in that time, or in the cycle of the write, waits and is
recorded after the write, in arrival order, as above (the first is recorded when the write
leaves PENDING clear, the others set OVERFLOW). An op that holds no write (it is illegal) or
whose held write a flush drops writes nothing; the waiting errors are recorded in the next
cycle. So a write clears only what its op read, and every error is returned by exactly one
read: with PENDING as the record, or as the OVERFLOW of the record read. ``bus_error_irq_o``
is high while PENDING is set or an error waits. Software takes the record with one
instruction, ``csrrw`` or ``csrrwi`` with bits 0 and 1 set, which returns what it clears;
``csrw`` clears the record present at its read, whether software has read it or not.

wkbuserraddr (0x7C2)
~~~~~~~~~~~~~~~~~~~~

Physical line address of the recorded error: bits [55:6], [5:0] and [63:56] zero. It changes
only when an error is recorded with PENDING clear, so a read while PENDING is set belongs to
the record; a clear leaves it. Writes are ignored (no exception). Reset 0.

Differences from the reference model
------------------------------------

Where the specification leaves a choice, the CSR file follows the reference model, except:

* ``misa`` is read-only (the reference model lets software clear M, A, C, F and D);
* ``satp.ASID`` has 16 bits (the architecture's MMU has ASIDs);
* ``mhpmevent3`` upward hold event numbers and the counters count;
* ``marchid`` is 0;
* the software ``SEIP`` bit alone takes part in a ``CSRRS``/``CSRRC`` of ``mip``;
* ``mseccfg``, ``scontext`` and ``mcontext`` are not implemented;
* the trigger registers as doc/debug.rst ("Triggers", Reference model) lists: the
  co-simulation gives the reference model the trigger count, ``tinfo`` and ``tcontrol`` of the
  core.

The testbench hands the values of non-deterministic reads to the reference model; tests do not
rely on the other differences.
