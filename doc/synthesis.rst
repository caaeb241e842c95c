Synthesis and timing
====================

How edge-application is synthesized and timed before placement, the timing exceptions and
their reasons, and the figures of the last run. Layout (``make pnr``, on sensor-gateway) is
not built yet.

Running it
----------

``make synth`` (outside CI; ``FLOW_HOME`` names the OpenROAD flow's folder) runs three steps
and stops at the first that fails:

1. The stock OpenROAD flow's ``synth`` step on the configuration ``SYNTH_CFG`` (default
   ``edge``) with ``syn/config.mk`` and ``syn/wk_core.sdc``, on ASAP7: the slang front end,
   Yosys's coarse synthesis without its own ABC run (``SYNTH_ARGS = -noabc``), then the flow's
   flop mapping and its ABC mapping to the standard cells. RAM arrays over 4,096 bits are RAM
   macros (``fakeram*``, ``fakeregfile*``) placed by the RAM wrappers ``wk_ram_1p`` and
   ``wk_ram_1r1w`` (``common.rst``); the flow takes their liberty and LEF views and treats them
   as black boxes. ``SYNTH_CORES`` (default 2) threads.
2. ``syn/wk_sta.tcl`` through the flow's ``run`` target: OpenSTA at the slow corner (WC), ideal
   clocks, no wire load, after the flow's pre-placement buffering of high-fanout nets
   (``repair_design -pre_placement``). Setup is checked on data pins only: the reset nets are
   not buffered before placement, so recovery and removal checks are left to layout. It writes
   ``wk_sta_*.rpt`` into the flow's reports folder.
3. ``syn/wk_synth_report.py`` reads those reports and prints the cell count (before and after
   buffering), the macro count, the worst and total negative setup slack per clock, the
   number of clock-domain crossings that no exception covers, and the 20 worst paths with the
   unit of their start and end point (the top-level instance of the flattened name; ``port``
   for a port). A missing report or a line it cannot read fails it.

Everything goes under ``$(BUILD_DIR)/synth``; nothing of it is committed.

Flow settings
-------------

``syn/config.mk`` holds the flow settings, each with its reason. Two differ from the flow's
defaults for this design: ``ABC_CLOCK_PERIOD_IN_PS`` is 2500, because the flow reads the period
from the SDC only when it is a literal; ``SYNTH_MEMORY_MAX_BITS`` is 8192, because the L1-BTB's
data array (16 sets of four 72-bit entries, 4,608 bits) is built from flops on purpose (it is
read and compared in one cycle) and Yosys infers it as a memory before mapping it to flops.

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
core and AXI reset synchronizer   2.5 ns       each FIFO's two ``wk_rst_sync`` are cleared by
outputs into each FIFO's                       the AND of both domains' resets; assertion is
``wk_rst_sync``                                asynchronous, release is re-timed by the
                                               synchronizer, so the other domain's reset only
                                               needs a bounded delay
``rst_core_ni``, ``rst_axi_ni``   one period   port into its domain's ``wk_rst_sync``: the
into their ``wk_rst_sync``        of the       first flop may go metastable on release, the
                                  domain       second re-times it
interrupt lines into the CSR      2.5 ns       asynchronous level inputs: a change is seen at
file's ``wk_sync``                             the next or second core edge
================================= ============ ===============================================

The remaining timing exceptions of the SDC: ``test_en_i`` is held at 0 (scan mode is not timed
at speed), and every port has a delay of 40 % of its clock's period on the outside.

Results
-------

No timed netlist of edge-application exists yet. What was run, and what was not:

* ``make synth`` with the flow's settings as committed (ABC speed script): the slang front end
  and coarse synthesis took about 20 minutes; the ABC mapping of the flattened core was then
  stopped by the operating system's out-of-memory killer after 60 minutes, with Yosys at about
  2 GB, on a 24 GB machine shared with other builds.
* ``make synth ABC_AREA=1`` (the flow's lighter area script, tried to get a netlist in the time
  available): ABC was stopped the same way after 16 minutes, at 7 GB.

So the cell count, the slack per clock and the worst paths of the core are not measured. The
timing step and the summary script were run on ``wk_axi_cdc`` synthesized alone (area script,
1 ns port budgets on the core side, 2 ns on the AXI side, the SDC's crossing exceptions with
its instance prefix removed): 16,123 cells, no failing endpoint in either clock or in the
crossings (worst crossing slack +1,269 ps), and all 490 paths between the clocks listed fall
into OpenSTA's ``path delay`` group, that is, none is timed without an exception; hold is not
timed on them. A run needs a machine with well over 8 GB free for ABC. No RTL change for timing was
made: without a timed netlist of the whole core none of the four unit-boundary paths known to
fail when their units are timed as their own tops (with 1 ns port budgets) was shown to fail
in the core.

Timing measured per unit
------------------------

While the whole core has no timed netlist, units are synthesized and timed as their own tops:
``make synth-unit UNIT=<module>`` (``FLOW_HOME`` set; ``SYNTH_CFG``, default ``edge``). It runs
the same flow settings as ``make synth`` (``syn/wk_unit.mk`` includes ``syn/config.mk`` and
only replaces the top and the SDC: the slang front end, ``-noabc``, then the flow's ABC
mapping) and ``syn/wk_unit_sta.tcl``: OpenSTA at the slow corner after the flow's
pre-placement buffering, ideal clock, no wires, setup on data pins only. Its report
(``wk_unit_sta.rpt`` under ``$(BUILD_DIR)/synth_unit/<module>``) gives the cell count, the
worst and total negative slack and the 20 worst endpoints; ``UNIT_PORTS=1`` adds a table of the
worst slack per port into and out of the unit's registers, from which the neighbours' budgets
below were taken.

Constraints (``syn/wk_unit.sdc``): the unit's ``clk*_i`` ports at 2.5 ns; every other port a
delay of 1,000 ps outside the unit (40 % of the period, as ``syn/wk_core.sdc`` gives the core's
ports), then, unless ``UNIT_UNIFORM=1``, the port budgets of ``syn/wk_unit_budget.tcl``. A
budget is what the neighbour uses, measured by timing the neighbour alone with the uniform
delays: an input gets the neighbour's clock-to-port arrival, an output the neighbour's
port-to-register need (for a port that the neighbour passes on combinationally, that plus the
next port's budget), each plus 150 ps for the wire between the units, rounded up to 50 ps. A
port driven by a register with no gate after it gets 250 ps, one that enters a register
through at most a 2:1 mux 200 ps. Ports without a measured neighbour keep the 1,000 ps default.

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

In ``wk_bpu`` no internal path is among the 20 worst endpoints (all are outputs at the
uniform budget); without ``repair_design`` its worst register-to-register path is the L2-BTB
RAM address (+602 ps), so the P1 loop (L1-BTB compare and way select beside the
prefetch-buffer probe, estimated 1.95 ns) and the TAGE P3 compare and select each have at least
+602 ps. Not measured per unit: the issue unit (``wk_isu``: its synthesis did not finish within
the session, so the wakeup and select loop has no figure), the execution units and the memory
side; wire delays before placement (the 150 ps per crossing is an allowance, not a figure).
