Synthesis, timing and layout
============================

How the core is synthesized and timed before placement (``make synth``), how each unit of
sensor-gateway is laid out (``make pnr``), the gate-level checks of the synthesized netlist
(``make gl-test``, ``make gl-xcheck``), the timing exceptions and their reasons, and the
figures of the last runs. None of these targets is part of CI; each needs ``FLOW_HOME``, the
OpenROAD flow's folder. Everything they produce goes under ``$(BUILD_DIR)``; no netlist,
layout or report is committed.

One flow setup
--------------

``syn/config.mk`` and ``syn/wk_core.sdc`` serve every run. ``WK_CFG`` picks the configuration's
file list (``rtl/wk_edge.f``, ``rtl/wk_sensor.f``), ``WK_UNIT`` the top: ``wk_core`` (the
default, ``make synth``) or one first-level unit of it as its own top (``make synth-unit``,
``make pnr``). The SDC reads the top's name (``DESIGN_NAME``) and constrains either the core
(its ports, both clocks, the crossings) or the unit (below). A unit that ``wk_core``
instantiates with other parameters than its defaults takes them from a named set of
``config.mk`` (``wk_decode`` and ``wk_rob`` with the FPU present; ``UNIT_PARAMS`` names another
set, for the issue queues and the integer register file inside ``wk_isu``).

Synthesis (``make synth``)
--------------------------

``make synth`` (``SYNTH_CFG``, default ``edge``) runs three steps and stops at the first that
fails; ``make synth-sta`` runs the last two again on the netlist of an earlier run:

1. The stock OpenROAD flow's ``synth`` step with ``syn/config.mk`` and ``syn/wk_core.sdc``, on
   ASAP7: the slang front end, Yosys's coarse synthesis without its own ABC run
   (``SYNTH_ARGS = -noabc``), then the flow's flop mapping and its ABC mapping to the standard
   cells. Synthesis is hierarchical (below): ABC maps one kept module at a time. RAM arrays
   over 4,096 bits are RAM macros (``fakeram*``, ``fakeregfile*``) placed by the RAM wrappers
   ``wk_ram_1p`` and ``wk_ram_1r1w`` (``common.rst``); the flow takes their liberty and LEF views
   and treats them as black boxes. ``SYNTH_CORES`` (default 2) threads for the flow's OpenROAD
   steps (Yosys and ABC run on one thread).
2. ``syn/wk_sta.tcl`` through the flow's ``run`` target, under ``/usr/bin/time -v``
   (``wk_sta_time.txt``): OpenSTA at the slow corner (WC) with ``syn/wk_core.sdc`` (both
   clocks, delays on every port, the crossings' exceptions), ideal clocks, no wire load. Setup
   is checked on data pins only: the reset nets are not buffered before placement, so recovery
   and removal checks are left to layout. Only the slow corner's libraries are read, which
   takes a third of the memory off the delay calculation. ``SYNTH_STA_BUFFER=0`` (the
   default) times the netlist as synthesized, each net with its one driver, whose delay is the
   library's for the whole pin load (extrapolated past the tables on the largest nets), and
   sets the fanout limit ``SYNTH_STA_FANOUT`` (default 32) on the design so that every net above
   it is a reported violator; ``SYNTH_STA_BUFFER=1`` first runs the flow's pre-placement
   buffering of high-fanout nets (``repair_design -pre_placement``), which on the
   1.3-million-cell netlists needs more memory and time than the timing itself (Results). In
   both modes every net above the limit before buffering is named with its load count, its
   driver and its kind (constant when a tie cell drives it, else clock, reset or data). The
   step writes ``wk_sta_*.rpt`` into the flow's reports folder: the mode, cell and macro
   counts in all and per unit, the flop arrays above 4,096 bits, the nets above the fanout
   limit, the worst endpoint and every failing endpoint per path group (``-format end``), the
   start and end point of each failing endpoint's worst path (``-format summary``), the 100
   worst paths in full, every path between the core clock and the AXI or JTAG clock (the SDC
   cuts the JTAG clock from the AXI clock), every endpoint of the crossings' exceptions and the
   slew, capacitance and fanout violators. The path groups are the three clocks (``clk_core``,
   ``clk_axi``, ``tck``) and the crossings' exceptions.
3. ``syn/wk_synth_report.py`` reads those reports and prints the mode with the step's wall time
   and peak memory, the cell count (before and after buffering), the macro count, the cells
   and macros of each unit, the flop arrays above 4,096 bits, the nets above the fanout limit
   (the largest data nets by name), the worst and total negative setup slack per clock and for
   the crossings' exceptions, the failing endpoints grouped by the units of their path's start
   and end point (count, worst and total slack; an endpoint of slack 0, a latch that borrows
   to its limit, is met), the number of paths between the clocks that no exception covers, every crossing endpoint with its slack, the drive-limit violator counts,
   and the 20 worst paths with their slack, their logic depth (the cells of the data path
   between start and end point, buffers included) and the units they pass through. A missing
   report or section, or a line it cannot read, fails it.

Every first-level unit of ``wk_core`` keeps its own module (``SYNTH_KEEP_MODULES``, below), so
the netlist's first hierarchy level is the units: a cell of a unit is named ``u_lsu/...``
(with ``/`` between kept levels and ``.`` between levels that synthesis flattened into their
parent, ``u_lsu/u_lq.u_age...``); a cell of ``wk_core``'s own logic (its two reset
synchronizers) has no separator. The SDC's exceptions name their cells with ``.`` between the
RTL's levels and match either separator (``wk_cells`` in ``syn/wk_core.sdc``), so they hold
whichever levels synthesis keeps; a pattern that matches no cell stops the constraints.

Flow settings
-------------

``syn/config.mk`` holds the flow settings, each with its reason. These differ from the flow's
defaults for this design:

* ``SYNTH_HIERARCHICAL = 1`` with ``SYNTH_MINIMUM_KEEP_SIZE = 10000``: modules estimated above
  10,000 NAND2 equivalents keep their hierarchy and are mapped by ABC one at a time; smaller
  ones are flattened into their parent and optimized with it. ABC's mapping of the flattened
  core needed more memory than the shared machine had (two runs killed by the out-of-memory
  killer, the second at 7 GB). Logic is not optimized across a kept module's
  boundary, so a path through several kept modules is mapped in pieces, each against the
  whole period: the slack of such a path is pessimistic compared with a flat mapping.
* ``SYNTH_KEEP_MODULES``: every first-level unit of ``wk_core`` (``wk_bpu`` to ``wk_pmu``, 17
  modules, named as the slang front end names them, ``wk_biu$wk_core.u_biu``) keeps its module
  whatever its size, so that cells and paths are counted per unit. Without it the units under
  10,000 NAND2 equivalents (the bus interface, the AXI crossing, the power controller,
  dispatch) and the glue of the FPU, the prefetcher and the ROB were flattened into
  ``wk_core`` and counted there.
* ``ABC_AREA = 1``: ABC's area script (one structural choice pass, then mapping constrained
  by the clock period, buffering and sizing) instead of the speed script, whose five rounds of
  resynthesis took 12 minutes on a single kept module of about a twentieth of the core's
  logic; the whole core would have taken hours. Both scripts map against the clock period
  (``ABC_CLOCK_PERIOD_IN_PS``); the speed script's resynthesis would give shorter paths.
* ``ABC_CLOCK_PERIOD_IN_PS = 2500``, because the flow reads the period from the SDC only when it
  is a literal.
* ``SYNTH_MEMORY_MAX_BITS = 8192``, because the L1-BTB's data array (16 sets of four 72-bit
  entries, 4,608 bits) is built from flops on purpose (it is read and compared in one cycle)
  and Yosys infers it as a memory before mapping it to flops.
* ASAP7 as the tool notes give it: ``CORNERS = WC BC`` with ``WC_LIB_FILES`` and
  ``BC_LIB_FILES`` (the standard cells' NLDM views and the RAM macros'), the macros in
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, ``MACRO_PLACE_HALO = 2 2``, an empty
  ``ADDER_MAP_FILE``, ``SYNTH_HDL_FRONTEND = slang``.
* Layout: ``CORE_UTILIZATION = 45`` (the core sized from the synthesized cell and macro area),
  aspect ratio 1, a 2 um margin, ``PLACE_DENSITY_LB_ADDON = 0.10``; the power controller gets
  5 % (its seven clock gates and few flops are below the smallest core that the platform's
  power grid fits, and its 40 pins need the perimeter). ``POST_FINAL_REPORT_TCL`` runs
  ``syn/wk_pnr_final.tcl`` at the end of the flow's final report (Layout, below). The unit's
  utilization is computed once each time the flow reads ``config.mk`` (a simply expanded
  variable; the flow starts a new make for each step, after synthesis has written what the
  computation reads): as a recursively expanded, exported variable it ran its script over
  the netlist at every command and every ``$(shell)`` of the flow's makefiles, which kept a
  260,000-cell unit's synthesis step in the makefiles for more than 25 minutes after Yosys had
  finished.

Clock-domain crossings
----------------------

The two clocks are unrelated, and ``syn/wk_core.sdc`` has no asynchronous clock groups: every
crossing has its own exception, so that its delay is bounded, and a path between the clocks
that no exception covers is timed as a synchronous one and counted by ``make synth``. OpenSTA
has neither ``set_max_delay -datapath_only`` nor ``set_bus_skew``: each exception is
``set_max_delay <bound> -ignore_clock_latency`` (measured from the launching flop, whatever the
clock edges, without clock insertion delay), and a maximum delay on a group of bits also
bounds their skew, as no bit arrives before it is launched. Hold is not checked on a crossing.

================================= ============ ===============================================
path                              bound        reason
================================= ============ ===============================================
``wk_cdc_fifo`` Gray write        2.5 ns       one period of the faster clock: within one
pointer into the read side's                   destination period, and the skew between the
``wk_sync``; Gray read pointer                 pointer bits stays below one period of the
into the write side's ``wk_sync``              launching side, so a synchronized pointer is
                                               always a value the pointer had
