Bus interface
=============

The bus interface (``rtl/biu``) is the core's only path to the SoC: one AXI4 master with
128-bit data, 56-bit addresses and 4-bit IDs. ``wk_biu`` runs on the core clock: it arbitrates
the requesters, assigns AXI IDs, issues bursts, routes responses by ID and records write
errors, and routes the accesses to the Debug Module's memory window to the Debug Module
instead of AXI (`Debug Module window and system bus access`_). ``wk_axi_cdc`` carries each AXI
channel across to the AXI clock through one
``wk_cdc_fifo``. The AXI clock runs at half the core clock and moves 128 bits per beat, which
matches one 64-bit access per core cycle.

.. contents::
   :local:

Requesters and IDs
------------------

================== ===================================== ====================================
requester          message                               AXI ID
================== ===================================== ====================================
D-cache MSHR *m*   ``wk_line_rd_req_t`` (line fill)      read 0 + *m* (0 to 3)
I-cache MSHR *m*   ``wk_line_rd_req_t`` (line fill)      read 4 + *m* (4, 5)
walker *w*         8-byte PTE read                       read 6 + *w* (6, 7)
device read        ``wk_dev_req_t`` with ``we`` low      read 8
DM system bus read ``wk_dev_req_t`` with ``we`` low      read 9 (``AXI_RID_SBA``)
write-back entry   ``wk_line_wr_req_t``                  write 0 + entry (0, 1)
device write       ``wk_dev_req_t`` with ``we`` high     write 2
DM system bus      ``wk_dev_req_t`` with ``we`` high     write 3 (``AXI_WID_SBA``)
write
================== ===================================== ====================================

Each requester has at most one transaction outstanding per ID (an MSHR or a write-back entry
is one ID; the LSU performs one device access at a time; a walker reads one PTE at a time; the
Debug Module performs one system bus access at a time). The
bus interface therefore needs no reorder storage: it routes each response beat by its ID and
keeps a small amount of state per ID. Reads complete out of order across IDs, and the
checker asserts that no ID is reused while outstanding.

Transactions
------------

* Line fill: ``ARLEN`` 3, ``ARSIZE`` 4 (16 bytes), ``ARBURST`` WRAP, ``ARADDR`` the requested
  address rounded down to 16 bytes, so the beat that holds the requested byte comes first and
  the burst wraps around the 64-byte line. Each beat is forwarded with its quarter index
  (``beat`` = address bits [5:4]), counted from the first.
* Line write-back: ``AWLEN`` 3, ``AWSIZE`` 4, ``AWBURST`` INCR from the line address, four
  beats with every strobe set (a write-back cut by a reset of the core side alone: the rest of
  its beats with WSTRB zero, see `Reset domains`_).
* Device access and system bus access: ``AxLEN`` 0, ``AxSIZE`` the access size (1 to 8
  bytes, naturally aligned), INCR, the exact address; write data and strobes are placed on the
  byte lanes of the address within the 16-byte beat (a device write cut by a reset of the core
  side alone: its beat with WSTRB zero, see `Reset domains`_), and read data is taken from those
  lanes.
* PTE read: as a device read of 8 bytes.

Attributes:

* ``AxCACHE`` is 4'b1111 (write-back, read and write allocate) for line fills and write-backs,
  4'b0011 (normal, non-cacheable, bufferable) for PTE reads, which do not allocate in the L1
  but may be cached below, and 4'b0000 (device, non-bufferable) for device accesses and system
  bus accesses (which do not look into the D-cache, doc/debug.rst).
* ``AxPROT[0]`` is the privilege of the access (set for S and M; a system bus access carries the
  ``priv`` bit of the Debug Module's request), ``AxPROT[1]`` is 0 (secure:
  the core has no security state), ``AxPROT[2]`` is set for instruction fetches.
* ``AxLOCK`` and ``AxQOS`` are 0: atomics are performed in the D-cache.

Arbitration and flow
--------------------

