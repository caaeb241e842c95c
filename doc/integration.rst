Integration
===========

This section is for the SoC integrator: the ports of ``wk_core``, its clocks and resets, the
AXI attributes and ID map, the interrupt and Q-Channel behaviour, the debug port and the two
configurations.
``known_issues.rst`` lists what of this is not built yet.

Ports
-----

============================ ===== ============ ==================================================
port                         dir   domain       meaning
============================ ===== ============ ==================================================
``clk_core_i``               in    core         core clock, 400 MHz
``rst_core_ni``              in    async        core reset, active low; sampled in the running
                                                core clock, held low for three cycles at least
                                                (see Resets)
``clk_axi_i``                in    AXI          AXI clock, 200 MHz, asynchronous to the core clock
``rst_axi_ni``               in    async        AXI reset (bus interface and crossing), active
                                                low; assert it only together with the core
                                                reset, held low for three core cycles at least
                                                (see Resets)
``test_en_i``                in    static       scan mode: clock gates transparent, reset
                                                synchronizers bypassed
``hart_id_i[63:0]``          in    static       ``mhartid``
``boot_addr_i[55:0]``        in    static       reset PC (physical), M mode, Bare translation
``irq_m_ext_i``              in    async        machine external interrupt (level)
``irq_s_ext_i``              in    async        supervisor external interrupt (level)
``irq_m_timer_i``            in    async        machine timer interrupt (level)
``irq_m_soft_i``             in    async        machine software interrupt (level)
``time_i[63:0]``             in    core         value of the ``time`` CSR
``bus_error_irq_o``          out   core         write-back error pending (level, until cleared
                                                in the bus-error status CSR)
``qreq_ni``                  in    async        Q-Channel quiesce request
``qaccept_no``               out   core         Q-Channel accept
``qdeny_o``                  out   core         Q-Channel deny
``qactive_o``                out   core         core has work or a wake source is pending
``tck_i``                    in    TCK          JTAG test clock, asynchronous to both other
                                                clocks, at most 20 MHz
``tms_i``                    in    TCK          JTAG test mode select, sampled on the rising
                                                TCK edge
``tdi_i``                    in    TCK          JTAG test data in, sampled on the rising TCK
                                                edge
``trst_ni``                  in    async        JTAG test reset, active low; tie low without a
                                                debugger
``tdo_o``                    out   TCK          JTAG test data out, changes on the falling TCK
                                                edge
``tdo_en_o``                 out   TCK          ``tdo_o`` is driven (Shift-IR or Shift-DR): the
                                                enable of the SoC's TDO pad
``rst_dm_ni``                in    async        Debug Module reset, active low; sampled by a
                                                synchronizer in the running core clock,
                                                held low for three cycles at least (see
                                                Resets)
``ndmreset_o``               out   core         ``dmcontrol.ndmreset``: reset request for the rest
                                                of the SoC, from a flop
``dmactive_o``               out   core         ``dmcontrol.dmactive``: the debugger uses the
                                                Debug Module; keep the core clock running
``stoptime_o``               out   core         the hart is in debug mode with ``dcsr.stoptime``:
                                                stop the SoC's timer (from a flop)
``m_axi_*``                  both  AXI          AXI4 master: 56-bit address, 128-bit data,
                                                4-bit ID, no USER or REGION signals
============================ ===== ============ ==================================================

The asynchronous inputs pass through two-flop synchronizers of the common cells inside the
core; an interrupt line must stay asserted until software clears its source (level
semantics). ``time_i`` must be synchronous to the core clock; a SoC with a timer in another
clock domain converts it (for example with a Gray-coded counter) before the core.

Clocks
------

=========== ========= ======= =================================================
clock       frequency period  runs
=========== ========= ======= =================================================
clk_core_i  400 MHz   2.5 ns  every unit, the Debug Module, the core side of the
                              crossings
clk_axi_i   200 MHz   5 ns    the AXI side of ``wk_axi_cdc`` only
tck_i       20 MHz    50 ns   the debug transport module (TAP, DTMCS, DMI) and the
            (maximum)         TCK side of its two DMI crossings