``wk_cdc_fifo`` storage (write    one read     an entry is written at the edge that advances
clock) to every read-clock        period       the write pointer, which needs two read edges
endpoint (read combinationally                 in the synchronizer before the read side uses
at the read pointer)                           the entry: data within one read period has
                                               settled by then
``wk_cdc_fifo`` reset handshake:  2.5 ns       each side's request and acknowledge are single
each side's request and                        levels held until answered; with the pointers'
acknowledge flops into the other               bound the request (two stages) is seen no later
side's ``wk_sync``                             than a pointer bit its reset cleared (three)
``rst_core_ni``, ``rst_axi_ni``,  2.5 ns       ports sampled as data by the core clock's reset
``rst_dm_ni`` into the reset                   generators (``wk_rst_gen``) and the hart-state
generators and the hart-state                  synchronizer: the first flop may go metastable,
synchronizer                                   the second re-times it
``rst_axi_ni`` into the AXI       5 ns         asynchronous assertion, release re-timed by
side's ``wk_rst_sync``                         the synchronizer
interrupt lines into the CSR      2.5 ns       asynchronous level inputs: a change is seen at
file's ``wk_sync``                             the next or second core edge
================================= ============ ===============================================

The remaining timing exceptions of the SDC: ``test_en_i`` is held at 0 (scan mode is not timed
at speed), and every port has a delay of 40 % of its clock's period on the outside
(``integration.rst``, Port timing). For ``wk_axi_cdc`` laid out or timed alone the same
procedures apply the FIFO exceptions to its own cells; each FIFO side is reset in its own
clock (``rst_biu_ni`` on the core clock, ``rst_axi_ni`` on the AXI clock), so no reset
crosses the clocks.

Minimum delays (hold at the ports)
----------------------------------

The delays above are maximum delays, for setup. Every port also has a minimum delay, for hold,
the same against every clock and at both corners, from the neighbour's fastest path
(``syn/wk_port_min.tcl``):

* An input may change 25 ps after the clock edge: the clock-to-Q of the platform's fastest
  flop at the fast corner, ``DFFHQNx1_ASAP7_75t_R`` in the RVT FF library, 29.7 ps with a 10 ps
  clock slew into one gate's input (the reset flop ``DFFASRHQNx1`` 34.4 ps), rounded down; the
  wire is taken as zero and there is no gate after the flop.
* An output must hold until 20 ps after the edge (``set_output_delay -min -20``): the largest
  hold time of the platform's flops at either corner, ``DFFASRHQNx1_ASAP7_75t_R`` in the RVT
  SS library, 16.2 ps (``DFFHQNx1`` 14.0 ps; 8.3 to 8.9 ps at FF), rounded up, behind a wire
  taken as zero.

The figures are OpenSTA's for the libraries that the flow reads (``CORNERS = WC BC``: the SS
and FF RVT views). The edge is the clock's arrival at a register of the top in the same clock
(``-reference_pin``, the first edge-triggered register that OpenSTA lists): in ``wk_core`` the
neighbour's register is a leaf of the same clock tree, so after clock-tree synthesis a port's
hold check sees the top's own clock skew, not its whole insertion delay; before it, with ideal
clocks, the edge is the clock's. Referred to the edge at the clock port instead, a unit's
inputs would have to make up the unit's whole insertion delay with hold buffers: in the AXI
crossing's layout 2,994 endpoints (the FIFO storage written from the core side) failed hold by
up to 174 ps after clock-tree synthesis, more than the flow's hold repair could buffer. OpenSTA
keeps one reference per port and clock, so the reference also applies to the port's maximum
delay (the neighbour's launching or capturing register clocked at that leaf), and the minimum
delays are applied last (``wk_port_min_delays``, after every budget), to every port that has a
maximum delay, against each of its clocks. This holds for the core's ports (the AXI channels
and the AXI reset against the AXI clock, the JTAG ports against TCK, every other port against
the core clock) and for every port of a unit timed or laid out alone. The asynchronous inputs
whose hold is not checked (the resets, the interrupt lines, ``trst_ni``) have the minimum delay
too.

