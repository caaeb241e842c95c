Test plan: L1 data cache, bus interface and AXI crossing
========================================================

The unit test ``tb_dcache`` (``dv/unit/dcache``) runs ``wk_dcache``, ``wk_biu`` and
``wk_axi_cdc`` connected as ``wk_core`` connects them, with the CSR file ``wk_csr`` taking the
bus interface's write-error record. The testbench plays every other unit: the load-store unit's
side of the cache, the device port, the I-cache and walker read ports, and an AXI4 slave memory
on its own clock. Expected values come from reference models written from the data cache, bus
interface, common cells and registers sections, never from the design.

.. contents::
   :local:

Running
-------

============================ ========================= ===============================
make target                  configuration             seed
============================ ========================= ===============================
``test-dcache``              edge-application          61
``test-dcache_sensor``       sensor-gateway            62
============================ ========================= ===============================

Each prints ``PASS``, or fails with a non-zero exit when a reference check, an assertion or a
cover point fails or a watchdog fires. Plusargs: ``+seed=N``, ``+ops=N``
(operations per random phase, 6000 by default), ``+store_retry_wait=N``, ``+axi_half_ps=N``
(fixed AXI half period), ``+lsu_trace``, ``+axi_trace``. A run takes about 20 seconds to
build and a few seconds to simulate.

Structure
---------

================================= ===========================================================
file                              role
================================= ===========================================================
``tb_dcache.sv``                  clocks, resets, the design, the phases, the measurements
``wk_dcache_tb_pkg.sv``           geometry, address map, observation record, shared objects
``wk_dcache_tb_lsu.svh``          load-store unit side: window of operations in program
                                  order, offers, M2 address and kill, response checks, MSHR
                                  model, fill, free and done events, clean requests
``wk_dcache_tb_stim.svh``         random operation stream; stream mode for the measurements
``wk_dcache_tb_op.svh``           one operation and its progress
``wk_dcache_tb_memory.svh``       flat memory (slave memory and both reference memories)
``wk_dcache_tb_amo_ref.svh``      reference of the AMO ALU
``wk_dcache_tb_wb_check.svh``     write-back checks and the dirty-line model
``wk_dcache_tb_axi_check.svh``    expected AXI transactions per ID, bus-error records
``wk_dcache_tb_dev.svh``          device accesses
``wk_dcache_tb_side.svh``         I-cache line reads and PTE reads competing for AR
``wk_dcache_tb_buserr.svh``       bus-error status CSR and interrupt model
``wk_dcache_tb_errmap.svh``       SLVERR and DECERR address ranges
``wk_dcache_tb_profile.svh``      AXI slave timing profile
``wk_dcache_tb_axi_slave.sv``     AXI4 slave memory (AXI clock)
``wk_dcache_tb_axi_bind.sv``      binds ``wk_axi4_sva`` and ``wk_dcache_tb_axi_attr_sva``
``wk_dcache_tb_axi_attr_sva.sv``  AXI rules that ``wk_axi4_sva`` has no ports for
================================= ===========================================================

The shared memory agent of the top-level testbench (``wk_axi_mem_agent``) is not used: it is
built on the co-simulation package (ELF loading through DPI-C), takes its timing from plusargs
once per run, gives one response per burst and accepts write data only after its address. This
test needs timing phases that change during the run, per-beat read errors (a line that fails on
some beats only), write data ahead of its address, and a memory shared with the reference
models, so it keeps its own slave.

Stimulus
--------

Phases, in order: random traffic (``+ops`` operations, the mix changed every 600), a reset of
both domains under traffic, random traffic again, a drain with a final clean, a directed
clean, the streaming-read measurements, and a last drain and clean.