Read requests: the device read, the system bus read, the walkers, the D-cache and the I-cache
requests go to a round-robin arbiter (``wk_arb_rr``); the winner is written into the AR FIFO of the
crossing
in the cycle of its grant when the FIFO has room (the FIFO's entry is the AR register: its
ready depends only on its own pointers, and it keeps ARVALID and the payload stable on the AXI
side), so one AR leaves per core cycle and a line read reaches the FIFO in the cycle it is
presented. While the FIFO is full the offer toward it may change to a requester nearer the
arbiter's pointer; every requester holds its request until accepted. The grant is the
requester's ready. A request's per-ID state (beat counter, byte offset) is loaded with it.

Write requests: one write engine takes a write-back, a device write or a system bus write
(round-robin among the three, so a debugger's writes and the LSU's device writes alternate). It
loads the AW output register in its first cycle and sends the W beats from the requester's
payload, which the valid/ready rule keeps stable, one beat per cycle when the W channel is
ready. The requester's ready rises with the last W beat, so the 512-bit line
is never copied. The line address of each write-back ID is kept until its response, for the
error record.

Responses: the B channel is always ready on the core side, and R is ready except while a
Debug Module window line is outstanding (below); the caches take every beat of their own MSHRs
and the device, system bus and walker responses are single-cycle pulses. Each R beat is
routed by ID in the cycle it leaves the crossing, without a register: IDs 0 to 3 to the D-cache
fill port, 4 and 5 to the I-cache fill port, 6 and 7 to the walker ports, 8 to the device
response, 9 to the system bus response. The crossing's R output is itself registered state (the
FIFO entry, written on the
AXI clock at least two core edges before, selected by the read pointer; the valid a compare of
the read pointer's Gray register with the synchronized write pointer), so the ID decode, the
per-ID beat counter and the lane shift of a device or PTE read are the only logic between a
register and the requester's port. Each B response goes to the write-back completion (IDs 0
and 1), the device response (ID 2) or the system bus response (ID 3).

Debug Module window and system bus access
-----------------------------------------

The Debug Module serves a 4 KiB window at physical address 0 (``DBG_WIN_BASE``,
doc/debug.rst). The bus interface decodes the window (``dbg_window``: physical address bits
55 to 12 zero) on two requesters:

* A device access of the LSU (``dc_biu_dev_*``) in the window goes to ``biu_dm_win_dev_*``:
  the request with its valid and ready, the response one cycle or more after the handshake,
  without ready. The LSU keeps one device access outstanding, so the window response never
  meets an AXI device response; the three responses share ``biu_dc_dev_valid_o``.
* An I-cache line read in the window goes to ``biu_dm_win_line_*``. The Debug Module answers
  with four 16-byte beats (``wk_line_rd_beat_t``), one per cycle, without ready. The bus
  interface records the MSHR of the request at the handshake and gives it to the beats. From
  the handshake to the last beat (``win_line_busy_q``, a register) R is not taken
  (``biu_axi_r_ready_o`` low): AXI beats of other IDs wait in the crossing's R FIFO, so no AXI
  beat competes with a window beat for the I-cache fill port. A window line takes five cycles
  and happens only in debug mode; the stall costs the other read IDs those cycles.

Nothing else reaches the window through the bus interface: the TLBs let only fetches, loads and
stores in debug mode through to it (doc/mmu.rst), the D-cache never fills a window line (it is
not cacheable), and a walker faults on a PTE address in the window before it reads. Outside
these ports no window address goes to AXI, except from the Debug Module's own system bus
access, which reaches the system bus at any address (the checker asserts it).

System bus access: the Debug Module's requester (``dm_biu_sba_*``, ``wk_dev_req_t``, one access
at a time) is split by ``we``: a read joins the read arbiter with ID 9, a write the write engine
with ID 3, each as a device access with its size and the byte lanes of its address. The
response (``biu_dm_sba_*``, ``wk_sba_rsp_t``) keeps the AXI ``RRESP`` or ``BRESP``, so the DM
can tell DECERR from SLVERR; read data comes from the byte lanes of the address. The access
does not look into the D-cache.