``syn/wk_port_min.tcl`` also reads the port delays in force back (OpenSTA's ``write_sdc``) and
lists every input but a clock and every output but a power-controller gated clock
(``clk_*_o``) that lacks a minimum or a maximum delay against one of its clocks, or whose
minimum is not below its maximum (a delay set without ``-min`` serves as both: an input then
arrives no earlier than its setup budget and no hold check at the port can fail).
``make synth`` and ``make synth-unit`` stop before timing on such a port (``wk_port_min.rpt``
in the reports folder); ``make pnr`` writes the count into ``wk_pnr_final.rpt`` and
``syn/wk_pnr_report.py`` fails a unit whose count is not 0.

Results: sensor-gateway
-----------------------

The netlist of the tree at commit 77950b1 (before the keep list of Flow settings, so the units
under 10,000 NAND2 equivalents were flattened into ``wk_core``), ``make synth SYNTH_CFG=sensor``
on the shared machine (2 threads): Yosys 56 min 53 s at 2.7 GB peak, the netlist to OpenDB 1 min
45 s at 3.4 GB. 1,267,181 cells and 12 RAM macros (the L2-BTB's four ways, three
``fakeram7_64x28`` each), 164,421 square micrometres before placement (Yosys ``stat``), 34.4 %
of it in flops. Cells and macros per unit (``wk_sta_units.rpt`` of ``syn/wk_sta.tcl``):

=================== =========== ====== ========================================================
unit (first level)  cells       macros notes
=================== =========== ====== ========================================================
``dcache``          256,323     0      data array 211,853: eight banks of 512 bytes, each at the
                                       RAM wrapper's 4,096-bit limit, so flops (below)
``ifu``             223,001     0      I-cache 177,950: 16 data banks of 2,048 bits and the tags,
                                       flops for the same reason; instruction buffer 26,367
``isu``             205,535     0      integer register file 117,232 (64 registers, 9 read and 5
                                       write ports); FP register file 41,260
``rob``             109,059     0      ``wk_rob_entries`` 91,568; CSR file 17,095
``bpu``             106,776     12     TAGE-class predictor 39,755
``mmu``             98,696      0      L2 TLB 31,372; eight PMP checkers of 5,155 each
``exu``             56,041      0      multiplier 35,971
``ftq``             48,478      0
``lsu``             47,891      0      load queue 16,846, store queue 12,558
``fpu``             44,126      0      FMA 33,136, divide and square root 10,750 (its glue counts
                                       under wk_core)
``rename``          27,672      0
wk_core             35,713      0      gates of the units that synthesis flattened into
                                       ``wk_core`` (below)
``axi_cdc``         2,904       0      flops only (likewise)
``decode``          2,546       0
``btbpf``           1,807       0      flops only (likewise)
``biu``             588         0      flops only (likewise)
``pmu``             19          0      flops only (likewise)
``dispatch``        2           0      flops only (likewise)
=================== =========== ====== ========================================================

As in the edge-application netlist below, ABC names the gates it maps in a flattened module
without hierarchy, so the gates of ``wk_biu``, ``wk_axi_cdc``, ``wk_pmu``, ``wk_dispatch``,
``wk_btbpf`` and the glue of ``wk_fpu`` and ``wk_rob`` count under ``wk_core``. With the keep
list every one of them is its own module (checked on this tree's elaborated design: the 17
units carry ``keep_hierarchy`` after the flow's keep step); sensor-gateway has not been
synthesized again with it.

Timing of this netlist (``make synth-sta SYNTH_CFG=sensor`` on a copy of it, with this tree's
``syn/wk_core.sdc``) has not completed: no worst or total negative slack per clock, no worst
path and no crossing figure of the core exists yet. The runs, each under ``/usr/bin/time -v``,
the first three with a guard that stopped them when the machine ran short of memory, the others
marked as the first process for the out-of-memory killer to take, so that the other builds
sharing the machine kept running:

=============================== ========== ========== ==========================================
run                             wall time  peak       where it stopped
=============================== ========== ========== ==========================================
both corners, no buffering      10 min     4.5 GB     in the first timing report, stopped by a
                                                      guard at 0.9 GB free on the machine
slow corner, no buffering (2)   5 to 8 min            stopped by the guard likewise, before
                                                      timing
slow corner, no buffering       10 min 53  4.0 GB     out-of-memory killer, in the first timing
                                                      report (the cell, unit, array and fanout
                                                      reports were written)
slow corner, no buffering       5 min 58   2.6 GB     an error in the script's fanout listing,
                                                      since corrected
slow corner, no buffering       3 min 6    1.4 GB     out-of-memory killer while reading the
                                                      SDC: 22 GB of the 24 GB were in use by
                                                      other builds
slow corner, no buffering       6 min 43   1.9 GB     out-of-memory killer, before timing
=============================== ========== ========== ==========================================

A run of the main tree's timing step with buffering (``repair_design -pre_placement``), part of
the ``make synth`` that made this netlist, ended after 10 minutes in ``repair_design`` at 5.9 GB
without a report. Reading the database takes 1 minute, the SDC 2 minutes (its exceptions'
patterns match against 1.3 million cells), the counts below 3 to 5 minutes; the first timing
report needs more than the 4.0 GB seen. On a machine with 8 GB free the slow-corner run without
buffering is expected to complete; it was not seen to.

Written by the completed parts of those runs (``wk_sta_cells.rpt``, ``wk_sta_units.rpt``,
``wk_sta_arrays.rpt``, ``wk_sta_fanout.rpt``): the counts above, one flop array above 4,096 bits
(Flop arrays, below), and 45 nets above 32 loads before buffering: 7 clock nets (the gated
back-end clock ``clk_be`` with 144,314 loads, ``clk_lsq`` 3,202, ``clk_core_i`` 2,364,
``clk_fpu`` 2,360, ``clk_axi_i`` 1,164, ``clk_pf`` 1,024, ``clk_walk`` 322), the core reset
``rst_n`` (7,487 loads), tie-cell constants on unused set, reset and data inputs (up to 2,085
loads, in the CSR file), and data nets of 44 to 59 loads (bits of the branch-resolution bus
from ``wk_exu``'s register and of the CSR state). Unbuffered, every such net has its driver's
delay with the whole load; the clock and reset nets are ideal and excluded before placement.

Results: edge-application
-------------------------

Whole-core timing of the tree of commit a9507c3
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_CFG=edge SYNTH_CORES=2`` (no pre-placement buffering) on a copy of the tree
of commit a9507c3: the three core-clock reset generators (``wk_rst_gen``), the AXI crossing's
reset handshake, the Debug Module's end of a lost system bus access, and the suppression
table's fixed-priority training grants; the table's registered training stage came after it
and is not in this netlist. The SDC was read as committed. Synthesis 51 min 15 s (3.9 GB peak),
netlist to OpenDB 1 min 36 s (4.1 GB), timing step 3 min 46 s (5.0 GB), with a .ci/run of 8
jobs beside it for most of the time. Reports ``wk_sta_*.rpt`` of the timing step:

* 1,171,923 cells, 136 RAM macros.
* ``clk_core``: 2 failing endpoints, both data inputs of synchronizers that sample the core's
  reset as data (``u_in_reset_sync``, -106,990.3 ps, and ``u_core_biu_reset_sync``,
  -106,477.1 ps): the reset generator's last flop reaches them through the scan-mode bypass
  gate (an AO21) that drives the whole unbuffered core reset net, 89,645 ps in that gate alone.
  Since that run the two synchronizers take the generator's flop before that gate
  (``wk_rst_gen``'s ``rst_state_no``); not timed with the core again. Every other ``clk_core`` endpoint meets: the worst, the
  prefetcher's clock-gate enable latch (``u_pmu/u_cg_pf``) from the prediction unit's L1-BTB
  update register, at 0.0 ps with its borrow; the worst flop endpoint +89.4 ps (a D-cache tag
  macro into the ROB's event counters, ``wk_sta_paths.rpt``). The suppression table's
  counters, which failed by 350.6 ps on the tree of commit e6be9e3, meet with the
  fixed-priority grants.
* ``clk_axi`` +2,653.5 ps; ``tck`` +4,910.9 ps; 8,443 crossing endpoints under their
  exceptions, worst +352.6 ps (the hart's reset state synchronizer for the Debug Module); every
  one of the 2,597 paths between the clocks has an exception.

Whole-core timing of the tree of commit e6be9e3
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_CFG=edge SYNTH_CORES=2`` (no pre-placement buffering) on a copy of the tree
of commit e6be9e3: the prediction unit's L3-BTB, the load-pipe and miss-path changes, the
completion-port and FTQ-port removals, the power controller's reset flop, the debug units
(transport, Debug Module, triggers, debug mode), the bus interface in the AXI reset domain.
Run on the shared machine (load average 7 to 14 where sampled), measured by the flow's logs and
``/usr/bin/time -v``:

============================== ============ ===================================================
step                           wall time    peak memory
============================== ============ ===================================================
slang front end                27 s         0.6 GB
synthesis (Yosys, ABC)         72 min 17 s  4.0 GB (Yosys)
netlist to OpenDB, SDC read    1 min 20 s   4.1 GB
timing step, no buffering      2 min 31 s   4.8 GB
``make synth-sta``, the same   5 min 12 s   4.8 GB
netlist with the JTAG clock's
group (the timing step's
scripts of this page)
============================== ============ ===================================================

The SDC read of that run stopped on a pattern that matches no cell: the Debug Module reset's
synchronizer exception names ``u_dm_rst_sync.sync_q*``, and the synchronizer now sits inside
``wk_dbg_dm_rst`` (``u_dm_rst.u_req_sync``, ``u_dm_rst.u_rst_sync``). The figures below come
from the run's netlist with that one pattern replaced in the flow's copies of the SDC. The
SDC now names the three reset generators (``wk_rst_gen``) that replaced that synchronizer;
``make synth`` has not been run with it.

Netlist: 1,183,471 cells and 136 RAM macros (1,119,083 and 124 on the earlier tree). Cells per
unit (``wk_sta_units.rpt``):

=================== =========== ====== ========================================================
unit (first level)  cells       macros notes
=================== =========== ====== ========================================================
``isu``             263,222     0
``bpu``             193,638     56     earlier tree 171,057 and 44 (without the L3-BTB)
``mmu``             100,090     8
``dcache``          89,353      32
``ifu``             88,045      40
``lsu``             74,972      0
``rob``             70,418      0      earlier tree 60,234 (without debug mode, triggers)
``rename``          58,600      0
``exu``             53,550      0
``fpu``             48,125      0
``ftq``             46,904      0
``btbpf``           46,133      0      earlier tree 34,620 (without the suppression table)
``axi_cdc``         16,497      0
``decode``          11,128      0      earlier tree 3,795 (without the execute triggers)
``dbg_dm``          8,055       0      the Debug Module's flops and its window (kept, as
                                       ``wk_dbg_dm_win`` is above 10,000 NAND2 equivalents);
                                       its other gates count under ``wk_core``
``biu``             6,397       0
wk_core             4,214       0      the reset synchronizers and the gates of the debug
                                       transport and the Debug Module (not on the keep list)
``dispatch``        3,428       0
``dbg_dtm``         540         0      flops only (likewise)
``pmu``             148         0
=================== =========== ====== ========================================================

The reset synchronizers of ``wk_core`` (two flops each) and ``u_dm_rst`` (4 cells) are listed
apart in the report. One flop array is above 4,096 bits, the L1-BTB's data array (4,608 bits,
Flop arrays below). 46 nets are above 32 loads before buffering: 10 clock nets (the gated
front-end clock ``clk_fe`` 45,291 loads, ``clk_be`` 33,915, ``clk_mem`` 21,299), 22 constant
nets, 6 reset nets (the synchronized core reset ``rst_n`` 18,603 loads) and 8 data nets (the
I-cache data macros' address bits, 36 loads, and a bit of the branch-resolution bus, 33).
Drive limits are exceeded on 19,496 pins (slew), 36 (capacitance) and 14 (fanout) before
buffering.

Slow-corner timing before placement (``wk_synth_report.py``; the ``tck`` row and the paths
between the core and JTAG clocks from the ``make synth-sta`` run, the rest the same in both):

========================= ============ ============ ==================== =====================
clock                     WNS          TNS          failing endpoints    worst slack
========================= ============ ============ ==================== =====================
``clk_core`` (2.5 ns)     -350.6 ps    -163,133.7   512                  -350.6 ps
                                       ps
``clk_axi`` (5 ns)        0            0            0                    +2,616.5 ps
``tck`` (50 ns)           0            0            0                    +4,910.9 ps
crossings (max delay)     0            0            0 of 8,420 endpoints +612.8 ps
clock gating checks       0            0            0 of 5               +423.1 ps
========================= ============ ============ ==================== =====================

All 2,587 paths between the core clock and the AXI or JTAG clock are under an exception. The
crossings' exceptions end at 8,420 endpoints (493 on the earlier tree); the worst is the MMU
walk cache's pointer register, reached from the AXI crossing's R storage (read
combinationally at the read pointer) through the bus interface's R beat, the D-cache's fill
and the walk response: +612.8 ps under the one-read-period bound. The
clock gating checks are the five gates of the power controller (``wk_sta_paths.rpt``): the
prefetcher's gate enable reaches its latch at 2,038 ps and borrows through it (slack 0 at the
latch, listed in the ``clk_core`` report as met), then meets the gate's check with +423.1 ps.

Every one of the 512 failing ``clk_core`` endpoints is a bit of the prefetcher's suppression
table (``u_btbpf/u_supp.ctr_q``: 256 counters of 2 bits), each reached from the prediction
unit; the worst path (69 cells) starts at its update register (``u_bpu/u_l1.u_upd.upd_pc_o``):

* in ``wk_bpu`` (1,236 ps): the U stage's L1-BTB lookup of the update (the tag compare of the
  set's ways, the hit way) to the write decision, which for an alternate-bit update depends on
  the hit entry; it leaves the unit as the valid bit of ``bpu_pf_l1_wr_o``, the L1-BTB write
  copy;
* in ``wk_btbpf`` (1,578 ps): the prefetch buffer's match of the written block (the drop mark
  of a reserved entry, the invalidation of an arrived one), the buffer's departures of the
  cycle, the table's choice of its one training write (a used departure first, the lowest
  entry of each kind) and the decode of its index to the 256 counters.

The 100 worst paths of ``clk_core`` that the step writes are all of that group, so this run
gives no slack for any other data path of the core clock.

The table (``wk_btbpf_supp``) now chooses its training write with two fixed-priority grants
over the buffer entries (``wk_arb_fixed``, a parallel prefix) and takes the written index as an
AND-OR of the granted entry's index, where it had a priority chain over the entries of each
kind; the choice is the same (``btbpf.rst``, Bias-aware suppression). ``make synth-unit
UNIT=wk_btbpf SYNTH_CFG=edge SYNTH_CORES=1``: 48,391 cells (48,069 before); the L1-BTB write
(1,000 ps default) into the counters -200.4 ps (-384.4 before, 54 cells), register to register
+772.0 (+572.1); 4 min 1 s, 0.59 GB. The core has not been timed with the change: its gain in
the unit (184 ps) is less than the 350.6 ps that the core's path lacks, so that path is not
closed.

The table now registers the buffer's departures and their indices in the departures' cycle
and makes its training choice, the index decode and the counter update in the next cycle from
that register (``btbpf.rst``, Bias-aware suppression). ``make synth-unit UNIT=wk_btbpf
SYNTH_CFG=edge SYNTH_CORES=2``: 48,125 cells; no failing path into the table: the L1-BTB write
(1,000 ps default) into the pending-write register +196.3 ps (43 cells), the counters' worst
path +1,643.7 ps (from that register); the unit's worst -254.7 ps, the L1-BTB write to the
power controller's busy output (input to output, not through the table), then the probe PC to
the probe answer -65.4 ps. The core has not been timed with the change.

Whole-core timing, tree without the ROB's trace state and with the D-cache tags in SRAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_CFG=edge SYNTH_CORES=3 SYNTH_STA_BUFFER=0`` on a copy of the tree made of
the ROB merge d1461ea, the D-cache commit 47dd18d (tags in register-file macros, the tag copy
of the stream prefetcher) and the flow commit e867daf merged, with this page's timing scripts
(commit dd71aef) for the timing step. It does not contain the prediction unit's L3-BTB, the
load-pipe and miss-path changes, the completion-port and FTQ-port removals or the power
controller's reset flop, which landed after it. Run on the shared machine (load average 20
to 55 during synthesis), measured with ``/usr/bin/time -v``:

============================== ============ ===================================================
step                           wall time    peak memory
============================== ============ ===================================================
synthesis (slang, Yosys, ABC)  95 min 38 s  3.9 GB (Yosys); ABC 2,852 s of it
netlist to OpenDB, SDC read    1 min 43 s   at most 4.8 GB (the whole second run's peak)
timing step, no buffering      5 min 4 s    4.5 GB
============================== ============ ===================================================

The timing step ran without the pre-placement buffering (``SYNTH_STA_BUFFER=0``): the buffered
run on the earlier 1.5-million-cell netlist did not finish in 29 minutes. Without buffering a
net keeps its driver's delay with its whole load; the 38 nets above 32 loads are named in
``wk_sta_fanout.rpt``: 9 clock nets (the gated clocks, up to 41,344 loads, ideal clocks in this
step), 19 constant nets, 3 reset nets (the synchronized core reset, 17,675 loads) and 7 data
nets (the I-cache data macros' address bits, 36 loads each). Drive limits are exceeded on
18,411 pins (slew), 23 (capacitance) and 10 (fanout) before buffering.

Netlist: 1,119,083 cells (1,515,865 on the earlier tree) and 124 RAM macros. Cells per unit
(``wk_sta_units.rpt``; every first-level unit is its own module now):

=================== =========== ====== ========================================================
unit (first level)  cells       macros notes
=================== =========== ====== ========================================================
``isu``             265,234     0      integer and FP register files (flop arrays, below)
``bpu``             171,057     44
``mmu``             101,203     8
``dcache``          86,898      32     163,189 before the tags moved into macros
``ifu``             86,551      40
``lsu``             72,921      0
``rob``             60,234      0      321,269 with the retire-trace state
``rename``          58,598      0
``exu``             54,034      0
``ftq``             50,478      0
``fpu``             48,319      0
``btbpf``           34,620      0
``axi_cdc``         16,036      0
``biu``             5,454       0
``decode``          3,795       0
``dispatch``        3,434       0
``pmu``             144         0
wk_core             69          0      the two reset synchronizers and glue
=================== =========== ====== ========================================================

Slow-corner timing before placement (``wk_synth_report.py``):

========================= ============ ============ ==================== =====================
clock                     WNS          TNS          failing endpoints    worst slack
========================= ============ ============ ==================== =====================
``clk_core`` (2.5 ns)     -100,662 ps  -498,127 ps  5                    of the data paths
                                                                         after those five:
                                                                         +126.6 ps
``clk_axi`` (5 ns)        0            0            0                    +2,617.9 ps
crossings (max delay)     0            0            0 of 493 endpoints   +1,470.0 ps
========================= ============ ============ ==================== =====================

All 489 paths between the two clocks are under an exception. The five failing ``clk_core``
endpoints are the enable latches of five clock gates, reached from the core reset
synchronizer's output through the unbuffered reset net (17,675 loads: 84.6 ns on one gate) and
the power controller's ``!rst_ni`` term of each gate enable; the same five latches then give
the "gated clock" group's -100.5 ps, the time they borrowed. That is an RTL defect as much as
a buffering one: the reset distribution sat on the setup path of a latch. The power controller
now holds the gates open in reset through a flop that the reset sets asynchronously (commit
8276c13, doc/pmu.rst), so the reset net ends at asynchronous pins only; on the tree of commit
e6be9e3 (above) the five latches and their gates meet.

The 20 worst paths after those are data paths of 48 to 55 cells from the commit unit's head
state (``u_rob/u_commit.state_q``) through the LSU and the issue unit to the FPU's short-op
stage (``u_fpu/u_misc.s2_q``), +126.6 ps to +204.5 ps: the flush and kill broadcast from the
ROB head across three units. Before placement and without wire parasitics or buffering these
margins are optimistic; the layout of the units is where they are measured next.

Earlier runs
~~~~~~~~~~~~

What was run on edge-application before, on the tree with the ROB's trace state and flop
tags, and what was not:

* ``make synth`` with the flat flow (ABC speed script, then area script): stopped both times by
  the operating system's out-of-memory killer during ABC mapping of the flattened core (after
  60 minutes; after 16 minutes at 7 GB). No netlist.
* ``make synth`` with the settings above but ABC's speed script: ABC took 12 minutes for the
  third kept module (a twentieth of the core's mapping input) and was stopped by hand after 35
  minutes in all, because at that rate the core would have needed about four hours.
* ``make synth`` with the settings as committed (hierarchical, area script), 2 threads, on the
  shared machine, measured with ``/usr/bin/time -v``: the synthesis steps completed.

  ============================== ============ ==================================================
  step                           wall time    peak memory (largest process)
  ============================== ============ ==================================================
  slang front end                1 min 31 s   0.5 GB
  Yosys coarse synthesis, ABC    73 min 57 s  5.2 GB (ABC mapping ``wk_rob_entries``; Yosys
  (75 kept modules)                           itself 2.6 GB beside it, 7.8 GB together)
  netlist to OpenDB, SDC read    1 min 47 s   4.0 GB
  ``syn/wk_sta.tcl``             not finished over 7.2 GB (below)
  ============================== ============ ==================================================

  Yosys's ABC pass took 1,943 s of the 74 minutes; the mapping of ``wk_rob_entries`` alone
  about 15 minutes. The three synthesis steps took 77 minutes; the whole ``make synth`` run,
  with the timing step until it was stopped, 91 min 40 s. The SDC's exceptions matched their
  cells in the hierarchical netlist (the flow's SDC read reports no missing cell;
  ``wk_cells`` stops on one).

Netlist of edge-application (``wk_sta_units.rpt``): 1,515,865 cells, 108 RAM macros, area
228,618 square micrometres before placement (Yosys ``stat``), of which 22.9 % in flops.

=================== =========== ====== ========================================================
unit (first level)  cells       macros notes
=================== =========== ====== ========================================================
``isu``             330,982     0      integer register file alone 177,321 (flop array, all
                                       read ports); FP register file 50,571
``rob``             321,269     0      ``wk_rob_entries`` alone 303,894
``dcache``          163,189     16     tag array and its compare 113,377
``bpu``             159,774     44     L1-BTB 63,808
``mmu``             91,174      8
``ifu``             89,585      40
``lsu``             78,765      0
``rename``          63,347      0
``exu``             56,444      0      multiplier 36,334
``ftq``             49,619      0
``fpu``             41,354      0      see below: the FPU's own glue counts under wk_core
``btbpf``           22,553      0      likewise
``decode``          3,775       0
wk_core             40,516      0      logic of the units that synthesis flattened into
                                       ``wk_core`` (below)
``axi_cdc``         2,904       0      flops only (likewise)
``biu``             589         0      flops only (likewise)
``pmu``             19          0      flops only (likewise)
=================== =========== ====== ========================================================

The units whose top module was estimated below 10,000 NAND2 equivalents (``wk_biu``,
``wk_axi_cdc``, ``wk_pmu``, ``wk_dispatch``, the glue of ``wk_fpu``, ``wk_btbpf`` and
``wk_rob``, the reset synchronizers) were flattened into ``wk_core``: their flops keep their
hierarchical names, but ABC names the gates it maps there without hierarchy, so those gates
count under ``wk_core`` (40,516) and not under their unit. The keep list (Flow settings) now
keeps every first-level unit apart; edge-application has not been synthesized with it yet.

Timing (``syn/wk_sta.tcl``) of this netlist has not completed. The first run, inside
``make synth`` after the synthesis steps above, was stopped by the out-of-memory killer at
4.7 GB during the pre-placement buffering (``repair_design``) while other builds held the
rest of the machine; the cell counts above are its reports, written before that point. A
second run of the step alone (the flow's ``run`` target on the same netlist) was still in
``repair_design`` after 21 minutes at 7.2 GB when this was written. So there is still no
worst or total negative slack per clock, no list of failing paths and no check of the
crossings on the core; the crossing exceptions were last timed on ``wk_axi_cdc`` synthesized
alone (area script, 1 ns port budgets on the core side, 2 ns on the AXI side): 16,123 cells,
no failing endpoint in either clock or in the crossings (worst crossing slack +1,269 ps), all
490 paths between the clocks under an exception. The one RTL change for timing (the FTQ's
pointers, below) came from the per-unit figures.

A timing run of the core needs more than 7.2 GB for OpenROAD alone and, at 1.5 million
cells, more than 21 minutes of ``repair_design``. The netlist's size is itself a finding: the
integer register file (177,321 cells) and the ROB entries (303,894 cells) are
flop arrays with many ports, and together are 31 % of the core.

Flop arrays of more than 4,096 bits
-----------------------------------

``syn/wk_sta.tcl`` lists every register array of the netlist above 4,096 bits, the flow's
limit for what belongs in a RAM macro (``wk_sta_arrays.rpt``: a flop's name without its indices
names its array). The RAM wrappers (``wk_ram_1p``, ``wk_ram_1r1w``) keep an array of up to
4,096 bits as flops and tile a larger one from the macros; so do the arrays that the RTL builds
from flops on purpose. In the sensor-gateway netlist of commit 77950b1 (``make synth
SYNTH_CFG=sensor``) one array is above the limit:

* ``u_rob/u_entries`` ``trc_q``, 5,472 bits (24 entries of the retire-trace fields: instruction,
  access size, written value): read only by the retire trace, which is testbench state in the
  product; its removal is in flight in the ROB and it has no reason to stay.

At the limit itself, and so flops by the wrappers' size rule, were the D-cache's eight data
banks of 4,096 bits (211,853 cells together in that netlist) and, below it, the I-cache's 16
data banks of 2,048 bits and its four tag arrays of 1,440 bits (the I-cache 177,950 cells): in
sensor-gateway the L1 arrays alone were a third of the netlist. They are now RAM macros in
both configurations through the wrappers' ``MACRO`` parameter (``common.rst``, RAM wrappers),
which builds an array from macros below the flop limit when its tiling uses at least half of
the macro bits, with the same tiling rule (cheapest footprint with halo) as above the limit.
The bank organizations are unchanged (``dcache.rst`` and ``ifu.rst``: the D-cache's word-
interleaved banks, a line of one way in one cycle, a load's word of every way at once; the
I-cache's bank per word and way), so are the latencies (a bank read in M2 is data in M3;
load-to-use stays three cycles) and edge-application's tilings (its banks are above the limit):

=========================== ========== =================================== =====================
array (sensor-gateway)      shape      tiling                              bits used
=========================== ========== =================================== =====================
D-cache data bank (8)       64 x 64    3 x ``fakeram_64x22``               97 %
I-cache data bank (16)      32 x 64    2 x ``fakeram_32x46``               70 %
I-cache tag array (2 x 2)   32 x 45    1 x ``fakeram_32x46``               98 %
=========================== ========== =================================== =====================

A 64 x 64 D-cache bank could also be one ``fakeregfile_64x64`` (a register file used with one
address for both ports, 12 % less area); ``wk_ram_1p`` tiles from the single-port macros only.

``make synth-unit SYNTH_CFG=sensor`` before (the tree of commit 915cf13) and after the change,
on the shared machine (load average 20 to 45; 2 threads); cells are Yosys's count of the unit
with its kept modules, area its ``stat`` (cells and macros, square micrometres):

============== ========= ====== ======= ========= ====== ======= ==============================
unit           before                   after                    notes
-------------- ------------------------ ------------------------ ------------------------------
\              cells     macros area    cells     macros area
============== ========= ====== ======= ========= ====== ======= ==============================
``wk_dcache``  259,836   4      34,300  51,385    28     7,910   data array 211,794 cells
                                                                 before, 3,266 after (the
                                                                 banks' arbitration and the
                                                                 wrappers' hold registers);
                                                                 the 4 tag macros were there
                                                                 before
``wk_ifu``     222,037   0      33,100  62,274    36     9,440   I-cache 177,634 cells before,
                                                                 17,088 after (tag compare,
                                                                 way and window selection,
                                                                 valid bits, the MSHR);
                                                                 instruction buffer 26,570
                                                                 after
============== ========= ====== ======= ========= ====== ======= ==============================

Timing of the D-cache after the change (``wk_unit_sta.rpt``, slow corner, pre-placement
buffering, the unit budgets of ``syn/wk_unit_budget.tcl``): no failing path. Worst endpoint
+162.8 ps, combinational between two ports at the 1,000 ps default (the prefetch enable to the
CSR event outputs); register to register +828.4 ps (49 cells, the stream prefetcher's candidate
to its PMP check's register); the M2 operation register to a data macro's address pin +1,071
ps (39 cells: the bank arbitration and address multiplexers); a tag macro's output to the walk
response output +462.7 ps (26 cells); the fill beat's index into a data macro's address +653.6
ps (22 cells). With the default 1,000 ps on both, the path from the bus interface's read beat
through the fill selection and the bank arbitration to the M2 preemption output failed by 64.7
ps (565 ps in the unit); the D-cache's budgets (Timing measured per unit) give those ports their
neighbours' figures: the beat as the laid-out ``wk_biu`` drives it (its index at 876 ps, 1,050
ps with the wire, stricter than the default) and the preemption flag into the LSU's M3
register with no gate in front (200 ps). Synthesis 8 min 40 s in all (with the timing step),
0.56 GB. The timing step of the D-cache's run before the change was stopped after its
synthesis (the flow's makefiles spent over 25 minutes running the core-size script over the
260,000-cell netlist, fixed since: Flow settings), so its "before" figures are synthesis only.

Timing of the fetch unit before the change: no failing path; worst endpoint +262.7 ps (the
aligner's pending-half register to the ITLB request output, 32 cells), register to register
+324.2 ps (57 cells, the aligner's F3 register into the instruction buffer's entries); 23 min
in all, 2.1 GB. After it: no failing path; worst endpoint +248.9 ps, the same aligner-to-buffer
path (60 cells; the 75 ps between the runs are ABC's mapping of logic the change did not touch);
no path from the I-cache's macros among the worst; 15 min 34 s, 0.69 GB. At 62,274 cells the
fetch unit is still above the 60,000 that the layout can take on this machine; what remains
large is its instruction buffer (26,570 cells), which is read and written at several entries a
cycle and so is no RAM.

What else in the six largest units of sensor-gateway is built from flops, and why:

* D-cache: the tags were already in register-file macros (4 x ``fakeregfile_32x46``, two
  copies of two ways); the valid, dirty, prefetched and pseudo-LRU bits (32 sets x 2 ways)
  stay flops because M3 reads them combinationally with the current state; the write-back
  buffer's two lines (1,024 bits) are flops, a quarter of the wrappers' limit.
* Fetch unit: the instruction buffer (12 entries, 26,367 cells in the core's netlist) is read
  at several entries per cycle and written by the aligner's slots: flops; the I-cache valid
  bits are flops for the same reason as the D-cache's.
* Issue unit: the register files (integer: 63 stored registers of 64 bits, 4,032 bits, 9 read
  and 5 write ports, 117,232 cells in the core's netlist; FP: 48 x 64 bits, 3,072 bits, 4 read
  and 2 write ports, 41,260 cells) are flops on purpose (below); the issue queues' entries are
  compared every cycle.
* ROB: the 24 entries (``wk_rob_entries``, 91,568 cells) are written and read at several
  ports in one cycle (dispatch, completions, the commit slots at the head): flops.
* Prediction unit: the L1-BTB is flops on purpose (read and compared in the cycle of its
  lookup); the L2-BTB is already in macros (12 x ``fakeram7_64x28``); the TAGE tables (four of
  128 x 11 bits, their useful bits 128 x 2) and the bimodal table (512 x 2 bits) are
  ``wk_ram_1r1w`` below the limit, too narrow for a macro: the narrowest register file is 46
  bits wide, so a forced tiling would use 24 % of its bits, under the wrappers' half.
* MMU: the L2 TLB's four ways of 16 sets x 96 bits (1,536 bits each, 31,372 cells with its
  compare in the core's netlist): 16 words are half the depth of the shallowest macro (32
  words; three ``fakeram_32x46`` per way would use 35 % of their bits), so they stay flops; the
  ITLB and DTLB (8 entries, fully associative) are compared in one cycle; the eight PMP
  checkers (5,155 cells each) are logic. The MMU stays near 100,000 cells: a macro does not
  take it below the layout's reach.

The integer and FP register files stay flops, in both configurations, because of their ports:
the integer file has 9 read ports (two per integer issue port, the memory port's rs1, one port
shared by store data and an sfence.vma's rs2, the FP port's integer rs1) and 5 write ports (the
five result buses), the FP file 4 read ports (the FP port's rs1 to rs3, store data) and 2 write
ports (the LSU's and the FPU's buses). Every read is combinational in the RR stage (a register
written at the end of the previous cycle reads its new value), and the platform's only
multi-port macro (``fakeregfile_*``) has one registered read port and one write port: neither
the same-cycle read nor five writes per cycle can be built from it. Edge-application's files are
96 and 64 registers of 64 bits (6,144 and 4,096 bits); sensor-gateway's 64 and 48 (4,096 and
3,072 bits).

The edge-application netlist of the earlier run (below) was not listed this way (the listing
is newer than the run); its known flop arrays above the limit are the integer register file
(6,144 bits), the L1-BTB's data array (4,608 bits, read and compared in the same cycle as its
lookup, which no macro allows) and the ROB entries' trace state.

Timing measured per unit
------------------------

While the whole core has no timed netlist, units are synthesized and timed as their own tops:
``make synth-unit UNIT=<module>`` (``FLOW_HOME`` set; ``SYNTH_CFG``, default ``edge``). It runs
the same flow settings as ``make synth`` (``syn/config.mk`` with ``WK_UNIT=<module>``, which
only replaces the top; the slang front end, ``-noabc``, then the flow's ABC mapping) and ``syn/wk_unit_sta.tcl``: OpenSTA at the slow corner after the flow's
pre-placement buffering, ideal clock, no wires, setup on data pins only. Its report
(``wk_unit_sta.rpt`` under ``$(BUILD_DIR)/synth_unit/<module>``) gives the cell count, the
worst and total negative slack and the 20 worst endpoints, then the five worst paths of each
kind (register to register, input to register, register to output, input to output) with their
slack, logic depth (the cells after the startpoint up to the endpoint, buffers included), start
and end, so that a unit's own stage paths show beside the port paths that lead the endpoint
list; ``UNIT_PORTS=1`` adds a table of the worst slack per port into and out of the unit's
registers, from which the neighbours' budgets below were taken. A module that the core
instantiates with other parameters than its defaults is synthesized with ``UNIT_PARAMS=<set>``,
one of the named parameter sets of ``syn/config.mk`` (``iq_int_edge``, ``iq_mem_edge``,
``iq_fp_edge``: the issue queues as ``wk_isu`` instantiates them; ``rf_int_edge``: the
integer register file).

Constraints (the unit part of ``syn/wk_core.sdc``): the unit's clock ports at 2.5 ns (the AXI
crossing's AXI clock at 5 ns, with the core's AXI budgets and crossing exceptions); every other
port a delay of 1,000 ps outside the unit (40 % of the period, as ``syn/wk_core.sdc`` gives the core's
ports), then, unless ``UNIT_UNIFORM=1``, the port budgets of ``syn/wk_unit_budget.tcl``. A
budget is what the neighbour uses, measured by timing the neighbour alone with the uniform
delays: an input gets the neighbour's clock-to-port arrival, an output the neighbour's
port-to-register need (for a port that the neighbour passes on combinationally, that plus the
next port's budget), each plus 150 ps for the wire between the units, rounded up to 50 ps. A
port driven by a register with no gate after it gets 250 ps, one that enters a register
through at most a 2:1 mux 200 ps. Ports without a measured neighbour keep the 1,000 ps default.

A budget on a field of a packed-struct port (``wk_field_budget in 1300 bpu_ftq_ovr_i squash``,
dotted for a nested field, ``p3.meta``) names the field, never its bit numbers: the bits are
computed for the configuration being built. ``syn/wk_port_fields.py`` elaborates the flow's
sources (``VERILOG_FILES``) with slang, the unit as top, walks each struct port's type field
by field, and takes ``$bits`` of the struct and of every field from a probe module elaborated
with them; the offsets follow the language's packed-struct layout (the first field at the most
significant end), and a struct whose fields do not add up to its ``$bits`` fails. The budget
stops the constraints (an error, so the flow step fails) when the port's type has no such
field, when the port's bit count in the netlist is not its type's width, or when the field's
bits are not all ports; a budget pattern that matches no port stops them likewise. In both
configurations ``wk_bpu_ovr_t`` is 195 bits (valid 194, squash 193, FTQ index 189-192, branch
114-188, P3 valid 113, P3 override 112, P3 index 108-111, P3 branch 33-107, metadata 0-32);
``wk_exec_req_t``, the FPU's request, is 300 bits in edge-application and 291 in
sensor-gateway, its valid bit 299 or 290.

The uniform 1,000 ps on both ends of a path that crosses a unit combinationally leaves that
unit 0.5 ns; the paths known from an earlier exploratory run were all of that kind. Figures
measured on edge-application (``make synth-unit``; slack in ps; "uniform" with
``UNIT_UNIFORM=1``):

============== ========= ====================================================== ======= =======
unit           cells     worst path                                             uniform budgets
============== ========= ====================================================== ======= =======
``wk_ifu``     73,386    ``ftq_ifu_squash_idx_i`` to ``ifu_dec_valid_o``        -34     +355
                         (squash age compare per buffer position, 534 ps in
                         the unit); ``ftq_ifu_req_i`` to the line-end address
                         (58-bit increment, 1,527 ps in the unit): -28; with
                         budgets the worst is the latter (no ``repair_design``)
``wk_ftq``     52,210    ``exu_br_update_i.ftq_idx`` to ``ftq_bpu_redirect_o``  -207    +131
                         (16:1 checkpoint and start-PC mux with its index
                         fan-out, about 700 ps in the unit; -240 before the
                         pointer change below, 52,289 cells); with budgets
                         the worst is ``ftq_rob_rd_pc_o`` at the default
``wk_rob``     55,656    ``exu_csr_req_i.addr`` to ``csr_exu_rsp_o`` (address   -193    +315
                         decode and read mux of the CSR file, 693 ps); with
                         budgets the worst is a 64-bit counter increment
``wk_bpu``     154,436   P1 to ``bpu_ftq_enq_o`` (1,489 ps from ``pc_p1``)      +11     --
``wk_decode``  3,385     ``ifu_dec_insn_i`` into D1 (616 ps),                   0       --
                         ``ifu_dec_valid_i`` to the D1 load enable (242 ps)
============== ========= ====================================================== ======= =======

With the budgets of their neighbours none of the three paths fails: the squash comes from the
FTQ's register (99 ps), the redirect's inputs from the registers of the branch unit, the ROB and
the fetch unit, and the CSR request's address from the issue unit's EX1 register, whose result
register takes the response through one mux. Across the two units the paths are: squash index to
decode's D1 registers about 1.2 ns, branch resolution through the FTQ to the prediction unit's
return stack about 1.9 ns, CSR address to ALU0's result register about 1.2 ns (with 150 ps of
wire on each crossing).

The per-unit timing found one path that does fail between two units: the prediction unit's P4
squash decision (``bpu_ftq_ovr_o.squash``, 1,103 ps in ``wk_bpu``) into the FTQ's pointers
(1,254 ps in ``wk_ftq``): 2,357 ps before wire, -7 ps with 150 ps of it (figures without
``repair_design``). The FTQ now computes the pointers of both squash sources beside its other
cases and lets the late decisions only select (``ftq.rst``, Timing): the FTQ's need fell to
552 ps, the path to 1,655 ps (+695 ps with the wire). The P3 override (``p3.valid`` at
1,115 ps) went from 2,154 ps to 1,608 ps.

Timed again with every field of ``bpu_ftq_ovr_i`` at its budget (the squash at 1,300 ps),
``make synth-unit UNIT=wk_ftq`` on the tree of commit 28e5a35, with the pre-placement
buffering, slow corner:

============================ ================== ==================================================
run                          result             worst paths (slack ps, cells)
============================ ================== ==================================================
edge-application: 47,347     no failing path    squash (bit 193, 1,300 ps) into the entry registers
cells (52,023 buffered),                        ``br_q``: +559.3 (615 ps in the FTQ); the fields of
4 min 31 s, 0.62 GB                             ``bpu_ftq_ovr_i``: FTQ index +528.0 (into the
                                                prefetch pointer ``pf_q``, 29 cells, the worst
                                                input-to-register path), P3 valid +644.1, branch
                                                +824.2, P3 override +878.8, valid +910.4, P3 branch
                                                +1,385.4, P3 index +1,386.4, metadata +1,609.3;
                                                worst endpoint +61.4, the ROB's read index to
                                                ``ftq_rob_rd_pc_o`` between two 1,000 ps defaults
                                                (13 cells); register to register +937.2 (40 cells)
sensor-gateway: 47,205       no failing path    squash into ``br_q`` +593.7 (18 cells), the worst
cells (51,973 buffered),                        input-to-register path; worst endpoint +63.8 (the
4 min 0 s, 0.63 GB                              same ROB read path); register to register +947.6
============================ ================== ==================================================

So the P4 squash path across the two units, with the prediction unit's 1,103 ps and 150 ps of
wire, is 1,868 ps; against its rounded budget it has +559 ps.

In ``wk_bpu`` no internal path is among the 20 worst endpoints (all are outputs at the
uniform budget); without ``repair_design`` its worst register-to-register path is the L2-BTB
RAM address (+602 ps), so the P1 loop (L1-BTB compare and way select beside the
prefetch-buffer probe, estimated 1.95 ns) and the TAGE P3 compare and select each have at least
+602 ps.

Issue unit, execution units and FPU
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``wk_isu`` is not synthesized as one unit: in ``make synth`` it is 330,982 cells, of which the
integer register file is 177,321 (96 registers of 64 bits with nine combinational read ports,
each a 95-to-1 multiplexer per bit, and five write ports, each register's write select an
AND-OR over them) and the FP register file 50,571; a standalone run of the whole unit did not
finish within a session on the shared machine (a 33,929-cell queue alone took 21 minutes
there, the integer register file 26 minutes and 2.0 GB). Its parts are timed instead, each with
the budgets of ``syn/wk_unit_budget.tcl``: every issue queue with its wk_isu parameters,
``wk_isu_pipe`` (the RR and EX1 stages of one port, two operands) and the integer register
file. Figures (edge-application, slow corner,
slack in ps, logic depth in cells; wall time on the loaded shared machine):

==================== ========= =====================================================================
unit                 cells     result
==================== ========= =====================================================================
``wk_exu``           55,248    ``make synth-unit UNIT=wk_exu``: no failing path (uniform 1,000 ps
                               ports). Worst: operand input to ALU0's CSR request output +314 (5
                               cells, a pass-through); operand input to the result-bus registers
                               +611 (25 cells: bypassed operand, ALU adder and result select take
                               889 ps); register to register +1,448 (divider remainder, 23 cells);
                               register to output +1,026 (divider slot request). 10.5 minutes, 0.9
                               GB.
integer issue queue  33,929    ``make synth-unit UNIT=wk_issue_queue UNIT_PARAMS=iq_int_edge``: no
                               failing path. Wakeup and select: from a wakeup bus to the issue
                               payload +922 (25 cells: tag compare, ready, request, age-matrix
                               grant, payload AND-OR; 928 ps in the queue), from the operand ready
                               and tag registers +1,239 (26 cells); the load cancel to the issue
                               valid +897 (10 cells). Worst endpoint: dispatch valid (default 1,000
                               ps) to the free-entry count +372 (30 cells). 21 minutes, 0.5 GB.
FP issue queue       19,077    ``make synth-unit UNIT=wk_issue_queue UNIT_PARAMS=iq_fp_edge`` (12
                               entries, one port, three operands): no failing path. Wakeup bus to
                               the issue payload +994 (24 cells), operand registers to the payload
                               +1,333 (24 cells); worst endpoint: dispatch valid (default 1,000 ps)
                               to the free-entry count +587 (25 cells). About 9 minutes, 0.4 GB.
``wk_isu_pipe``      4,553     ``make synth-unit UNIT=wk_isu_pipe``: no failing path. EX1 bypass:
                               from a result bus (400 ps budget) to the request +612 (13 cells, 438
                               ps in the pipe); RR bypass from the RR tag register to the EX1
                               operand register +1,961 (12 cells); the issue inputs into the RR
                               registers +744 (6 cells). 3.4 minutes, 0.3 GB.
integer reg. file    177,322   ``make synth-unit UNIT=wk_isu_regfile UNIT_PARAMS=rf_int_edge``: no
                               failing path (uniform 1,000 ps ports). Read: address to data 441 ps
                               (15 cells: the 95-to-1 multiplexer with its address fan-out), +59
                               between the two uniform budgets; write: address to a register +999
                               (14 cells). 26 minutes, 2.0 GB.
``wk_fpu``, before   46,139    ``make synth-unit UNIT=wk_fpu`` before the change below, no FPU
                               budgets: worst -358.2, total -60,906. F5 to F6 -358 (102 cells: the
                               162-bit leading-zero count was a priority chain, about 80 AOI/OAI
                               pairs, 1.7 ns); the operand input to F2 (F1: the 53-bit leading-zero
                               counts, likewise chains) -132 (50 cells); a branch resolution to the
                               wakeup output -118 (19 cells, uniform ports). 18 minutes, 0.7 GB.
``wk_fpu``, after    49,699    ``make synth-unit UNIT=wk_fpu`` after it, with the FPU budgets: no
                               failing path. F5 to F6 +753 (44 cells); operand input (default 1,000
                               ps) to F2 +294 (32 cells); branch resolution to the wakeup output
                               +222 (17 cells). With the FP request at the uniform 1,000 ps, the
                               request's destination fields to the wakeup of a short op at F1 fail
                               by 266 ps (12 cells); those fields come from the EX1 register of
                               ``wk_isu_pipe``, which their 250 ps budget states. 10.5 minutes, 0.7
                               GB.
==================== ========= =====================================================================

In sensor-gateway the FP request is 291 bits, its valid bit 290, and the FPU's budgets now
follow it (by field, Constraints above). ``make synth-unit UNIT=wk_fpu SYNTH_CFG=sensor`` on
the tree of commit 28e5a35: 48,911 cells (51,624 buffered), no failing path; worst endpoint
+275.6 ps, the request's valid (500 ps) to the wakeup output (10 cells); the operand input (the
1,000 ps default) into F2 +285.1 ps (36 cells); F5 to F6 +830.3 ps (45 cells). 6 min 0 s,
0.69 GB.

The FMA pipeline's leading-zero counts (F1's two 53-bit counts, F5's 162-bit count, also used
by the divider's normalization) are binary trees of count multiplexers (``wk_fpu_pkg``,
``fpu.rst``): the F5 count went from a 162-level priority chain to eight levels. The
latencies are unchanged (FMA 6, as documented).

The RR stage (the RR tag register of ``wk_isu_pipe``, the register-file read, the RR bypass,
the EX1 operand register) is timed in two pieces: the read takes 441 ps in the file, and the
pipe's own path from the tag register through the bypass select to the operand register has
+1,961 ps; the pipe's register-file data input kept the default budget, so the whole stage is
not a measured path.

The ALU's single-cycle loop, result register to result bus, EX1 bypass, adder and result select
back into the register, is 204 + 150 + 438 + 150 + 889 ps with the measured figures (1,831 ps,
about +640 ps of slack before the setup time).

Single-cycle wakeup and select meets 2.5 ns on the integer queue (20 entries, three ports): the
loop from the wakeup buses' registers through the queue into the RR registers of
``wk_isu_pipe`` is 400 + 928 + 250 ps with the budgets, 922 ps of slack. The 400 ps of the
wakeup buses is an allowance (a register, at most three gates and the wire), not a measured
figure: the logic that drives them sits in ``wk_isu`` itself, which is not timed alone.

Not measured per unit: the memory issue queue (its parameter set ``iq_mem_edge`` is defined but
was not run), the FP register file, ``wk_isu``'s own glue (the
wakeup-bus and port-block logic), sensor-gateway (but the FPU, the D-cache and the fetch unit); wire delays before placement
(the 150 ps per crossing is an allowance, not a figure).

Units of the tree of commit e6be9e3
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units whose RTL changed after the tree of the earlier whole-core timing (Results:
edge-application) and had no unit timing since, each timed alone on the
tree of commit e6be9e3 with ``make synth-unit UNIT=<unit> SYNTH_CFG=edge SYNTH_CORES=1``: the
load/store unit (the load pipe's replays, the next-page touch, the trigger match), the D-cache
(the prefetcher's check stage, the MSHR reservation, the bus requests' valid flops), the MMU
(the debug window, the walkers' stale flag), the ROB (debug mode, the trigger unit, the bus-error
CSR), the prefetcher (bias-aware suppression, the drop mark), decode (the execute triggers), the
fetch unit, the execution units and the FPU (the completions without result fields). Slow
corner, the pre-placement buffering, the budgets of ``syn/wk_unit_budget.tcl`` (the ports that
it does not name keep the 1,000 ps default); slack in ps, logic depth in cells; wall time and
peak memory of the whole run on the shared machine (one thread, beside the whole-core
synthesis). The prediction unit (more than 150,000 cells alone) was not run.

============== ======== ======= ===============================================================
unit           cells    worst   worst paths
============== ======== ======= ===============================================================
``wk_lsu``     86,187   -164.9  Failing only from input to output between two 1,000 ps defaults
                                (total -4,701.3): the trigger settings ``csr_lsu_trig_cfg_i``
                                through the address match to ``lsu_dc_kill_m2_o`` -164.9 (22
                                cells) and to ``lsu_mmu_dtlb_req_o`` -86.6; the memory issue
                                port ``isu_lsu_req_i`` to ``lsu_dc_req_o`` -69.9 (16 cells).
                                Input to register +387.6 (the issue port into M2, 32 cells),
                                register to output +588.9 (M2 to the cache kill, 25 cells),
                                register to register +1,246.9 (34 cells). 5 min 11 s, 0.81 GB.
``wk_dcache``  98,611   +109.6  No failing path. Worst: the prefetch enable to an event output
                                (11 cells, both ends at the default); register to register
                                +616.6 (the M2 operation to a data macro's write data, 51 cells);
                                the read beat into a data macro +568.9 (25 cells); the M3 set to
                                the walk response +248.2 (35 cells). 4 min 44 s, 0.81 GB.
``wk_mmu``     134,091  -807.6  Failing from input to output (total -6,663.6): the CSR state
                                ``csr_state_i`` (1,000 ps default) through the DTLB lookup and
                                the PMP check of its physical address to the access fault of
                                ``mmu_lsu_dtlb_rsp_o`` -807.6 (45 cells, 1,308 ps in the MMU),
                                to the event outputs -341.4, the DTLB request to its response
                                -184.3 (23 cells). The DTLB entry registers to the access fault
                                +165.8 (43 cells, 1,334 ps); input to register +14.7 (the CSR
                                state into the ITLB's fetch-PMP register, 50 cells); register
                                to register +764.8 (the L2 TLB's macro read to its S1 valid, 48
                                cells). 6 min 56 s, 1.05 GB.
``wk_rob``     76,344   +442.0  No failing path. Worst: the LSU's replay pointer into the
                                dispatch free count (29 cells); register to register +818.4 (an
                                entry's slot state to the free count, 48 cells); register to
                                output +889.4. 4 min 29 s, 0.74 GB.
``wk_btbpf``   48,069   -384.4  Failing from input to register (total -175,836.1): the L1-BTB
                                write ``bpu_pf_l1_wr_i`` (1,000 ps default) through the
                                prefetch buffer's compare into the suppression counters
                                (``u_supp``) -384.4 (55 cells, 1,843 ps in the unit), to the
                                power controller's busy output -261.7, the probe PC to the probe
                                answer -51.8. Register to register +572.1 (an arrival to the
                                suppression counters, 52 cells). 2 min 49 s, 0.59 GB. Before
                                the table's training select was changed (Results:
                                edge-application).
``wk_decode``  11,251   +120.8  No failing path. Worst: the FTQ's next index to
                                ``dec_ren_valid_o`` (11 cells, both ends at the default); the
                                instructions into D1 +629.6 (28 cells). 1 min 42 s, 0.36 GB.
``wk_ifu``     93,612   +306.7  No failing path. Worst: the aligner's F3 register into the
                                instruction buffer (56 cells); the ITLB response into F3 +481.5
                                (31 cells). 6 min 38 s, 0.99 GB.
``wk_exu``     54,781   +314.0  No failing path. Worst: the operand input to the CSR request
                                (5 cells, a pass-through); input to register +687.0 (22 cells);
                                the divider +1,426.6. 3 min 8 s, 0.92 GB.
``wk_fpu``     49,505   +221.6  No failing path. Worst: a branch resolution to the wakeup output
                                (17 cells); the operand input into F2 +294.4 (32 cells); F5 to
                                F6 +753.4 (44 cells). 3 min 29 s, 0.69 GB.
============== ======== ======= ===============================================================

Each failing path above starts at a port that keeps the 1,000 ps default, so alone each unit
states only its own share of the path; the whole-core timing (Results: edge-application) gives
the paths across the units.

Layout (``make pnr``)
---------------------

The requirements take the smallest configuration, sensor-gateway, through the stock OpenROAD
flow, whole or, past 40,000 cells, unit by unit from one config and SDC. Sensor-gateway is
1,267,181 cells (``make synth SYNTH_CFG=sensor``, Results: sensor-gateway), so ``make pnr`` lays out each
first-level unit of ``wk_core`` once (each is instantiated once), each as its own top in its own
flow folder ``$(BUILD_DIR)/pnr/<unit>``: the flow's steps from synthesis to the final report
(``finish``) with ``syn/config.mk`` (``WK_UNIT=<unit>``, ``WK_CFG=sensor``) and the unit part
of ``syn/wk_core.sdc``. ``PNR_UNITS`` names a subset (``make pnr PNR_UNITS=wk_pmu``),
``PNR_CORES`` (default 4) the threads; each unit's run is timed by ``/usr/bin/time -v``
(``time.txt`` beside its ``flow.log``). A unit whose flow fails leaves its reports missing, and
the next unit still runs. Then ``syn/wk_pnr_report.py`` reads every unit's reports and prints,
per unit: logic cells (without taps and fill), macros, cell and macro area, utilization of the
core, signal nets and unrouted nets, the detailed router's DRC count, the worst setup and hold
slack at WC and at BC (with the count of violating endpoints), wall time and peak memory. It
fails on any unrouted net, DRC violation or negative slack, on a unit without a constrained
setup path, on a port without a minimum delay below its maximum (Minimum delays, above), and on
a report or a line of one that is missing or cannot be parsed (``make pnr-report`` reads them
again).

Its sources: ``wk_pnr_final.rpt``, written by ``syn/wk_pnr_final.tcl`` at the end of the
flow's final report on the routed design with the flow's parasitics (cells and area from the
database; a signal net with two or more pins and no wire is unrouted; the worst slack of each
check at each corner over every path group, since the flow's own metrics give the worst over
both corners only), the router's metric ``detailedroute__route__drc_errors`` checked against
its DRC report ``5_route_drc.rpt``, and ``time.txt``.

Floorplan: a square core sized from the synthesized area (cells and RAM macros) at 45 %
utilization, or at a lower utilization where the unit's pins need more edge
(``syn/wk_core_util.awk``: 0.15 um of edge per pin, two thirds of the pin placer's slots on M4
and M5, so that the pins' routes can leave the edge); the flow places the macros (halo 2 um)
and the pins; the power grid is the platform's.

Constraints of a unit (``syn/wk_core.sdc``, the same procedure that ``make synth-unit`` uses):
its clock ports ``clk_i``, ``clk_irq_i`` (the ROB's free-running interrupt clock) and
``clk_core_i`` (the AXI crossing's core side) at 2.5 ns, the AXI crossing's ``clk_axi_i`` at
5 ns; an input and an output delay on every other port: 1,000 ps (40 % of the period, as the
core's ports get) unless ``syn/wk_unit_budget.tcl`` gives the port its neighbour's measured
budget (Timing measured per unit, below), 300 ps on every unit's reset (wk_core's reset
synchronizer: its flop and the scan-mode bypass mux); the AXI crossing's AXI side with the
core's AXI budget (2 ns) and its crossings with the core's exceptions, their reset input being
the unit's reset port. Every port has the minimum delays of Minimum delays (above), referred to
the clock at a register of the unit. The gated clocks that the power controller drives
(``clk_*_o``) are clocks, not data, and get no output delay. ``test_en_i`` is held at 0.

The budgets were measured on edge-application, whose units are the same logic with more entries
or ports; they serve sensor-gateway as they are. A port without a measured neighbour keeps the
1,000 ps default: for a path that crosses a unit combinationally that leaves the unit 500 ps,
for a path into or out of a register 1,500 ps.

Layout results
~~~~~~~~~~~~~~

Sensor-gateway, on the shared machine (load average 10 to 50 on its 8 cores), figures of
``make pnr`` and ``make pnr-report`` (slack in ps; wall time and peak memory of the whole flow
run from synthesis to the final report), every unit with the ports' minimum delays (Minimum
delays, above). ``wk_axi_cdc`` was laid out on the tree of commit 1d36604 (4 threads), whose
crossing, ``wk_cdc_fifo`` and unit constraints are those of this tree: every FIFO in the reset
handshake mode, its core side reset by ``rst_biu_ni``. ``wk_pmu`` (2 threads) and ``wk_biu`` (4
threads) were laid out on the integrated tree of commit 8340416, whose power controller and
bus interface RTL and constraints are those of this tree: the system bus hold of the stopped
state, and the bus interface in the AXI reset domain.

============== ====== ====== ======== ===== ====== === ====== ===== ====== ===== ========= =====
unit           cells  macros area um2 util  nets   DRC WC     WC    BC     BC    wall time peak
                                                       setup  hold  setup  hold            GB
============== ====== ====== ======== ===== ====== === ====== ===== ====== ===== ========= =====
``wk_axi_cdc`` 16,834 0      2,389.3  0.473 17,412 0   +826.7 +20.1 +975.5 +13.6 53 min 58 5.65
``wk_pmu``     186    0      21.1     0.062 229    0   +78.7  +15.6 +166.1 +19.5 14 min 28 1.15
``wk_biu``     7,815  0      845.5    0.105 9,209  0   +29.1  +5.0  +258.3 +5.0  53 min 44 6.47
============== ====== ====== ======== ===== ====== === ====== ===== ====== ===== ========= =====

Every net of each unit is routed, the detailed router ended with no violation, and every port
has its minimum delay (``ports_without_min 0`` in ``wk_pnr_final.rpt``). The earlier layout of
``wk_axi_cdc``, with the crossing's one reset (commit 988f811, the same minimum delays), had
17,081 cells, WC setup +355.9, hold +42.6, BC setup +414.4, hold +21.4 (2 h 2 min, 5.63 GB).
The layouts before the minimum delays (one delay per port serving as its minimum, so no hold
check at a port could fail) had: ``wk_axi_cdc`` 17,091 cells, WC setup +470.6, hold +61.2, BC
setup +484.0, hold +26.8 (2 h 6 min, 5.69 GB); ``wk_pmu`` 173 cells, +207.2, +68.8, +229.6,
+31.0; ``wk_biu`` 6,039 cells, +156.6, +74.4, +342.2, +36.3 (on the tree of commit f01462a).

``wk_axi_cdc``: 47.3 % utilization after the flow's repair, 247 cells fewer than the crossing
with one reset (the reset handshake and the third pointer synchronizer stage added, in the
flow's own synthesis and repair). The worst hold slack (+20.1 ps WC, +13.6 ps BC) was read from the
final report only; its endpoint was not queried.

``wk_pmu``: its worst setup path at WC runs from the Debug Module's halt request
``dm_core_haltreq_i`` (an input at the 1,000 ps default) into a clock gate's enable latch, which
must settle before the clock's next rising edge; the worst hold check is the reset's removal at
the Q-Channel sequencer's QDENY flop.

``wk_biu``: 1,776 more cells than before, the bus reset domain's record of orphaned IDs and the
W-burst completion (Reset domains, doc/biu.rst). Its core is at 10.5 % utilization, sized by its
pins. Its worst setup path (WC) is combinational from port to port, the I-cache's line request
``ic_biu_rd_req_i`` (its window decode) to the device port's ready ``dc_biu_dev_ready_o``,
between two 1,000 ps defaults; its worst hold path (+5.0 ps at both corners) is the window
line request passed through from ``ic_biu_rd_req_i`` to ``biu_dm_win_line_req_o``, a port to
port wire between the two minimum delays.

``wk_dcache``, now 51,385 cells with its data banks in RAM macros (Flop arrays of more than
4,096 bits, above), was started as the next layout, on this branch's tree at commit 74a8989
(``make pnr PNR_UNITS=wk_dcache``), when the crossing's run had ended; one such unit is
expected to take several hours on the shared machine (about 30,000 cells route in an hour) and
much of the machine's memory in detailed routing (60,000 cells on ASAP7 need about 18 GB). What
it reached is not known at the time of writing.

Not laid out: the units that the known-issues list names (``known_issues.rst``, pnr), with
their cell counts in the core's netlist. A unit laid out alone is larger than its part of the
core's netlist where synthesis flattened it into ``wk_core`` there (``wk_biu``: 5,252 cells
alone, 588 flops in the core), and its ports all become pins.

Gate-level checks (``make gl-test``, ``make gl-xcheck``)
--------------------------------------------------------

Both run on the netlist that ``make synth SYNTH_CFG=sensor`` writes (``GL_NETLIST``, default
``$(BUILD_DIR)/synth/results/asap7/wk_core_sensor/base/1_2_yosys.v``; ``GL_CFG=edge`` takes the
edge-application one), with the ASAP7 cell models of the flow's platform
(``platforms/asap7/verilog/stdcell``: the RVT libraries' behavioural models and ``empty.v``)
and the project's simulation models of the RAM macros (``rtl/common/asap7``), and the
testbench ``dv/gl/wk_gl_tb.sv`` with its memory ``dv/gl/wk_gl_axi_mem.sv``. No monitor is bound
into the netlist (its names are the synthesis tool's); the program's own self-check decides.

The testbench drives the core at 2.5 ns and the AXI clock at 5 ns, holds both resets for 16
core cycles and releases them together; the interrupt lines and ``time_i`` are held at 0. Its
memory holds the program image from 0x8000_0000 (``GL_PROG``, default ``isa_alu``, built by the
test flow from ``dv/tests/cases``; one 128-bit word per line, made with the RISC-V
``objcopy``), serves one read and one write burst at a time and answers DECERR outside the
image.

``make gl-test`` (Verilator, ``--x-assign unique --x-initial unique``, random initial values):
the program ends with a store of its exit word to ``tohost``, which stays in the D-cache; every
5,000 core cycles the testbench makes a Q-Channel quiesce request, whose acceptance means that
the core has stopped, cleaned the D-cache and drained AXI; it reads ``tohost`` from its memory
and releases the request. Exit word 1 passes, any other non-zero word fails with the program's
code; no exit word within ``GL_MAX_CYCLES`` (400,000 core cycles), a denied or unanswered
request, or a raised bus-error interrupt fails.

``make gl-xcheck`` (Icarus Verilog, four-valued, so that every flop and every RAM output starts
at X: the cell models and RAM models have no initial values): from 4 core cycles after the
reset release (the reset synchronizer's two flops, then the units' first edges) for
``GL_XCHECK_CYCLES`` core cycles (2,000) while the program runs, every control output of the
core must be 0 or 1 at every core and AXI clock edge: ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``, ``qaccept_no``, ``qdeny_o``,
``qactive_o``, ``bus_error_irq_o``; and while AWVALID or ARVALID is high, that channel's ID,
address, length, size, burst, cache and protection fields, and while WVALID is high, WSTRB and
WLAST. The first X fails the check with the outputs' names.