* Operations: loads of every size, store address probes, committed store writes (some merging
  into the previous store's word, some marked as SC), AMOs of every kind on 4 and 8 bytes.
  Addresses: a footprint that maps four times as many lines as ways onto four sets (conflict
  misses, evictions, write-backs, refills served from the write-back buffer), recently used
  lines (secondary misses, hits under miss) and their neighbouring lines (two misses that
  differ in one line address bit), scattered lines, lines whose fills fail, and lines whose
  write-backs fail. On edge-application some accesses use the other synonym index of
  their physical line, so the alias probe and alias eviction run.
* Ordering kept by the testbench, as the load-store unit keeps it: a load waits for older
  stores to its double word to be accepted and for older writes to its line at the other
  synonym index to be written; store writes are offered in order, each right behind the
  previous one or after it was accepted; an AMO waits for older writes to its double word. In
  most chunks AMOs and store writes to different double words are offered in either order:
  the load-store unit never does this (an AMO waits for an empty store queue), but the cache's
  interface allows it and refuses a store write while an AMO is in M4. Otherwise operations are
  offered out of order, at a random rate, and loads and probes are killed in M2 at random. A
  store write answered ``DC_RETRY`` waits one to three cycles.
* Clean requests: now and then between chunks, and at each drain, after every store is written.
* Device reads and writes of 1 to 8 bytes, I-cache line reads and PTE reads from a region the
  cache never writes, at random rates, so D-cache reads compete for the AR channel.
* AXI slave: a timing phase every 2,500 AXI cycles (fast, slow, stall or mixed): random
  AWREADY, WREADY and ARREADY; random gaps before BVALID and RVALID; random latency; responses
  of different IDs in any order, of one ID in order; read bursts of different IDs interleaved
  in some phases; write data taken before its address in some phases. RRESP per beat and BRESP
  per burst from the error ranges: a line with SLVERR on every beat, one with DECERR on every
  beat, one with SLVERR on beats 1 and 2 only, two lines whose write-backs fail (SLVERR and
  DECERR), device ranges, and the last I-cache line.
* Clocks: core 2.5 ns. The AXI half period sweeps slowly between 0.75 and 3 core periods
  (the AXI clock faster and slower than the core clock), from a random phase; the
  measurements run at 400 and 200 MHz.
* Reset: both external resets fall at a random time while misses, write-backs and AXI traffic
  are in flight, and rise in random order. Everything outstanding is lost; the reference
  memories are taken again from the slave's memory.
* Every flop starts from a random value (``+verilator+rand+reset+2``).

Checks
------

================================== ==========================================================
what                               reference and rule
================================== ==========================================================
load data                          ``DC_HIT``, ``DC_FILLBUF`` and fill-event data equal the
                                   reference memory as the done pulses have written it, at
                                   the load's M2 cycle
store writes and AMOs              done pulses in acceptance order with the whole new word
                                   (byte merge, AMO ALU model); ``atomic`` and ``sq_idx``;
                                   the AMO's old word at M3
outcomes                           ``DC_HIT`` only on a line installed at that set since
                                   reset and not being fetched there, never on a line whose
                                   fill failed; ``DC_MISS`` names the MSHR that holds the
                                   line or the lowest free one; ``DC_FULL`` only with every
                                   MSHR busy and none holding the line; ``DC_FILLBUF`` and
                                   ``DC_FAULT`` only for an arrived beat without or with an
                                   error; a store write is never accepted behind a refused one;
                                   a response exactly two cycles after a grant not killed
fill errors                        a load whose beat failed gets an access fault and no data;
                                   stores, probes and AMOs waiting on the MSHR see the free
                                   pulse with error; nothing is installed (a later hit fails)
MSHR events                        every beat reported once, critical beat first then
                                   wrapping, in the cycle of its bus beat; none without a bus
                                   beat after a bus read; free pulse after all four beats,
                                   error flag as the beats; ``mshr_avail`` from the model;
                                   one ``EVT_DCACHE_MISS`` per allocation
line reads                         one per MSHR, the allocating access's address, privilege,
                                   held until accepted
write-backs                        only of a line written since its last write-back, with an
                                   image the line had since then, never repeated unchanged;
                                   at most one entry per line; held until accepted; responses
                                   only for a sent entry, with the error the map gives
clean                              done only while requested, with no write-back outstanding,
                                   every dirty line written back (dirty-line model) and the
                                   slave's memory equal to the reference
AXI transactions                   each AR and AW equals the oldest expectation of its ID
                                   (address, length, size, burst, AxCACHE, AxPROT, AxLOCK and
                                   AxQOS zero); each W beat carries the line or the device
                                   bytes and strobes; no AR ID reused while outstanding; no
                                   fill of a line whose write is outstanding at the slave;
                                   every expected transaction seen by the end
AXI protocol                       ``wk_axi4_sva`` and ``wk_dcache_tb_axi_attr_sva`` at the
                                   slave port (below)
bus-error record                   each BRESP error on a write-back ID comes back once, in
                                   order, as ``biu_csr_buserr_*`` with its ID and line address
bus-error status and interrupt     ``bus_error_irq_o`` equals the model's PENDING in every
                                   cycle; random reads of ``wkbuserr`` and ``wkbuserraddr``
                                   return the model's value; random clearing writes, committed
                                   one to three cycles later
device, I-cache and PTE reads      data from the memory, error flag from the map, beats in
                                   wrap order, AxCACHE and AxPROT per requester
busy flag                          ``dc_pmu_busy_o`` high in every cycle in which the model
                                   has an MSHR or a write-back entry active
end                                nothing outstanding, ``dc_pmu_busy_o`` low, memory equal to
                                   both the acceptance-order and the program-order reference
================================== ==========================================================

AXI rules checked as concurrent assertions at the slave port: VALID stays high with a stable
payload until READY on all five channels (with AxLOCK, AxCACHE, AxPROT and AxQOS); VALIDs low in
reset; no unknown VALID or READY, and no unknown control field while its VALID is high; burst
type, size, WRAP length and alignment, no INCR burst across 4 KiB; WLAST on beat AWLEN; strobes
within the beat's lanes; BVALID only for an ID with a completed write; RVALID only for an ID
with an outstanding read; RLAST on beat ARLEN of the oldest read of the ID; nothing
outstanding at the end. ``wk_biu_sva`` and the common-cell checkers (FIFOs, arbiters, CDC
FIFOs) are bound as well. Verilator checks these properties in simulation; they are not
formally proved here.

Cover points
------------

The run fails if any of these is not reached (the sensor-gateway configuration, with one
MSHR, has no miss under miss and no synonym bit). Counts of the edge-application run, seed 61:

========================================================= ============
scenario                                                  count
========================================================= ============
secondary miss merged into the MSHR that holds the line   2350
miss under miss (allocation while another MSHR is busy)   7975
hit or fill-buffer hit under miss                         5231
hit under miss with every MSHR busy                       1029
``DC_FULL`` (every MSHR busy)                             8326
miss served from the write-back buffer                    362
load served from a fill buffer (``DC_FILLBUF``)           72
load access fault / store, probe or AMO fill error        142 / 101
``DC_RETRY``                                              3451
store write in M3 right behind an accepted AMO            15
access killed in M2                                       415
AMO                                                       349
access at the other synonym index                         844
write-back by the clean engine                            342
write-back error recorded; status record and clear        73; 64 and 64
reordered, interleaved and early-data AXI responses       8088, 23936,
                                                          191
reset under traffic; AXI period below one and above two   1; 0.75 to 3
core periods                                              core periods
========================================================= ============

Directed clean
--------------

After the final drain every line is clean. One store dirties a line in the last set; a clean
must present its write-back within 16 cycles and within half the number of sets (a scan of
the sets would need a cycle per set), and a second clean, with no dirty line, must finish within
the same bound and write nothing back. Measured: 10 cycles from the request to the write-back
and 2 cycles for the empty clean, in both configurations.

Figures
-------

Streaming read: 8-byte loads, one per 64-byte line, over fresh lines (every load misses),
offered oldest first in every cycle from a window as deep as the load queue (16 and 8), no
other requester, core clock 400 MHz, AXI clock 200 MHz, the slave always ready, without gaps,
answering after a fixed latency of *L* AXI cycles. The figures are taken at the AXI port from
the first to the last R beat of the D-cache's IDs: R channel use in percent, and the mean
number of line reads between their AR handshake and their last beat (misses in flight); the
mean number of busy MSHRs comes from the cache's answers. The requirement gives no memory
latency. The main figure is taken at *L* = 16: four reads in flight carry 80 % of the R
channel (0.2 lines per AXI cycle) only if a read takes at most 4 / 0.2 = 20 cycles from AR to
its last beat, which is 16 cycles of latency and four beats, so this is where four misses in
flight are needed for 80 %. A sweep of *L* gives the longest latency at which 80 % is reached.
``FIGURE`` lines (edge-application 512 lines, the sweep 256 lines each; seeds 61 and 62):

========================================================== ============== =========== ========
figure                                                     edge           sensor      target
========================================================== ============== =========== ========
``dc_stream_rd_bw_pct`` (*L* = 16)                         51             13          80
``dc_stream_misses_in_flight_x100`` (mean x100, *L* = 16)  261            66          400
``dc_stream_misses_in_flight_max`` (*L* = 16)              4              1           4
``dc_stream_mshr_busy_x100`` (mean x100, *L* = 16)         376            93          -
``dc_stream_lat<L>_rd_bw_pct``, *L* = 0, 2, 4, 6, 8, 12,   100, 93, 84,   28, 25, 22, -
32                                                         76, 69, 59, 34 20, 18, 15,
                                                                          8
``dc_stream_lat<L>_misses_in_flight_x100``                 137, 145, 169, 28, 37, 44, -
                                                           195, 212, 237, 50, 54, 61,
                                                           307            78
``dc_stream_max_lat_80pct`` (longest *L* with 80 %)        4              none (-1)   -
``dc_stream_dw_rd_bw_pct`` (every double word, *L* = 16)   30             13          -
``dc_clean_one_dirty_first_wb_cycles``                     10             10          -
``dc_clean_no_dirty_cycles``                               2              2           -
========================================================== ============== =========== ========

The cache keeps its four MSHRs busy (3.76 on average) but only 2.61 of them have a read on the
bus. A trace of the stream at *L* = 16 shows each miss spending about 22 core cycles of its
MSHR's time off the bus: 3.6 from the last R beat at the AXI port to the fill event (R
crossing and the bus interface's R register), 3 to the install (fill write, install through
the M2 slot, free pulse), 4 until the next miss allocates (``mshr_avail`` is registered, the
offer goes through M1 to M3), 6 from the allocation to the line read handshake (alias probe
through the M2 slot, the write-back buffer check, the registered read request), 1 in the bus
interface's AR register and 4.4 in the AR crossing. Four MSHRs therefore reach 80 % only with a
slave latency of about 5 AXI cycles or less. At *L* = 16 the figure is 51 %; there no design
with four MSHRs can reach 80 %, because the 20 cycles a read spends on the bus already use the
whole budget, so the requirement's figure needs either a memory latency or more reads in flight
than four MSHRs. With every double word loaded, a 16-entry load queue spans only two lines, so
without the stream prefetcher (not built) a kernel of that kind reaches 30 %.