=========== ========= ======= =================================================

The three clocks are asynchronous. Any ratio between them works; the bandwidth figures assume
400 and 200 MHz. ``syn/wk_core.sdc`` bounds every path between the core and the AXI clock with
its own exception (``synthesis.rst``), and every path between TCK and the core clock likewise. The AXI crossing is one ``wk_cdc_fifo`` per AXI channel, the DMI crossing
one ``wk_cdc_fifo`` per direction (doc/debug.rst). At 128 bits per AXI beat the bus matches
one 64-bit access per core cycle. TCK may be stopped at any time and run at any frequency up to
20 MHz; the core clock must run (``dmactive_o`` asks the SoC to keep it running) for the Debug
Module to answer.

Port timing
-----------

``syn/wk_core.sdc`` constrains the core's ports as follows; an SoC that meets these budgets
meets the core's timing (``synthesis.rst`` gives the figures measured against them). Each budget
is the delay outside the core: the logic in front of an input may take that long after the clock
edge, the logic behind an output needs that much before the next edge. The core keeps the rest
of the period.

================================== ======== ========== ============================================
ports                              clock    budget     notes
================================== ======== ========== ============================================
``m_axi_*`` inputs: AWREADY,       clk_axi  2.0 ns in  40 % of 5 ns
WREADY, the B channel, ARREADY,
the R channel
``m_axi_*`` outputs: the AW and W  clk_axi  2.0 ns out 40 % of 5 ns; every output comes from the
channels, BREADY, the AR channel,                      AXI side of the CDC FIFOs
RREADY
``rst_axi_ni``                     clk_axi  2.0 ns in  asynchronous; bounded by 5 ns into the AXI
                                                       side's synchronizer and by 2.5 ns into the
                                                       core clock's reset cells, hold not checked
``rst_core_ni``                    clk_core 1.0 ns in  asynchronous; bounded by 2.5 ns into the
                                                       core clock's reset cells, hold not checked
``irq_m_ext_i``, ``irq_s_ext_i``,  clk_core 1.0 ns in  asynchronous levels; bounded by 2.5 ns into
``irq_m_timer_i``,                                     their synchronizer, hold not checked
``irq_m_soft_i``
``qreq_ni``                        clk_core 1.0 ns in  asynchronous; timed into the first flop of
                                                       its synchronizer
``time_i``, ``hart_id_i``,         clk_core 1.0 ns in  ``time_i`` is synchronous to the core clock;
``boot_addr_i``                                        the other two are static out of reset but
                                                       timed
``test_en_i``                      clk_core 1.0 ns in  held at 0 for timing (scan mode is not timed
                                                       at speed)
``tms_i``, ``tdi_i``               tck      20 ns in   40 % of 50 ns, captured on the rising edge
``tdo_o``, ``tdo_en_o``            tck      20 ns out  40 % of 50 ns; launched on the falling edge,
                                                       so half a period (25 ns) less the budget
                                                       is the core's
``trst_ni``                        tck      20 ns in   asynchronous; bounded by 50 ns into the
                                                       TAP's reset, hold not checked
``rst_dm_ni``                      clk_core 1.0 ns in  asynchronous; bounded by 2.5 ns into the
                                                       core clock's reset cells, hold not checked
``ndmreset_o``, ``dmactive_o``,    clk_core 1.0 ns out from core-clock registers
``stoptime_o``
``bus_error_irq_o``,               clk_core 1.0 ns out from core-clock registers; ``qactive_o``
``qaccept_no``, ``qdeny_o``,                           also ORs the raw interrupt lines with their
``qactive_o``                                          enables (a combinational path from
                                                       ``irq_*_i``, timed with both 1.0 ns budgets)
================================== ======== ========== ============================================

The clocks are unrelated (no path between them is timed as synchronous); the crossings inside
the core carry their own bounds (``synthesis.rst``, Clock-domain crossings).

Resets
------