Verification: ``dv/unit/biu`` (``tb_biu``, ``make test-biu``, edge-application sizes, 60,000
cycles) runs the LSU's device port (a third of the accesses in the window), the system bus
access (a fifth at window addresses, which go to AXI) and the I-cache's two MSHRs (a third of
the lines in the window) at once against a Debug Module model (random ready, a device response
one to three cycles after the handshake, a line's beats in the four cycles after it) and an AXI
slave model (random ready and delays, out of order across IDs, SLVERR and DECERR pages), with
the bus-interface checker bound. Each response, write (address, size, strobes, data) and fill
beat (MSHR, quarter, data, error, last) is checked against its request, and each access must
reach the window or AXI as its address says; it needs at least 300 accesses of each kind
(measured: 1,622 and 814 device reads on AXI and the window, 1,558 and 792 writes, 2,230 system
bus reads and 2,236 writes, 4,176 and 2,180 line reads on AXI and the window). A planted
fault, the R stall removed, is caught by ``a_r_stalled_for_win``.

Errors
------

``RRESP`` SLVERR or DECERR on a fill beat is passed on with the beat (``err``); the cache
turns it into the precise access fault of the access that needed the line and installs
nothing. On a device or PTE read or a device write it sets ``err`` in the response, which
becomes the access fault of that load, store or walk. ``BRESP`` SLVERR or DECERR on a
write-back cannot be precise: the bus interface reports it on ``biu_csr_buserr_*`` (response,
ID and line address) for one cycle; the CSR file records it in the bus-error status CSR, whose
pending bit drives the bus-error interrupt output until software clears it.

Idle and quiesce
----------------

``biu_pmu_idle_o`` is high when no transaction is outstanding on any ID (system bus accesses and
orphaned IDs included), no window access is outstanding and no request is held in an output register or the
write engine. The power controller waits for it before accepting
a quiesce request; a write-back already on AXI therefore always completes and its response is
accounted before the core stops.

Clock-domain crossing
---------------------

``wk_axi_cdc`` holds one ``wk_cdc_fifo`` per channel: AW (depth 4), W (8), AR (4) from the
core clock to the AXI clock, and R (8) and B (4) back. The FIFOs' valid/ready sides are the
AXI handshakes themselves: ``AxVALID`` is the FIFO's read-side valid, which does not depend on
``AxREADY`` and stays high with a stable payload until taken, as AXI requires. Depth 8 on R
and W covers the round trip of the Gray pointers (about six cycles at equal clocks), so a
four-beat burst streams without gaps.

Reset: ``rst_axi_ni`` alone resets both sides of every FIFO (each side releases on its own
clock, as the common cell specifies); the core's reset does not reach the crossing (`Reset
domains`_).

Reset domains
-------------

The bus interface and the core side of the crossing are in the bus reset domain: ``wk_biu``
runs on the core clock with its reset generated from ``rst_axi_ni`` at core clock edges
(``u_biu_rst_gen``, a ``wk_rst_gen``, in ``wk_core``). The crossing's AXI side is reset by
``rst_axi_ni`` at once and released in the AXI clock; each side of every crossing FIFO is
cleared only by its own reset and learns of the other's through the FIFO's reset handshake
(doc/common.rst, ``wk_cdc_fifo``), so no core-clock register of the crossing is cleared by
the AXI side's asynchronous reset. A reset of the core side alone (``rst_core_ni``, or the
Debug Module's ``hartreset`` or ``ndmreset``, which enter the core's reset generator by its
``clr_i``) does not reset the bus domain: the core's reset reaches it only as data, through
two flops of the bus domain (``u_core_biu_reset_sync``, input ``core_reset_i``, reading "in
reset" out of the bus reset until it has sampled). The core's reset stays low for at least
two core edges after any assertion, so every core reset is seen; ``core_reset_i`` rises two
edges after the core's reset asserts and falls two edges after the core leaves reset. The
Debug Module, which the core's reset does not reset either, keeps its window and system bus
accesses across it.

While ``core_reset_i`` is high:

* No core requester is granted (read arbiter, write engine, window ports); the system bus
  access goes on.
* No answer reaches a core requester: R beats and B responses of the core's IDs are taken and
  dropped, and so are the window's device response and line beats.
* Every ID of a core requester outstanding then (``rd_orphan_q``, ``wr_orphan_q``, and one bit
  per window port) is orphaned: its answer is still owed by the interconnect, which is not
  reset. The record of outstanding IDs (``rd_busy_q``, ``wr_busy_q``) is bus-domain state and
  survives the core's reset.

Orphaned answers and ID reuse: the beats of an orphaned read ID and the B of an orphaned write
ID are taken (R and B stay ready) and passed to no requester, so no fill, PTE or device data of
a transaction issued before the reset reaches a requester reset since; a write-back error in
such a B is not recorded (the core's reset cleared the bus-error status). After the core leaves
reset, a requester whose ID is orphaned is not granted (its ready stays low) until the last
beat or the B of the old transaction has arrived and been dropped, so no ID is issued again
while the interconnect still owes its answer, and responses in order per ID cannot hand the old
answer to the new request. The power controller's ``biu_pmu_idle_o`` counts orphaned IDs as
outstanding.

Write bursts: the AXI side of the crossing is not reset, so an AW or AR in its FIFO keeps its
VALID and payload until its handshake. The write engine does not hold the line of a write-back
(its W beats come from the write-back buffer's entry, which the core's reset empties), so a
burst of a core requester in progress when ``core_reset_i`` rises sends its remaining W beats
with WSTRB zero and data zero, WLAST on the last; the requester's ready is not raised for it.
Up to ``core_reset_i`` (two or three core edges after the reset's assertion) its beats still
come from the buffer's entry, whose index and data are flops without reset, so they are the
line's own. The memory therefore holds the beats sent before the cut and keeps its old data in
the rest of the line: the dirty data of a core being reset is lost, as every core state is, and
no other line is written. A device write cut the same way writes no byte. A system bus write is
never cut.

Isolation at the reset's assertion: the core's reset asserts at a core clock edge
(``wk_rst_gen``: ``rst_core_ni`` is sampled as data and becomes the synchronous request of the
core's reset stage), as does the Debug Module's, and the bus domain's own reset likewise. So
every core-domain register that a bus-domain register samples changes at a core clock edge,
also when the reset asserts: at that edge the bus-domain register samples the request as it
was before it, at the next one the reset state, as on any synchronous path, and no bus-domain
register sees a change inside its setup and hold window. The bus interface samples its
requesters' valids and payloads combinationally (the AR offer is written into the AR FIFO in
the cycle of its grant; the write engine loads AW from the granted request and W from its
payload). The requesters' valids and payloads are still built the way an asynchronous
assertion needed (each request's valid one flop, or a compare that can only fall when the
reset clears its bits, reset to 0; its payload in flops without reset, written only while
the valid is low or with it), which the edge-asserted reset no longer depends on:

=========================== ==================================== ==============================
path                        valid                                payload
=========================== ==================================== ==============================
I-cache line read           ``req_valid_q`` (``wk_icache_mshr``) ``req_q``, no reset
D-cache line read           ``rd_pres_q`` (``wk_dc_mshr``)       ``line_q``, ``crit_q``,
                                                                 ``priv_q`` by ``rd_idx_q``, no
                                                                 reset
D-cache write-back (AW, W)  ``pres_valid_q`` (``wk_dc_wbb``)     ``line_q``, ``data_q`` by
                                                                 ``pres_idx_q``, no reset
device access (AR, AW, W,   ``state_q == DV_REQ``                ``we_q``, ``paddr_q``,
window)                     (``wk_lsu_dev``; 2 bits, DV_WAIT     ``size_q``, ``data_q``,
                            cannot pass through DV_REQ)          ``priv_q``, no reset
walker PTE read             ``rd_valid_q`` (``wk_mmu_ptw``, the  ``cur_q``, ``level_q``,
                            state compare in a flop of its own)  ``ptr_q``, no reset
system bus hold             ``!qaccept_nq`` (``wk_pmu_seq``)     none
=========================== ==================================== ==============================

The device access's privilege is taken with the access instead of from the CSR file. The
answers toward the core's requesters go into registers that the core's reset holds, and are
dropped from ``core_reset_i`` on. Only at power-on (``rst_core_ni``, ``rst_axi_ni`` and
``rst_dm_ni`` all low) do the three core-clock domains enter reset at once, without a clock;
then every receiver is in reset as well.

The AXI reset: ``rst_axi_ni`` resets the bus interface, the crossing and every transaction in
them (and the core), so it is asserted only while the core's reset is asserted as well, held
low for at least three core cycles with the core clock running (doc/integration.rst, Resets);
a system bus access outstanding at an AXI reset loses its answer.

Miss latency budget
-------------------

The cycles a D-cache line fill holds its MSHR, step by step, in core cycles (2.5 ns) with the
AXI clock at half the core clock (5 ns) and the streaming program's fixed first-beat latency of
8 AXI cycles (``lat8`` profile of the AXI memory model). A crossing costs its destination's
three-flop synchronizer of the Gray write pointer (the reset handshake mode of the crossing's
FIFOs) plus the phase of the destination clock; the figures are by construction of the RTL:

=============================================== ============ ====================================
step                                            core cycles  where
=============================================== ============ ====================================
MSHR allocation edge to the line read presented 1            D-cache: the MSHR's request register
                                                             is loaded at the allocation edge
read presented to AR in the AR FIFO             0            ``wk_biu_rd``: the granted read is
                                                             written at the edge of its grant, in
                                                             the cycle it is presented
AR FIFO write to the AR handshake               6 to 8       AR crossing: the write pointer's Gray
                                                             register changes at the write edge;
                                                             three AXI-clock flops synchronize it
                                                             (ARVALID after the third AXI edge);
                                                             the slave takes AR at the fourth
AR handshake to the first R handshake           16           memory (8 AXI cycles)
first R handshake to its fill event             3 to 4       R crossing: three core-clock flops
                                                             synchronize the write pointer; the
                                                             beat goes to the D-cache's fill port
                                                             in the cycle its valid rises
first fill event to the last                    6            one beat per AXI cycle
last fill event to the MSHR free                1            D-cache: written in its arrival
                                                             cycle, installed in the next
=============================================== ============ ====================================

Allocation to free: 33 to 36 core cycles, about 34.5 at a random clock phase; a prefetch
allocates the freed MSHR in the next cycle, so an MSHR turns over in about 35.5 cycles. Four
MSHRs then carry a line every 8.9 cycles, 90 % of the R channel (a line takes 8 core cycles of
R beats), which leaves the rest of the target's budget (a line per 10 cycles: 40 cycles per
MSHR) to the cache's own cycles and to stalls of the load stream. Before the R register was
removed, each beat was registered once more between the crossing and the requesters (one cycle
more per line).

The AR and R crossings are at the minimum of the common cell (``wk_cdc_fifo``) in its reset
handshake mode: the entry and the Gray pointer are written at the same source edge, the
destination reads the entry on the synchronized pointer without an output register, and the
three synchronizer flops are the metastability protection (two) and the margin that lets a
reset request of the other side be seen before a pointer bit its reset cleared (one). What is left
above the synchronizers is the D-cache's cycle from allocation to the presented read: the
demand allocation is decided at the end of M3 (the tag compare, the end of the cache's
longest path), too late for the arbiter and the AR FIFO's write in the same cycle.

Timing at 2.5 ns
----------------

Every output of ``wk_biu`` toward the caches and toward the crossing is a register, except the
AR offer, which is the arbiter's output into the crossing FIFO's entry registers, and the R
routing, which starts at the crossing's R output (registered state of the FIFO). The longest
core-clock paths are the read arbiter (four to five requesters, one level of round-robin
select, from the requesters' registered requests) into the AR FIFO entries and write pointer,
and the R routing: the FIFO's read multiplexer (one of eight entries by the read pointer), the
beat's ID decode selecting one of a few destination valids and the per-ID beat counter (16:1
of 2 bits), into the D-cache's fill path (its fill write choice and the LSU's fill event). The
D-cache writes a beat in its arrival cycle, so the read multiplexer and the ID decode (about
0.3 ns) now come in front of its fill path; that sum was not timed after synthesis. The bus
reset domain adds a 16:1 look-up of the orphaned IDs by the beat's ID, in parallel with the beat
counter's, and an AND into the routed valid; on the read arbiter's inputs, a look-up of the
orphaned IDs by each requester's MSHR field and an AND with ``core_reset_i`` (a flop). Neither
has been synthesized yet. The device write lane placement is a 16-way byte shift of a 64-bit
value, under 1 ns.

Ports of wk_biu
---------------

================================== ===== ========================================================
port                               dir   meaning
================================== ===== ========================================================
``rst_ni``                         in    bus reset: ``rst_axi_ni`` released in the core clock
``core_reset_i``                   in    the core side is in reset (the core's reset as data,
                                         a flop of the bus domain, `Reset domains`_)
``ic_biu_rd_valid_i/ready_o``      in/o  I-cache line read, ``ic_biu_rd_req_i``
``biu_ic_rd_valid_o``              out   I-cache fill beat ``biu_ic_rd_beat_o``
``dc_biu_rd_valid_i/ready_o``      in/o  D-cache line read, ``dc_biu_rd_req_i``
``biu_dc_rd_valid_o``              out   D-cache fill beat ``biu_dc_rd_beat_o``
``dc_biu_wr_valid_i/ready_o``      in/o  write-back, ``dc_biu_wr_req_i``
``biu_dc_wr_valid_o``              out   write-back completion ``biu_dc_wr_rsp_o``
``dc_biu_dev_valid_i/ready_o``     in/o  device access, ``dc_biu_dev_req_i``
``biu_dc_dev_valid_o``             out   device response ``biu_dc_dev_rsp_o``
``mmu_biu_walk_valid_i``           in    per walker: PTE read at ``mmu_biu_walk_paddr_i``,
``biu_mmu_walk_ready_o``           out   with its ready
``biu_mmu_walk_valid_o``           out   per walker: PTE response ``biu_mmu_walk_rsp_o``
``biu_dm_win_dev_valid_o``         out   window device access ``biu_dm_win_dev_req_o``
``dm_biu_win_dev_ready_i``         in    ... taken at this edge
``dm_biu_win_dev_rsp_valid_i``     in    window device response ``dm_biu_win_dev_rsp_i``
``biu_dm_win_line_valid_o``        out   window line read ``biu_dm_win_line_req_o``
``dm_biu_win_line_ready_i``        in    ... taken at this edge
``dm_biu_win_line_beat_valid_i``   in    window line beat ``dm_biu_win_line_beat_i``
``dm_biu_sba_valid_i/ready_o``     in/o  system bus access ``dm_biu_sba_req_i``
``biu_dm_sba_valid_o``             out   system bus response ``biu_dm_sba_rsp_o``
``biu_csr_buserr_valid_o``         out   write-back error: ``_resp_o``, ``_id_o``, ``_addr_o``
``biu_pmu_idle_o``                 out   nothing outstanding or held
``biu_axi_<ch>_*``                 o/i   the five AXI channels, core clock side, to the crossing
================================== ===== ========================================================