Planted faults
--------------

Each fault was applied to a copy of the RTL in a build folder and run against both tests with
the final testbench; every one made both fail. The first error reported:

========================== ===================================== ================================
fault                      change                                first error (edge; sensor)
========================== ===================================== ================================
clean done before the      ``wk_dc_clean``: done condition       clean done with a write-back
write-backs complete       without ``wbb_empty_i``               outstanding (both)
a miss served from a       ``wk_dc_wbb``: the line lookup        fill beat data differs from the
freed write-back entry     without ``valid_q[e]``                reference (both)
DECERR on a write taken    ``wk_biu_wr``: ``b_err`` for SLVERR   device write error flag; write-
as OK                      only                                  back response error flag
secondary miss matched on  ``wk_dc_mshr``: line compare without  ``DC_MISS`` allocates an MSHR
the wrong line             the lowest line address bit           that holds another line (both)
bus-error record with the  ``wk_biu_wr``: the record's address   bus-error record address differs
wrong line address         always from entry 0                   from the write-back's (both)
store write accepted while ``wk_dc_pipe``: ``accept_ok`` without AMO done pulse without
an AMO is in M4            ``!m4_valid_q``                       ``atomic`` (the AMO's write is
                                                                 lost) (both)
========================== ===================================== ================================

The last fault survived the testbench as first written, whose write ordering followed the
load-store unit's and never put a store write right behind an AMO; the ordering was widened to
the cache's interface and a cover point added. The secondary-miss fault was first caught only
in the streaming phase; the neighbouring-line addresses were added so that random traffic
catches it (now at core cycle 39).

Not covered
-----------

* The stream prefetcher and the walker's probe port of the architecture are not built; the
  streaming figure is measured with the testbench issuing one load per line.
* The load-store unit itself is not in this test: its use of the interface (ordering,
  forwarding, replay) is modelled by the testbench and checked in the load-store unit's test.
* Code coverage is not part of the make target. Built once by hand with
  ``--coverage-line --coverage-toggle`` (edge-application, seed 61) and annotated with
  ``verilator_coverage``, the run left no line of ``rtl/dcache`` or ``rtl/biu`` with an
  unexercised point, and in the crossing's FIFOs only the scan-mode inputs. On sensor-gateway
  (seed 62) the unexercised points are the alias probe and alias eviction (no synonym bit),
  MSHR index bits (one MSHR), and the eviction retry for a line that the write-back buffer
  still holds, which that run did not reach.

What ran
--------

``make test-dcache test-dcache_sensor`` passed (seeds 61 and 62), and the same binaries passed
with seeds 1 to 8 and 11 to 16 in both configurations. The planted faults, the coverage
measurement and a check that a violated bound property fails the run (a planted change of
ARQOS before ARREADY stops it with an assertion error and exit status 1) were run by hand on
copies in a build folder.