The core clock has three reset domains: the core (``rst_core_ni``, and the Debug Module's hart
reset), the bus interface with the core side of the AXI crossing (``rst_axi_ni``) and the Debug
Module (``rst_dm_ni``). Each domain's reset is generated by ``wk_rst_gen`` (doc/common.rst):
its port is sampled as data in the core clock, and the domain's reset asserts at a core clock
edge three or four cycles after the port falls and releases at the fourth or fifth edge after
it rises. So every register of these domains changes only at a core clock edge, also when a
reset asserts, and no register of one domain that samples another's sees an asynchronous
change. Only when ``rst_core_ni``, ``rst_axi_ni`` and ``rst_dm_ni`` are all low (power-on)
do the three domains enter reset at once, without a clock. The AXI side of the crossing is
reset by ``rst_axi_ni`` at once (its VALIDs are low while ARESETn is low), released through
``wk_rst_sync`` in the AXI clock.

Rule: hold ``rst_core_ni``, ``rst_axi_ni`` or ``rst_dm_ni`` low for at least three core clock
cycles with the core clock running (a shorter pulse may be missed); all three together at
power-on need no clock, and take effect at once.

* ``rst_axi_ni`` resets the bus reset domain: the AXI crossing (each side of every FIFO by its
  own domain's reset, the two sides told of each other's through a handshake) and the bus
  interface, which runs on the core clock. It also resets the core (a bus reset implies the
  core's). Every transaction in them is lost, so assert ``rst_axi_ni`` only while
  ``rst_core_ni`` is asserted as well, and together with the interconnect and the memory
  behind the port.
* ``rst_core_ni`` alone (``rst_axi_ni`` high) resets the hart and not the bus interface, which
  keeps every AXI4 rule at the port across it: each VALID stays high with a stable payload
  until its handshake, every write burst sends all its beats (the rest of a write-back cut by
  the reset with WSTRB zero), the answers of the transactions issued before the reset are taken
  and dropped, and no ID is issued again before the answer it still owes has arrived. The
  dirty data of the D-cache and the lines of write-backs not yet sent are lost with the core's
  state; memory keeps what had been written. The Debug Module's system bus accesses complete
  across it.
* After the core's release it fetches from ``boot_addr_i`` in M mode with translation off
  (the first fetch waits while an answer owed to its I-cache ID is outstanding).

Debug resets:

* ``rst_dm_ni`` resets the Debug Module only (a power-on reset of its own), at core clock
  edges like the other two (``wk_rst_gen``, doc/debug.rst), so the core clock must run while
  it is low; with ``rst_core_ni`` and ``rst_axi_ni`` low as well (power-on) it takes effect at
  once. The Debug Module keeps its state across the core's and the bus's resets, so a debugger
  can halt the hart on reset and see ``havereset``. A SoC without a separate debug reset
  connects ``rst_dm_ni`` to the core's power-on reset; it must not connect it to
  ``ndmreset_o``.
* ``rst_core_ni`` resets the hart and not the Debug Module.
* The Debug Module resets the hart itself for ``dmcontrol.ndmreset`` and
  ``dmcontrol.hartreset``: its request (a flop) is the synchronous request of the core's
  reset generator (assertion at the next core clock edge, release two edges after the request
  falls). It is a reset of the core side alone, with the AXI rules above. In scan mode
  (``test_en_i``) the request is ignored. The hart's reset state (its reset request or its
  reset) goes back to the Debug Module through a two-flop synchronizer
  (``dmstatus.allunavail``).
* ``ndmreset_o`` is ``dmcontrol.ndmreset``, from a flop in the core clock: the SoC resets its
  other blocks (and, if it wants, the AXI side with ``rst_axi_ni``, then with the interconnect
  and the memory) while it is high. Because the hart's reset already follows it, a SoC need not
  feed it back into ``rst_core_ni``; if it does, it must hold the AXI reset with the core reset
  as above.
* ``trst_ni`` resets the TAP (as does the Test-Logic-Reset state, five TCK cycles with TMS
  high); a SoC without a debugger ties ``trst_ni`` low, ``tck_i`` low, ``tms_i`` high and
  ``tdi_i`` low. The DMI crossing's FIFOs are emptied by the TCK-side reset or the Debug Module
  reset.

AXI4 master
-----------

* Reads: line fills are four-beat WRAP bursts of 16 bytes, the beat holding the requested byte
  first; device reads and page-table reads are single beats of 1 to 8 bytes at the exact
  address. Reads complete out of order across IDs and in order within an ID; the core keeps at
  most one transaction outstanding per ID.
* Writes: write-backs are four-beat INCR bursts of a whole line with every strobe set; device
  writes are single beats with the strobes of the access. (A write cut by a reset of the core
  side alone: the rest of its beats with WSTRB zero, see Resets.)
* ``AxCACHE``: 4'b1111 for line fills and write-backs, 4'b0011 for page-table reads, 4'b0000
  for device accesses. ``AxPROT``: bit 0 privileged (S or M), bit 1 zero, bit 2 instruction.
  ``AxLOCK`` and ``AxQOS`` are zero.

ID map:

===== ====================================== ====== ==========================================
read  requester                              write  requester
===== ====================================== ====== ==========================================
0-3   D-cache MSHRs (0 only in sensor-gw)    0-1    write-back buffer entries
4-5   I-cache MSHRs (4 only in sensor-gw)    2      device writes
6-7   page-table walkers (6 only in sensor)  3      Debug Module system bus writes
8     device reads
9     Debug Module system bus reads
===== ====================================== ====== ==========================================

A system bus access of the Debug Module (a debugger's memory access through ``sbcs``) is a
single-beat device access (``AxCACHE`` 4'b0000) of 1 to 8 bytes; it does not look into the
D-cache. The bus interface arbitrates it round-robin with the core's other requesters on each
side, so the LSU's device accesses and the debugger's alternate.

Errors: SLVERR or DECERR on a read becomes the precise access fault of the instruction, load,
store, AMO or walk that needed it; nothing is installed in a cache. On a write-back it is
recorded in the bus-error status CSR and raises ``bus_error_irq_o`` until software clears it.

Memory map
----------

The core treats 0x8000_0000 to 0xFFFF_FFFF as cacheable main memory (the PMA table in
``wk_pkg``) and everything else as device memory: device accesses are performed in program
order, non-speculatively, when the access is the oldest instruction. Instruction fetch from
device memory is an instruction access fault. An SoC with another map changes the PMA table.

0x0 to 0xFFF is the Debug Module's window inside the core (doc/debug.rst): the hart reaches it
only in debug mode; outside debug mode a fetch, load, store or AMO there is an access fault, and
no core access to it reaches AXI. The SoC must not place anything the core needs there; the
Debug Module's system bus access still reaches the SoC's own address 0 over AXI.

Interrupts
----------

The four interrupt lines set ``mip.MEIP``, ``mip.SEIP`` (OR-ed with the software-writable bit),
``mip.MTIP`` and ``mip.MSIP``. Priorities, delegation and enables follow the privileged
specification. WFI waits at commit until an interrupt is pending and enabled in ``mie``; in
light idle only the power controller, the interrupt synchronizers and the bus interface are
clocked, and the core fetches within 12 core cycles of the wake interrupt.

Q-Channel
---------

The core is an AMBA LPI Q-Channel device. ``QREQn`` falling starts a quiesce: fetch stops at
an instruction boundary, in-flight instructions commit, the store queue drains, the D-cache is
cleaned, every outstanding AXI transaction completes, the clocks are gated and ``QACCEPTn``
falls. An enabled interrupt pending at any point before acceptance denies the request
(``QDENY`` rises) and the core resumes; a write-back already on AXI still completes. ``QACTIVE``
is high while the core has work or a wake source is pending and stays valid while the core
clock is stopped. ``QREQn`` rising leaves the stopped state and fetch resumes.

Configurations
--------------

Both configurations have the same ports. ``rtl/wk_edge.f`` builds edge-application (the main
configuration) and ``rtl/wk_sensor.f`` sensor-gateway; ``architecture.rst`` lists their sizes.
