Top-level testbench
===================

The top-level testbench runs test programs on ``wk_core`` and compares every retired
instruction with Spike in lockstep. It is module-based SystemVerilog without UVM, built with
Verilator (``--timing --assert``), in ``dv/``:

=================== ==========================================================================
folder              contents
=================== ==========================================================================
``dv/tb``           ``wk_tb_top`` (top), ``wk_tb_clk_rst`` (clocks and resets)
``dv/agents``       AXI4 memory agent with the testbench device, its protocol checker and bind,
                    interrupt agent, Q-Channel agent and checker, JTAG agent, shared package,
                    random generator class, AXI master stimulus and the agent self-test
``dv/monitor``      retire record package, retire-trace shadow with the side records of the
                    completions, retire monitor, their binds into ``wk_core`` and ``wk_lsu``,
                    monitor self-test, wake monitor
``dv/scoreboard``   DPI-C C++ co-simulation (ELF loader, address map, Spike hart, lockstep
                    scoreboard, reference core), its SystemVerilog imports, scoreboard self-test
``dv/coverage``     retire-trace and pipeline covergroups; the coverage check: its make file,
                    report script, exclusion list and Verilator configuration
``dv/gen``          random instruction program generator
``dv/tests``        ``test.mk`` (test registry), ``wk_progs.py`` (standalone Spike runs, the
                    cross-check, the judge of the PERF lines), ``cases/`` (programs, start-up
                    code, linker script, headers), ``dbg/`` (the debugger: sequence library,
                    sequencer, its package, the sequences in ``dbg/seq``)
=================== ==========================================================================

Structure
---------

::

                +-------------------- wk_tb_top ---------------------------------+
                |                                                                |
   wk_tb_clk_rst|--clk_core, rst_core_n--+        +--clk_axi, rst_axi_n          |
                |                        v        v                              |
                |  wk_irq_agent --irq*, time--> +-----------+ AXI4  +------------+ |
                |        ^                      |  wk_core  |<----->| wk_axi_mem | |
                |        | IRQ_SET/CLR          |  +------+ |       |  _agent    | |
                |        +------------------------|wk_rob| |       | + tb device| |
                |  wk_qchannel_agent <-Q-Ch->   |  +--+---+ |       | + wk_axi4  | |
                |                               +-----|-----+       |   _sva     | |
                |           wk_retire_shadow (bind) v             +------------+ |
                |                         wk_retire_monitor --> wk_retire_cov     |
                |                                  | DPI-C                          |
                +----------------------------------|------------------------------+
                                                   v
                          lockstep scoreboard: Spike hart (libriscv) + retire log

Clocks and resets
-----------------

``wk_tb_clk_rst`` drives the core clock at its nominal 2.5 ns period and the AXI clock at a
period drawn from ``+seed`` between 1.5 and 3 times the core's (in picoseconds), with a random
phase, so the two are asynchronous and their ratio changes from test to test. Both resets
fall just after time zero (every asynchronous reset sees an edge) and are released at random,
different times: the AXI reset first, the core reset later, since the AXI reset may only be
asserted while the core reset is (Integration, Resets). The Debug Module reset
(``rst_dm_ni``) is a reset of its own, released with the core reset at start.
``+reset_at=<core cycle>`` asserts all three again under traffic, core reset first, and
releases them as at start. A reset of the core alone (``rst_axi_ni`` and ``rst_dm_ni`` stay
high): ``+core_reset_at=<core cycle>`` asserts ``rst_core_ni`` at the first core edge from that
cycle on at which the memory agent holds at least two AXI transactions unanswered, and
``+core_reset_sba_r=<d>`` d core edges after the first R handshake of the system bus read ID
(9); either falls at a random instant inside a core cycle and is held for
``+core_reset_hold=<core cycles>``, else for 5 to 34 drawn from the seed (a random stream of
its own, so the other runs keep their timing). The memory agent and the testbench device are
not reset by it: programs run under it keep their pass mark in the device's SCRATCH register
(``core_reset_traffic``, ``dbg_sba_reset``). The core and AXI resets together
(``rst_dm_ni`` stays high): ``+bus_reset_sba_r=<d>`` or ``+bus_reset_sba_w=<d>`` asserts
``rst_core_ni`` and ``rst_axi_ni`` at the same instant, d core edges after the first AR
handshake of the system bus read ID (9) or AW handshake of the system bus write ID (3), holds
both for ``+core_reset_hold`` core cycles and releases them at the same instant, each instant
inside a core cycle. The memory agent and the device are reset with the AXI side (the image
reloaded, SCRATCH cleared), so a program run under it finds its second pass from
``DBG_REQS`` (``dbg_sba_busreset``). The testbench counts core cycles
(``wk_tb_pkg::core_cycle``) for the device, the agents and the watchdog.

AXI4 memory agent
-----------------

``wk_axi_mem_agent`` is the AXI4 slave (128-bit data, 56-bit address, 4-bit ID):

* Memory: an associative array of 16-byte lines, loaded from the ELF image (``+elf``) through
  the C++ ELF loader; unwritten memory reads as zero, as in Spike. A reset under traffic
  restores the image. The agent's reset (``rst_axi_ni``) forgets every transaction, as an
  interconnect's reset does: a request accepted and not answered gets no response, and the
  end-of-test balance counts it as discarded.
* Timing: every request gets a random latency; AWREADY, WREADY and ARREADY are random (W beats
  are only accepted for a write address already accepted); BVALID and RVALID come with random
  gaps. Responses of different IDs leave in any order, responses of one ID in request order.
  Profiles (``+axi_profile``): ``fast`` (always ready, latency 0 to 2), ``default`` (ready
  70 %, gaps 20 %, latency 2 to 20), ``slow`` (40 %, 40 %, 10 to 80), ``stress`` (30 %, 50 %,
  0 to 150, read beats of different IDs interleaved), ``lat8`` (always ready, no gaps, a
  fixed read latency: the first R beat of every read is handshaken exactly 8 AXI cycles after
  its AR handshake, the other beats of the burst back to back; internally latency 7, since a
  read whose AR handshake is at edge *c* drives its first beat after edge *c* + latency);
  ``+axi_ready_pct``, ``+axi_gap_pct``, ``+axi_lat_min``, ``+axi_lat_max``,
  ``+axi_interleave`` override single values.
* Bursts: INCR, WRAP and FIXED; narrow transfers with strobes (device accesses).
* Errors by address: ``+axi_slverr`` and ``+axi_decerr`` give inclusive hexadecimal windows
  (``lo-hi,...``, 4 KiB aligned). Defaults: SLVERR 0xF000_0000 to 0xF000_FFFF; DECERR
  0xF001_0000 to 0xF001_FFFF and 0x2000_0000 to 0x2FFF_FFFF; every address that is neither
  main memory nor the testbench device is DECERR as well.
* End of test: ``drain_i`` stops accepting requests; ``idle_o`` rises when nothing is
  outstanding, ``balanced_o`` while every accepted request got exactly one response. The
  testbench fails a test that does not end idle and balanced.
* ``+axi_fault=rlast|bid|rstable`` plants one slave-side protocol fault (checker self-test).
* ``+axi_rhold=lo-hi:N`` (hexadecimal inclusive range, decimal N): every read burst that
  touches the range is answered no earlier than N AXI cycles after its AR handshake (its
  first beat is driven after that edge); the device register RHOLD counts such reads
  accepted and answered (``mmu_stale_walk``: a page-table walk held in flight).
* ``+axi_rid_hold=id:N`` and ``+axi_bid_hold=id:N`` (decimal): every read burst of AXI ID
  ``id`` is answered no earlier than N AXI cycles after its AR handshake, every write burst
  of that ID no earlier than N AXI cycles after its last W beat (``dbg_sba_busreset``: the
  system bus access still unanswered at the reset).
* Write errors only: ``+axi_wr_slverr=lo-hi`` and ``+axi_wr_decerr=lo-hi`` (one inclusive
  hexadecimal range each): a write burst that starts in the range answers SLVERR or DECERR and
  leaves memory unchanged; reads of the range are memory. A program can so fill and dirty a
  line whose write-back fails.
* ``+axi_errb_lag=lo:hi`` (AXI cycles, ``lo`` at least 1): the erroring write responses leave
  one at a time. Each waits for the handshake of a testbench-device write response whose AW
  was accepted after its own AW and after the previous erroring response, and is handshaken
  exactly *N* AXI cycles after it; *N* is ``lo``, ``lo`` + 1, ..., ``hi``, then ``lo`` again
  for the successive erroring responses. In the end-of-test drain they leave at once. The
  bus-error programs (``buserr_swap``, ``buserr_take``) sweep an error's arrival against the
  CSR ops around a device store with it.

The protocol checker ``wk_axi4_sva`` is bound to the agent (``wk_axi4_bind.sv``). Its
concurrent assertions: VALID held with a stable payload until READY on all five channels;
VALIDs low in reset; no reserved burst type; size within the bus; WRAP of 2, 4, 8 or 16 beats
at an aligned address; no burst across a 4 KiB boundary; WLAST exactly on beat AWLEN; strobes
within the byte lanes of the beat; BVALID only for an ID with a completed write; RVALID only
for an ID with an outstanding read; RLAST exactly on beat ARLEN of the oldest read of the ID.
Per-ID model state is mirrored into registers, so each property sees the state before the
cycle it checks. Nothing may be outstanding at the end of the simulation.

Testbench device
----------------

A 4 KiB device (non-cacheable) window at 0x1100_0000, served by the memory agent. The program
header ``dv/tests/cases/common/wk_test.h`` has the same map.

======== =========== ==== =================================================================
offset   name        acc  function
======== =========== ==== =================================================================
0x00     CONSOLE     W    low byte appended to the test log, a line per newline
0x08     CYCLE       R    free-running core-cycle counter (64 bit)
0x10     IRQ_DELAY   W    delay in core cycles applied to the following IRQ_SET / IRQ_CLR
0x18     IRQ_SET     W    mask of interrupt lines raised after the delay
0x20     IRQ_CLR     W    mask of interrupt lines lowered after the delay
0x28     IRQ_LEVEL   R    current line levels
0x30     SCRATCH     RW   8-byte scratch register, any access size
0x38     QREQ        W    1 requests a quiesce (QREQn low), 0 releases it
0x40     QSTATUS     R    {QACTIVE, QDENY, not QACCEPTn, not QREQn}
0x48     BUSERR_IRQ  R    level of the core's ``bus_error_irq_o`` (bit 0)
0x50     RDERR_SKIP  W    read bursts of the armed line answered normally before the error
0x58     RDERR_LINE  W    arms one read burst of this line (address bits [55:6]) answered
                          with SLVERR on every beat, after RDERR_SKIP normal ones: a
                          transient read error (the store-drain error program)
0x60     QCOUNT      R    quiesce denials in [63:32], acceptances in [31:0]
0x68     QREQ_IRQ    W    requests a quiesce and raises the lines of the mask in the same
                          core cycle, IRQ_DELAY cycles after the write
0x70     BHOLD       W    holds every AXI write response for the given number of AXI cycles
0x78     DBG_SEQ     W    starts debugger sequence [7:0] with the argument [63:8] (Debugger,
                          below); requests run one at a time, in order
0x80     DBG_DONE    R    number of debugger sequences finished
0x88     RHOLD       R    reads held by ``+axi_rhold``: answered in [63:32], accepted in
                          [31:0]
0x90     WCOUNT      RW   a write (any size, any data) adds one; a read returns the count of
                          writes since the device's reset: a device store performed twice
                          shows (the device-store interrupt program)
0x98     DBG_REQS    R    number of debugger sequences requested; no reset clears it
======== =========== ==== =================================================================

Line bits: 0 ``irq_m_ext_i``, 1 ``irq_s_ext_i``, 2 ``irq_m_timer_i``, 3 ``irq_m_soft_i``.
The window sits at 0x1100_0000 rather than 0x1000_0000 because standalone Spike has its UART
there. The test ends with a store to the ELF symbol ``tohost``: 1 passes, ``code << 1 | 1``
fails with ``code`` (Spike's HTIF convention, so the same program ends on standalone Spike).

Debugger
--------

The top level has a debugger on the core's JTAG port (``dv/tests/dbg``), used by the debug
programs (``dbg_*``, ``testplan.rst``, Debug at the top level):

* ``wk_dbg_seq`` (instantiated in ``wk_tb_top``) holds the sequence library ``wk_dbg_lib``,
  which holds the JTAG agent (``wk_jtag_agent``, TCK from ``+jtag_tck_ns``, asynchronous to
  both other clocks). Until a program's first request the agent keeps TRST_N low and TCK
  stopped, so the other programs see the port as tied off.
* A program writes ``DBG_SEQ`` (sequence number and argument, ``common/wk_dbg.h``); the
  sequencer runs the requests in order and counts each finished one in ``DBG_DONE``, which
  the program polls (the ``DBG_RUN``, ``DBG_REQUEST`` and ``DBG_WAIT`` macros) before it
  checks the effects: registers the debugger changed, memory it wrote by system bus access or
  through the program buffer, the PC it resumed at. A sequence that waits for a halt the
  program causes (``SEQ_EXPECT_HALT``: ebreak, trigger) is requested before the instruction.
* ``wk_dbg_lib`` gives the debugger's operations on the agent's DMI accesses, as the
  specification describes them for an external debugger: start (TAP reset, IDCODE, dtmcs,
  DM activation, havereset acknowledged), halt, resume, wait for a halt, abstract commands
  (register read and write of 32 and 64 bits, cmderr handling), program-buffer execution,
  memory through the program buffer, system bus reads and writes with their errors,
  triggers, dcsr checks, hart reset and ndmreset with or without resethaltreq. One thread
  calls the agent's DMI tasks for every access (the library's tasks post a request and wait
  for its answer). A register command takes the hart less time than one DMI access, so its
  data are accessed at once and ``abstractcs`` is read at every eighth register command, before
  every resume and for every command with ``postexec`` or an expected error (``cmderr`` is
  sticky, and a data access while busy sets it). Polls are bounded; a check that fails is reported once in
  ``wk_tb_pkg::dbg_fail``, which ends the test. A test does not pass with a requested
  sequence unfinished.
* Expected values: the DM's registers from ``wk_dbg_tb_pkg``'s model of the specification and
  ``doc/debug.rst`` (constant registers, ``dmstatus`` from the modelled halted, running,
  resumeack and havereset state, ``cmderr`` and ``sberror`` codes); the hart's registers, CSRs,
  PC and memory from the scoreboard's Spike hart at the halt point, read through DPI-C
  (``wk_sb_hart_state``, ``wk_sb_mem_read``); ``dcsr`` from the model (debugver 4, cause, the
  privilege Spike is in, the bits the debugger set); misa from ``registers.rst``.

Spike around a debug session. Spike has no debug mode in this co-simulation: it is never
told that the hart halted, and its own Debug Module is not used.

* The retire monitor takes the CSR file's debug-mode flag (``csr_state.debug_mode`` of
  ``wk_core``, the flag in the cycle of each record) and does not compare the records of
  debug mode (debug ROM, abstract programs, program buffer, ``dret``); they count for the
  watchdog, and the retire log notes each stretch (``debug mode: first record at ...``,
  ``debug mode left: N records not compared``). The entry into debug mode has no record
  (it is a trap without a trap request) and an exception in debug mode has none either.
* So when the hart halts, Spike has stepped every instruction that retired before the halt
  and waits at the instruction the hart will execute next: dpc. The debugger checks that dpc
  equals Spike's PC (a halt request, a step, an ebreak or a trigger: the instruction at dpc
  did not execute), and after a step that exactly one more record was compared.
* Every write the debugger makes into the hart's state is applied to Spike at once
  (``wk_sb_debugger_write``, ``wk_sb_mem_write``; the hart is halted, so Spike waits): GPRs
  and FPRs by abstract command (an FPR write also marks ``mstatus.FS`` Dirty, as the core's FP
  register writes do), CSRs that Spike has with the core's rules (not misa, read-only in the
  core; not the trigger and debug registers), dpc as Spike's PC, ``dcsr.prv`` as Spike's
  privilege (and ``mstatus.MPRV`` cleared when the resume goes below M), memory written by
  system bus access or program-buffer stores. A 32-bit register write (high bits left to the
  DM) must be followed by a 64-bit one before the resume; the library fails otherwise.
  Registers that the debugger's own program-buffer code changes (s0, s1) are saved and
  written back by abstract command, so Spike and the hart agree again.
* After the resume every record is compared as in any program; a register or memory value
  that the debugger wrote but the core did not take shows as a divergence at its first use.
* A hart reset (``hartreset``, ``ndmreset``) resets the commit unit, and the scoreboard
  restarts its hart from the ELF image as for every reset. The memory agent and the
  testbench device are not reset (they are outside the hart), so the reset programs keep
  their pass mark in the device's SCRATCH register and read nothing in their second pass
  that the first pass wrote.
* System bus accesses do not look into the D-cache: the SBA program writes memory the hart
  never touched and reads what the hart wrote only after ``fence.i`` in the program buffer
  (the D-cache clean). "Never touched" includes speculation: a load of the buffer after the
  program's wait loop, issued on a mispredicted loop exit, filled the line with the old
  memory before the debugger's writes, and the later load hit it (seen once, a divergence
  from Spike); the program forms the buffer's address from a device load made after the
  sequence, so no load can reach the line earlier.

Interrupt and Q-Channel agents
------------------------------

``wk_irq_agent`` applies the device's line commands after their delay in core cycles and
drives ``time_i`` (one count per ``+time_div`` core cycles, default 1); the lines fall with the
core reset. ``wk_qchannel_agent`` is the LPI Q-Channel controller: a quiesce is requested by a
program (QREQ, or QREQ_IRQ together with an interrupt line in the same core cycle), at
``+qch_req_at``, or every ``+qch_period`` cycles after the previous quiesce ended; an accepted
request is released ``+qch_hold`` cycles after acceptance (default 200) or when the program
releases it; it counts acceptances and denials (QCOUNT) and walks Q_RUN, Q_REQUEST, Q_STOPPED/Q_EXIT or Q_DENIED/Q_CONTINUE and fails on
no answer within ``+qch_timeout`` cycles. ``wk_qchannel_sva`` (bound) checks the handshake:
QREQn falls only in Q_RUN and rises only after QACCEPTn or QDENY answered; QACCEPTn falls only
in Q_REQUEST and rises only in Q_EXIT; QDENY rises only in Q_REQUEST and falls only in
Q_CONTINUE; never QACCEPTn low with QDENY high.

At every acceptance the testbench compares the memory agent's image of the program's writable
range (ELF symbols ``qch_check_start`` to ``qch_check_end``: data, bss and stack, from the link
script) byte by byte with Spike's memory after the instructions retired so far: every dirty
line must have been written back by the quiesce's D-cache clean. The wake monitor
(``dv/monitor/wk_wake_monitor.sv``, bound into ``wk_core``) measures, for every interrupt line
that rises at the core's port while the power controller is in light idle, the core cycles to
the I-cache read of the code the wake resumes: the first op retired after the WFI, from the
retire trace (the trap vector when the interrupt is taken, the instruction after the WFI when
it is not), read by the first access after the edge whose window holds its PC (an earlier read
of other code is printed and not counted). It prints each wake with the cycles of its steps and
the worst as ``[tb] PERF wfi_wake_latency <cycles> cycles target <= 12``, which the test flow
judges on edge-application like the programs' PERF lines; a run of ``pm_wfi_wake`` without
that line fails.

JTAG agent
----------

``wk_jtag_agent`` (``dv/agents``) is the debugger: it drives ``tck``, ``tms``, ``tdi`` and
``trst_n`` of a RISC-V JTAG debug transport module and reads ``tdo`` and ``tdo_en``. TCK is
asynchronous to every other clock: period ``+jtag_tck_ns`` (default 37 ns), first rising edge
``+jtag_phase_ns`` after the first use (default random within a period), each half period
changed at random by up to ``+jtag_jitter_pct`` percent (default 0), from ``+jtag_seed`` (else
``+seed``); ``set_tck`` changes period and jitter during a run. TCK runs from the first call
on and ``trst_n`` is low until then, so an unused agent leaves the TAP in reset. TMS and TDI
change on the falling edge; TDO and TDO_EN are sampled just before the rising edge. The agent
keeps its own model of the TAP state machine and checks that TDO_EN is high exactly in
Shift-IR and Shift-DR and that TDO changes only while TCK is low.

Its tasks are called hierarchically (the file's header lists them with their arguments):
``jtag_reset`` (a TRST pulse and five TMS-high cycles), ``tms_reset``, ``ir_scan``,
``ir_scan_cap``, ``dr_scan``, ``idle``, ``idcode_read``, ``dtmcs_read``, ``dtmcs_write``,
``dmi_reset``, ``dmi_hard_reset``, ``dmi_scan`` (one raw scan) and the DMI accesses
``dmi_write`` and ``dmi_read``: the DMI scan, ``dtmcs.idle`` Run-Test/Idle cycles (read from
DTMCS after each reset) plus an adaptive extra, and a nop scan that captures the answer. A busy
answer on that capture leads to ``dmireset``, more idle cycles and another capture, never to a
second copy of the access (the request was sent; only its answer was early); a busy or failed
status already pending at the request scan means that the DTM ignored the request, which is
sent again after ``dmireset``. A failed answer returns status 2 after ``dmireset``; more than
``max_retries`` busy answers fail the test. ``dmi_retries`` counts the retries;
``dmi_idle_override`` replaces ``dtmcs.idle`` (0 provokes busy answers). ``trst_pulse`` drives
TRST directly, for a reset in the middle of a scan from another thread. The tasks queue
commands to one server thread inside the agent: calls from several threads are serialized in
call order, and a caller's code stays small although Verilator inlines every task call.
``test-jtag_agent`` checks the agent against a behavioural TAP and DTM (IDCODE, BYPASS, DTMCS,
DMI with a random answer latency, sticky busy and failed states, ``dmireset``,
``dmihardreset``, TRST in a scan). The DM unit test (``doc/testplan_dbg.rst``) uses it on the
design.

Retire monitor and scoreboard
-----------------------------

The commit unit keeps no retire trace (``doc/rob.rst``, Retire trace) and no port of the
design carries a value for it only: the testbench builds it. ``wk_retire_shadow``
(``dv/monitor``, bound into ``wk_core`` by ``wk_retire_shadow_bind.sv``) keeps its own shadow
of the ROB, an array indexed by the ROB index, and fills it from the commit unit's signals and
from where each value is made:

* at allocation (``alloc_valid`` and ``alloc_ptr`` of the entries, the dispatched uop): the
  encoding and the access size; the result and memory fields are cleared;
* at completion (the six completion ports ``cpl`` as ``wk_rob`` orders them, with the entries'
  ``cpl_take``, so a completion killed by a flush or a mispredict is dropped as in the ROB; the
  lowest port wins): the side record of that port in the completion's cycle (``data``,
  ``mem_valid``, ``mem_we``, ``mem_addr``, ``mem_wdata``), which ``wk_retire_side`` gathers:

  - ALU0, ALU1 and branch unit (ports 0 to 2): the result register of ``wk_exu``'s W stage,
    the value the result bus writes into the register file (zero without a destination);
  - FPU (port 5): the FPU's result register, the 64-bit register image on its result bus;
  - LSU pipeline and late path (ports 3 and 4): ``wk_retire_side_lsu``, bound into ``wk_lsu``
    (``wk_retire_side_lsu_bind.sv``), takes each value where the unit makes it and moves it
    along the unit's own pipeline registers with their enables, so that it is valid in the
    cycle of the completion. On the pipeline port it registers, as M3 loads the completion
    register, the load value, the virtual address and, for a store, its data from the SQ entry
    at M3's SQ index (masked to the size) and the write flag (no fault, no DTLB miss). On the late
    port it follows P1, P2 and W: a late load's value and address at P1; an atomic's result,
    address, write flag and written data from the atomic sequencer (the flag and data rebuilt
    as the sequencer's result registers load, from the done pulse of the cache write: the SC's
    SQ data or the AMO's written word); a store completion from the SQ entry the SQ offers
    (address, size-masked data, written unless the entry faulted). A store completes on the
    pipeline port when its data is known at M3, else on the late port from the SQ once address
    and data are both there; AMO and SC results come on the late port;

* at commit (the head slots, the commit vector and head-register load of ``wk_rob_commit``, the
  privilege and the trap request ``rob_csr_trap``): one record per committed slot with the PC
  ``{start[63:5], pc_off, 1'b0}``, ``start`` read from the FTQ's start-PC array
  (``u_ftq.start_pc_q``) by the slot's ``ftq_idx`` (the FTQ frees a block only when its last
  op has committed, so the entry still holds it), the privilege, ``rd_we``/``frd_we`` from the
  entry's ``rd_we`` and ``rd_fp``, ``rd`` and ``fflags`` from the slot and the rest from the
  shadow; for a trap, a record alone with the trap request's PC, cause and ``tval`` and the
  encoding of the head op taken when the head registers loaded.

The records are registered in the shadow, so they carry the timing of the commit unit's
former trace registers: the records of cycle *c*'s commits are valid in *c+1* and the cycle
numbers of the retire log are unchanged. The shadow asserts that valid slots are contiguous
and that a trap record stands alone. ``wk_retire_monitor`` (bound into ``wk_core`` by
``wk_retire_monitor_bind.sv``, reading ``u_retire_shadow.trace_o``) samples the records at
every edge of the commit unit's clock and checks again that valid slots are contiguous from
slot 0. Each record (``wk_retire_t`` of ``dv/monitor/wk_retire_pkg.sv``) goes, oldest first,
to the scoreboard through DPI-C; the scoreboard writes the retire log (``+retire_log``) and
compares. The monitor publishes the end of test and the first divergence in
``wk_tb_pkg::test_status`` and samples the covergroups. The CSR unit test (``dv/unit/csr``)
instantiates the same shadow beside its commit unit, feeds it its model units' side records
and its model FTQ, and checks its records against its own model; the LSU unit test checks
the values and accesses of ``wk_retire_side_lsu``'s side records against its reference model.

That the shadow checks what the commit unit's former trace registers checked was shown on
sensor-gateway, run by hand: the testbench of the tree before the change (trace in
``wk_rob``) and the one after it (shadow), each built from a scratch copy with three faults
planted behind plusargs (not in the repository): an ALU ``xor`` result with bit 4 flipped, a
store's data with bit 1 flipped in the SQ when its bit 2 is set, and a load's ``mem_addr``
with bit 12 flipped on the LSU pipeline's completion when address bit 3 is set (a field only
the trace reads). Each program ran on its ``test-top_sensor_<program>`` seed:

=============================== ============= ==================================================
program, fault                  mismatches    first mismatch (both testbenches)
=============================== ============= ==================================================
``isa_alu``, ``xor``            1 / 1         cycle 782, record 140, ``rd_value``
``rand_mix_1``, ``xor``         1 / 1         cycle 1234, record 334, ``rd_value``
``isa_ldst``, store data        1 / 1         cycle 285, record 53, ``mem_wdata``
``rand_mem_1``, store data      1 / 1         cycle 430, record 53, ``mem_wdata``
``isa_ldst``, load address      1 / 1         cycle 391, record 64, ``mem_addr``
``rand_mem_1``, load address    1 / 1         cycle 1529, record 240, ``mem_addr``
=============================== ============= ==================================================

(The scoreboard stops at the first divergence.) The mismatch reports, with the last 32
records, and the retire logs were identical byte for byte. Without a fault, ``isa_alu``,
``isa_ldst``, ``isa_amo``, ``isa_fp_arith``, ``rand_mem_1``, ``rand_mix_1``, ``rand_fp_1``,
``trap_sync``, ``irq_storm`` (76 trap and interrupt records) and ``mmu_sv39`` passed on both,
with identical retire logs (cycle numbers included) and identical simulation logs;
``test-csr`` printed the same statistics before and after on both configurations. With the
shadow, the 79 programs of ``WK_DIRECTED``, ``WK_RANDOM``, ``WK_TOP_ONLY``, ``WK_PERF``,
``WK_PERF_BPU`` and ``WK_DIRECTED_BPU`` ran on edge-application (``make -j3
test-top_edge_<program>``) and 35 of them on sensor-gateway: all passed but
``top_edge_perf_stream``, whose figure (76.1 %) is the known miss, and every figure equals
the one in the README.

Taking the destination values, memory accesses and PCs where they are made (side records and
the FTQ array, instead of completion fields and FTQ read ports 1 and up) was checked the same
way, run by hand on sensor-gateway: the testbench of the tree before that change and the one
after it ran ``isa_alu``, ``isa_ldst``, ``rand_mem_1``, ``rand_mix_1``, ``irq_storm``,
``mmu_sv39``, ``isa_fp_arith``, ``isa_amo`` and ``lsu_forward`` on their
``test-top_sensor_<program>`` seeds without a fault: all passed on both with retire logs
identical byte for byte (cycle numbers included). A scratch copy of the tree after it, with
two of the faults above planted behind plusargs, gave the first mismatches of the table:
``isa_alu`` with the ``xor`` fault at cycle 782, record 140, ``rd_value``, and ``isa_ldst``
with the store-data fault at cycle 285, record 53, ``mem_wdata``. On edge-application,
``isa_alu``, ``isa_ldst``, ``isa_amo`` and ``rand_mix_1`` (``test-top_edge_<program>``) passed
before and after with identical retire logs; the faults were not planted there.

The scoreboard steps one Spike hart (``libriscv`` of the PyPI package ``spike`` 0.0.5.dev20,
built into the DPI-C library against the package's headers) per record and compares PC,
encoding (not for interrupts and fetch faults), privilege, trap, interrupt flag, cause, tval,
destination register and value, the memory address, size, write flag and store data, and
``fflags``: for every instruction but the CSR ones, the flags the core's record says it raised,
ORed onto Spike's ``fflags`` before the step, must give Spike's ``fflags`` after it (CSR
instructions show ``fflags`` in their read values). ``mstatus.FS`` is compared through the
programs' reads of ``mstatus`` and ``sstatus``.
Spike is configured as the core: ISA ``+isa`` (``WK_ISA``, now
``rv64imafdc_zicsr_zifencei_zicntr_zihpm_svadu``: hardware A/D update under ``menvcfg.ADUE``,
as the core's walkers), privilege modes
MSU, 8 PMP regions with 4-byte granularity, hart 0, reset PC 0x8000_0000, the memory map
above (error windows and unmapped addresses raise access faults, instruction fetch from
device memory faults, atomic accesses to device memory fault as the PMA of the architecture
says). With PMP regions present, Spike lets M mode access everything without a PMP entry but
denies S and U mode: the start-up code opens PMP entry 0 (NAPOT, RWX) over the whole space.

Values the core gets from outside the hart are handed to Spike:

* Interrupts: Spike's pending interrupts are hidden while it steps a record that is not an
  interrupt, so it never takes one earlier than the core; for an interrupt record the line's
  mip bit (MEIP, SEIP, MTIP, MSIP) is raised for that step only, and Spike must then take the
  same interrupt at the same PC (software-set SSIP and STIP stay in Spike's own mip).
* Reads of cycle, time, instret, the hpmcounters, their M-mode versions, mip and sip, and of
  the bus-error registers ``wkbuserr`` and ``wkbuserraddr`` (their values record AXI
  responses): Spike's destination register is overwritten with the core's value after the
  step.
* Device loads: Spike's device load returns the bytes of the core's loaded value.

The custom M-mode CSRs, which Spike does not have, are added to the Spike hart's CSR map
(``wk_spike_hart``, after every reset of the hart): ``wkctrl`` (0x7C0) as a register with
write mask 0x3F and reset value 0x3F, as ``doc/registers.rst`` defines it, and ``wkbuserr``
and ``wkbuserraddr`` as registers that read zero and ignore writes (their read values are
handed over as above). So Spike executes every access to them, its result is compared like
any other (``wkctrl`` values included), and 0x7C3 to 0x7FF raise the illegal-instruction
exception in both, as do all of them from S and U mode. No instruction is exempt from the
comparison.

Handed-over values are marked ``nd`` in the retire log. The first divergence fails the test
with both records and the last 32 retired records. A reset of the commit unit restarts the
Spike hart from the ELF image. The retire log has one line per record:
``<cycle> <priv> 0x<pc> (0x<insn>) [trap|interrupt 0x<cause> 0x<tval>] [x<rd> 0x<value>]
[load 0x<addr> <bytes> | store 0x<addr> <bytes> 0x<data>] [nd]``.

The cross-check (``test-top_<cfg>_spike_xcheck``, ``dv/tests/wk_progs.py xcheck``) runs
standalone ``spike --log-commits`` on each deterministic program and compares its trace, from
the reset vector to the store to ``tohost``, with the retire log (records of traps are not in
Spike's commit log and are skipped; ``nd`` values are not compared). Standalone Spike gets the
memory map ``WK_SPIKE_MEM``: main memory without the error windows, and the device page as
plain memory. Standalone Spike needs ``dtc`` (Debian package ``device-tree-compiler``).

Watchdog and result
-------------------

``+max_cycles`` (default 2,000,000 core cycles) bounds the test; ``+max_idle`` (default
20,000) bounds the time without a retirement. At the end the AXI agent drains; the test
passes only if the program stored 1 to ``tohost`` in step with Spike, the agent ended idle and
balanced, no assertion fired and no bus-error interrupt was raised (``+allow_bus_error``
accepts one). The log ends with ``[tb] TEST PASSED`` or ``[tb] TEST FAILED: <reason>`` and the
exit status follows. Every top-level run goes through ``wk_progs.py top``, which then judges
the program's PERF lines (``testplan.rst``, Requirement figures): the check fails if the
testbench fails, if a figure misses its target on edge-application or if a PERF line cannot
be read.

Test programs
-------------

``dv/tests/cases`` holds the programs, built with ``riscv64-unknown-elf-gcc`` (``-march``
``WK_MARCH``, ``-O2``, no libc) into ``$(BUILD_DIR)/progs``. ``common/crt0.S`` clears all
integer registers (the core leaves reset with unknown values), installs the trap handlers,
opens PMP entry 0, sets the stack, clears ``.bss`` and calls ``main``; ``common/link.ld``
places everything from 0x8000_0000 with ``tohost``/``fromhost`` in their own section.

The M-mode and S-mode trap handlers are self-checking: a test arms the expectation block
``wk_exp`` with the ``EXPECT_TRAP``/``EXPECT_TVAL``/``EXPECT_PRIV``/``EXPECT_IRQ`` macros of
``wk_test.h``; the handler checks cause, trapping PC and xtval, resumes at the armed PC (or
after the trapping instruction) in the armed privilege and counts the trap. For an interrupt
it lowers the armed lines through IRQ_CLR and waits until they read low (or clears the
software-interrupt bit). Any other trap ends the test with fail code 0x700 + cause. Registers
t6 (and t5 in the macros) are reserved; a0 carries the fail code.

``dv/gen/wk_rand_gen.py --name rand_<stream>_<seed>`` writes a random program (1500 lines of
random code by default, 900 for ``mmu``; the same name gives the same program). It reads no
counter and no device, so its retire sequence is deterministic: Spike checks it in lockstep and
standalone Spike must run it to the pass exit. Streams:

* ``int``, ``br``, ``mem``, ``csr``, ``mix``: integer and M arithmetic on interesting values,
  forward branches, bounded loops, direct and indirect calls, loads and stores of every size
  with overlapping store-load pairs, AMOs and LR/SC on a 4 KiB buffer, CSR read-modify-writes
  and illegal CSR accesses caught by the handler; ``mix`` has all of them.
* ``alias``: stores whose address waits for a divide, then loads of overlapping bytes, on 128
  bytes of the buffer.
* ``fp``: F and D ops in every format and rounding mode with FP loads, stores, moves and
  conversions, mixed with integer, branch and memory code.
* ``lsq`` (memory aliasing): loads and stores of every width on a pool of 256 bytes (four
  lines), four fifths of them on three pairs of neighbouring hot doublewords. Stores whose
  address comes from a divide or multiply result (masked to zero, or to an aligned offset in
  the pool that only the data decides) followed by loads of the same or neighbouring bytes
  (ordering violations and replays); one to three stores of mixed widths into one doubleword
  followed by loads across it (full forwarding, loads that need bytes of several stores or of
  a store and the cache: partial-overlap stalls); store data from a divide; loads at a late
  address between stores; AMOs among loads of their bytes; load, store, load of the same
  bytes; fences.
* ``mmu``: the program writes Sv39 tables for two address spaces with their own random ASIDs at
  fixed physical addresses (0x8070_0000: per space a root, a level-1 and a level-0 table):
  the code gigapages (identity for S mode, an alias with U set for U mode, global and equal
  in both), a data gigapage at 0xC000_0000, a gigapage over the data pages, three 2 MiB and
  sixteen 4 KiB leaves with random R/W/X/U (A and D always set; about a fifth global, then
  equal in both spaces; several virtual pages on one physical page), invalid root, level-1 and
  level-0 entries, a misaligned 2 MiB leaf, and a non-canonical address. It fills the start
  of every data page and puts ``addi; ret`` at offset 0xF00 of each (``fence.i``). An M-mode
  driver then runs six to nine segments of random code, each in S or U mode under a chosen
  satp, SUM and MXR, ending with an ecall; between segments it changes leaf PTEs (stored
  physically) and fences them. In a segment: loads, stores and AMOs of every width and jumps
  to the code at 0xF00 on the data pages, integer code, branches and calls; in S mode also
  ``sfence.vma`` in its four operand forms, leaf PTE changes through the identity map each
  followed by a fence that covers it, and satp switches between the spaces (no fence: entries
  carry the ASID). The generator walks its own copy of the tables with the privileged
  architecture's rules (validity, superpage alignment, U against the privilege and SUM, R, W,
  X and MXR) and arms ``wk_exp`` before every access that must fault with the cause (12, 13
  or 15), the trapping PC, the tval (the address) and the resume label; the M-mode handler
  checks them and skips the access, and ``CHECK_TRAPPED`` after it fails the test if the trap
  did not come. Any other trap fails the test.

Self-tests
----------

These run without the core and must pass:

* ``sb_selftest``: a second Spike hart (``wk_refcore``) plays the core and feeds the
  scoreboard through the same DPI-C calls as the monitor; a clean run passes, and each planted
  fault (wrong rd value, rd, PC, encoding, privilege, store data or address, load address,
  trap cause or tval, a missing or duplicated record, an interrupt the hart cannot take) is
  reported as a divergence.
* ``sb_programs``: every program through the reference core, which models the testbench
  device (interrupt lines after their delay, cycle counter, scratch, console), takes
  interrupts as its lines rise and perturbs counter reads as a real core's timing would: the
  programs pass and the hand-over keeps the scoreboard in step.
* ``spike_programs``: every program that needs no device runs to its pass exit on standalone
  Spike.
* ``xcheck_selftest``: the cross-check passes on the reference core's retire logs and catches a
  corrupted log.
* ``axi_agent_selftest``: ``wk_axi_master_bfm`` drives the agent with random line, narrow,
  device and error-window transactions on IDs 0 to 7 under five seeds and all profiles and
  checks every response against its own image; eight planted faults (stimulus or agent side)
  must each be reported by the named assertion or data check.
* ``qchannel_selftest``: the Q-Channel agent against a behavioural device that accepts or
  denies; two planted device faults must be reported by the protocol checker.
* ``monitor_selftest_<cfg>``: the retire monitor, built with the configuration's
  ``wk_retire_t`` and ``COMMIT_W``, fed by the reference core with 0 to COMMIT_W records per
  cycle.

Formal harnesses
----------------

The SymbiYosys proofs (``make formal``; what each proves is in ``doc/testplan.rst``, Formal
proofs) live in ``dv/formal``, one folder per proved block:

=============================== ==============================================================
file                            contents
=============================== ==============================================================
``wk_<block>.sby``              tasks (one per proved configuration, parameters passed to
                                ``read_slang -G``, and one tagged ``cover`` for the
                                reachability of the harness's cover statements), mode, depth,
                                engine, and the file list; paths start at the repository root
``wk_<block>_formal.sv``        the harness: immediate assertions and assumptions (the only
                                form Yosys proves), the reference expressions, trackers and
                                inductive invariants; no copy of the RTL
``wk_<block>_formal_bind.sv``   binds the harness into the proved module, so it reads the
                                module's ports and internal state (synchronizer stages of
                                ``wk_cdc_fifo`` through the hierarchy)
=============================== ==============================================================

Shared files: ``wk_formal_free.sv`` gives free values (``$anyseq``, ``$anyconst``) and the first
step (``$initstate``); Yosys's SystemVerilog frontend has none of them, so this one module is
read by Yosys's own Verilog frontend with ``-formal`` and instantiated by the harnesses.
``wk_sby.sh`` runs the tasks of one file, each in ``$(BUILD_DIR)/formal-<block>/<task>``
(sby's log ``logfile.txt``, a counterexample as ``engine_0/trace*.vcd``), and requires sby's
exit status and its result line (``pass`` or, for a planted bug, ``fail``). ``formal.mk``
registers each block as ``formal-<block>``, the planted-bug check ``formal-fifo_mutant``, the
target ``formal`` and ``FORMAL_CHECKS`` (part of ``make summary``).

Conventions: the first step is in reset and the reset may fall again at any step; properties
over an edge are guarded by a flop that is low from a reset until the next edge, as in the
checkers; with free clocks (``wk_cdc_fifo``, ``multiclock on``) each edge property is checked
at every step against values the harness samples at that clock's edges, so that the induction
does not depend on how often a clock ticks. Every property ``f_<name>`` has its concurrent twin
``a_<name>`` in the checker that the unit test binds (``dv/assertions/common``,
``dv/assertions/pmu``, ``dv/assertions/btbpf``), so Verilator runs the same property in
simulation.

One proof by hand: ``sby -f -d build/formal-fifo/depth4_w93 dv/formal/fifo/wk_fifo.sby
depth4_w93`` from the repository root.

Mutants
-------

``make mutants`` plants deliberate test bugs: one-line faults of the RTL, each applied to its
own copy of the repository and run against the check that must catch it. The product's RTL is
never changed and has no switch for them, and no fault is made easier to catch by changing the
design. Files: ``dv/mutants/wk_mutants.tsv`` (the table), ``dv/mutants/wk_mutant_draw.txt``
(the recorded draw), ``dv/mutants/wk_mutant.sh`` (candidates, draw, static check, base and
mutant runs, judge), ``dv/mutants/mutants.mk`` (the make targets) and the equivalence proof of
mutant 23 (``wk_dispatch_reset.eqy``, ``wk_dispatch_eqy.sv``). Results: ``doc/testplan.rst``,
Mutants. ``make mutants`` is one of the CI checks (``ALL_CHECKS``, ``.ci/run``).

Candidate lines. The lines of ``rtl/<unit>/*.sv`` outside the packages (``*_pkg.sv`` hold
types, named constants and small functions that the units call; ``rtl/common/asap7`` holds
the simulation models of the RAM macros, one folder deeper) that, with a ``//`` comment
removed, are not blank, do not start with a declaration keyword (``input``, ``output``,
``inout``, ``parameter``, ``localparam``, ``logic``, ``wire``, ``reg``, ``bit``, ``int``,
``integer``, ``genvar``, ``typedef``, ``import``), are not a named constant of an enumeration
(``NAME = value,``), and either hold an assignment (``=`` outside ``==``, ``!=``, ``<=``,
``>=``, or ``<=``) or start an ``if``, ``else if`` or ``case``: ``wk_mutant.sh candidates``
prints them as file, line and text (7432 lines at the draw). Port lists and instance
connections have no assignment and are not candidates.

The draw. Once, on the RTL of commit 085e437::

  dv/mutants/wk_mutant.sh candidates | shuf -n 80 --random-source=<(openssl enc \
    -aes-256-ctr -pass pass:wicklow -nosalt -pbkdf2 </dev/zero 2>/dev/null)

(GNU coreutils 9.7, OpenSSL 3.5; the random source is the seeded stream that the coreutils
manual gives for repeatable output; shuf reads the candidates from the pipe, and samples
differently when given a file). Its 80 lines, in draw order, are recorded in
``dv/mutants/wk_mutant_draw.txt`` (rank = line number); ``wk_mutant.sh draw`` repeats the draw
from that commit (``git archive``) and prints the same lines. The constant stream ``yes 1`` was
tried first as the source and gave a clustered order: 33 of its first 80 lines came from four
files (``wk_dispatch``, ``wk_biu_rd``, ``wk_mmu_ptw``, ``wk_ifu_align``); it was dropped before
any line was classified or tested. The lines are taken in draw order and each is classed as
control (valid, ready, enable, grant, select, state, pointer, hit, kill, flush, decode of the
operation kind, events) or datapath (data, addresses, sizes, offsets, indexes carried with an
operation, flags and results), until 15 of each are taken; a control line past the fifteenth
control line is passed over, likewise datapath. Two drawn lines have no meaningful run-time
fault and are skipped: rank 6 (``wk_bpu_l2btb``, a parameter check at elaboration) and rank 18
(``wk_mul``, a constant function that sizes the reduction tree at elaboration). The 30
mutants are ranks 1 to 43 of the draw; ranks 44 to 80 are unused.

The table. One row per mutant, tab-separated: id, file, class, the exact old text, the new
text, the check, the configuration (``CFG``), the rank in the draw, the result and how the check
caught it (the first failure message of the run). A mutant is named by its old text, not by a
line number: the text must occur exactly once in the file (``\n`` joins the next line where one
line is not unique). The fault is the natural slip on the line (an operator, a bound, a wrong
operand, a lost update, a reset value), chosen before the run. The check is a test
(``make test-<check>``) or, for a mutant that no test can kill, ``eqy:<config>``: an
equivalence proof, which passes when the mutant is proved equivalent to the design.

Static check, before any run. ``make mutants-table`` (``wk_mutant.sh check``) checks every row
against the current tree: the old text occurs exactly once in its file, the new text changes
exactly one of its lines, that line is the line of the row's draw rank in the recorded draw
(compared without its indentation), the class is control or datapath, and the table has 30
rows with distinct ids and ranks, 15 control and 15 datapath. Every row that fails is named
(``TABLE: mutant <id> (<file>, draw rank <n>): ...``); ``mutants-table`` fails, every mutant
run repeats the check of its own row and fails without running, and the judge of
``make mutants`` repeats it and fails. A row whose line was removed or edited by a later RTL
change (drift) therefore fails loudly until it is re-anchored or redrawn.

Re-anchoring. When the drawn line itself is still in the file, unchanged, and only the
neighbouring line that made the old text unique has changed, the row keeps its line, rank and
fault: the old and new text take another neighbouring line (the static check confirms that the
changed line is still the drawn one), and the ``how`` column says so. Any other drift is a
redraw.

Redraw of a drifted row. The draw is never repeated with another source. The row is replaced by
the next line of the recorded draw order after the highest rank in use (43 today) that is of
the row's class, has a meaningful run-time fault, and whose text occurs exactly once in the
current tree; lines passed over stay passed over, and each recorded line is used at most once.
Its fault is chosen on the line before any run, its check is the cheapest that reaches it (as
below), and it is run; the row keeps its id, takes the new rank, and its ``how`` column starts
with ``redrawn: replaces rank <r> (<file>: the line was removed or changed)``. The test plan's
table says the same. The 37 unused recorded lines are enough for the foreseeable drift; should
they run out, a new draw of the current tree with a new recorded seed replaces the whole table,
and the documents say so.

Base check. A mutant's kill means something only if its check passes on the unmutated tree. A
mutant therefore runs only after its base check has passed: the tree's own ``test-<check>`` in
the same make (``mutant-<id>`` depends on it), or, for a check whose sources follow ``CFG``
(``decoder``, ``csr``, ``mmu_pmp``: ``MUTANT_CFG_CHECKS``) when that make's ``CFG`` is not the
row's, the check in an unmutated copy with the row's configuration
(``mutant-base-<check>-<cfg>``, in ``$(BUILD_DIR)/mutants/base-<check>-<cfg>``). A mutant
whose base has not passed is not run and fails. An eqy row has no base.

One mutant (``make mutant-<id>``, ``wk_mutant.sh run``): the tracked and new files of the
repository are copied into ``$(BUILD_DIR)/mutants/<id>/``, the old text is replaced there, and
``make test-<check> CFG=<cfg> BUILD_DIR=build`` runs in the copy with the copy's own build folder
(a make of its own: nothing of the calling make's command line passes to it); the copy links
the Spike installation of ``$(BUILD_DIR)`` (the PyPI package) instead of installing its own.
Only what that check needs is built: its unit testbench, or for a top-level check the
co-simulation library, the program and the testbench of that one configuration. The mutant is
killed, and ``mutant-<id>`` passes, only when the check fails at run time: a self-check, a
reference-model or scoreboard mismatch, an assertion, or the testbench's cycle watchdog. A
build error, a failed prerequisite (such as the top-level testbench build), no testbench built
in the run, a missing file, a check that passes, or the wall-clock limit is no kill and fails
``mutant-<id>``. An eqy row runs eqy in the copy instead (the tree's file in ``gold/``) and
passes when every partition is proved equivalent. The last line of the mutant's log
(``$(BUILD_DIR)/mutant-<id>/mutant-<id>.log``) is ``RESULT <id> <killed|proved|survived|no-kill>
<seconds> s: <message>``.

Time bound. A mutant's run is bounded by its testbench's cycle watchdog, in simulated cycles;
every check of the table has one and it fails the run:

==================================== ===============================================================
check                                what bounds the run and fails it
==================================== ===============================================================
``dcache_sensor``                    a limit of core cycles, and a limit per walker op on its
                                     result (``$fatal``)
``lsu_sensor``, ``muldiv_sensor``    a limit of simulated time, 20 ms and 2 ms (``$fatal``)
``top_sensor_mmu_tlb_events``        ``+max_cycles`` (2,000,000 core cycles) and ``+max_idle``
                                     (20,000 cycles without a retirement) (``$fatal``)
``fpu_sensor``                       at most 2,000,000 cycles of traffic and 200 of drain; a
                                     result never delivered fails (``$fatal``)
``rename_sensor``                    phases of fixed length and a drain limit (``$fatal`` on the
                                     error); ready and dispatch compared with the model every cycle
``csr``                              ``+cycles`` (1,000,000); too little progress fails (``$fatal``)
``btbpf_sensor``, ``bpu_sensor``     phases of fixed length, every output compared with the cycle
                                     model every cycle; a directed phase that does not end in time
                                     is an error (``$fatal``)
``ifu_fetch_sensor``                 phases of fixed length; too little traffic or rate fails
                                     (``$fatal``)
``common_ram``, ``common_clk``       a fixed number of cycles, every response compared in its
                                     cycle (``$fatal`` on any error)
``freelist_sensor``                  directed trials of a few cycles each (``$fatal`` on any error)
``dc_pf_sensor``                     a bounded wait for each expected offer and a limit of
                                     simulated time (``$fatal``)
``mmu_pmp``, ``decoder``             no clocked wait: a fixed number of checks (``$fatal``)
==================================== ===============================================================

The wall-clock limit (``MUTANT_TIMEOUT``, 3600 s per check) is only a safety net and is no
kill; no mutant here comes near it.

The configuration is the smallest that has the line: sensor-gateway for every mutant here (no
drawn line is only in edge-application's generate branches). The check is the cheapest that
reaches the line: a unit test where one reaches it, a top-level test on sensor-gateway only
where none does. ``ifu_fetch`` and ``muldiv`` build and run both configurations in one check;
their mutants run ``test-ifu_fetch_sensor`` and ``test-muldiv_sensor``, the same build and run
as the sensor-gateway half (defined in ``mutants.mk``, not part of ``make test``), with the
whole check as their base.

Cost. Every Verilator build goes through ccache (``OBJCACHE=ccache`` for Verilator's generated
makefiles, also for the copy's co-simulation library; the cache in ``$(BUILD_DIR)/ccache``, so
CI works with an empty HOME; ``CCACHE_BASEDIR`` is the build folder and ``CCACHE_NOHASHDIR``
is set, so a copy's compile in ``$(BUILD_DIR)/mutants/<id>/build/<check>/obj`` finds the
objects of the base check's compile in ``$(BUILD_DIR)/<check>/obj``; ``mutants.mk`` sets these
when ccache is on PATH, and ``.ci/run`` installs the Debian package). A unit-test mutant's
copy then compiles only the C++ that its changed line changes (mutant 9, ``fpu_sensor``: 25 s
of CPU in all, against 94 s for the tree's build and run of the check). A top-level mutant's
line changes the root header that every generated file includes through the precompiled
header, so none of its compiles comes from the cache (mutant 24 with the tree's flags): its copy
builds the testbench without line and branch coverage (no coverage check reads a copy; the
covergroups stay) and with the per-cycle code at ``-O0`` (``MUTANT_TOP_OPT`` in
``wk_mutant.sh``; its one program runs for seconds), Build flow below. The two top-level
mutants (15 and 24) run one at a time (a lock), after the tree's own sensor-gateway testbench
build.
Measured on this machine (8 cores shared with other builds; load average 25 to 55 throughout):
``make -k -j8 mutants`` from a build folder holding only Spike, with an empty compiler cache,
ran 2 h 07 min (wall clock; 4,900 s of CPU time in its processes, 64 % of one core on average
under that load), base checks included. Per mutant (``RESULT`` lines, the test plan's table): a
unit-test mutant 13 to 1,584 s, the proof of 23 132 s, the top-level mutants 609 s (15) and
1,796 s (24, after waiting 607 s for 15's lock); 16,886 s over the 30 results. ccache answered
56 % of all compiles in that build folder (the run and the single runs after it), the cold first
compile of every base check included. Not measured: ``.ci/run`` as a whole with ``mutants`` on
an idle machine. From the CPU time, ``make mutants`` alone needs at least 41 minutes on two idle
cores; on eight, its longest chain is the sensor-gateway top-level testbench build, its test and
the two top-level mutants one after the other. Whether the whole CI then meets its aim of half
an hour on eight cores and ends under 120 minutes on two is not shown by these runs.

Running
-------

``make BUILD_DIR=<dir> test-<name>`` runs one test (``dv/tests/test.mk`` lists them; the first
run creates ``<dir>/venv`` with Spike and builds the co-simulation library). A top-level test
is ``top_<edge|sensor>_<program>`` plus ``axi_stress_ldst``, ``axi_stress_mem``,
``axi_slow_err``, ``reset_traffic`` and ``spike_xcheck``. A test's retire log and Spike log are
in ``<dir>/top_<cfg>_<test>/``. Plusargs: ``+elf``, ``+seed``, ``+isa``, ``+axi_profile`` and
the single AXI knobs, ``+axi_slverr``, ``+axi_decerr``, ``+axi_wr_slverr``,
``+axi_wr_decerr``, ``+axi_errb_lag``, ``+reset_at``, ``+max_cycles``,
``+max_idle``, ``+time_div``, ``+qch_req_at``, ``+qch_hold``, ``+qch_timeout``,
``+retire_log``, ``+spike_log``, ``+allow_bus_error``, the JTAG agent's ``+jtag_tck_ns``
(the debug programs run at 20, within the DTM's idle count, and ``WK_DBG_TCK_SDC`` at 50, the
SDC's fastest TCK), ``+jtag_phase_ns``, ``+jtag_jitter_pct``; coverage data file:
``+verilator+coverage+file+<file>`` (see Coverage below).

The FPU unit test (``dv/unit/fpu``, ``make test-fpu``, ``make test-fpu_sensor``) uses the same
venv: its DPI-C reference is compiled against the SoftFloat headers of the Spike package and
linked with the package's ``libriscv.so``, which contains SoftFloat (``doc/testplan.rst``, FPU
unit test).

The MMU unit test (``dv/unit/mmu``, ``make test-mmu_edge``, ``make test-mmu_sensor``) needs no
Spike: its reference model is the testbench's own (``doc/mmu.rst``, Unit testbench). Plusargs:
``+phases`` and ``+requests`` (random phases and requests in all), ``+trace_from`` and
``+trace_to`` (cycles whose lookups, PTE reads, D-cache walker-port results, fences and PTE
rewrites are printed). Its result lines: ``COVER`` (each coverage counter, the D-cache outcomes
by op, walker and ``menvcfg.ADUE`` phase among them; a zero fails the test), ``COUNT`` (D-cache
ops, A/D updates and updated PTEs checked), ``FIGURE`` (walk latency and hit rates) and the
final ``tb_mmu: PASS`` or ``FAIL`` with the error and coverage-hole counts.

Build flow
----------

Every testbench is a Verilator build; the flags are the Makefile's ``VERILATOR_SIM_FLAGS``
(and ``VERILATOR_TB_FLAGS`` for a unit testbench, one ``--binary`` call that also runs the C++
build) and ``WK_VLT_TB_TOP`` in ``dv/tests/test.mk`` for the two top-level builds. One
top-level build per configuration, instrumented for line, branch and covergroup coverage,
serves every top-level program (the ELF is loaded at run time, ``+elf``) and the coverage check.

* Split C++: ``--output-split 10000`` (statements per C++ file), ``--output-split-cfuncs 2000``
  (statements per function) and ``--output-groups 0``. Without the last, Verilator 5.052
  concatenates its files into as many compile units as build jobs (``-j 2`` gave two units of
  the code that runs every cycle and two of the code that runs once); with line coverage one
  such unit of edge-application compiled for over 39 minutes. Now each file is its own
  compile: the coverage builds have 231 (sensor-gateway) and 324 (edge-application) C++ files,
  and no compile takes more than 18 s of CPU (the largest, about 4 MB each, register the
  coverage points).
* Parallel C++ compile: a top-level build runs Verilator without ``--build`` (``--cc --exe
  --main``) and then the generated makefile through ``$(MAKE)``, so its compiles take make's
  job slots: under ``make -jN`` (``.ci/run`` uses one job per processor) at most N compiles run
  across all checks; under ``make`` without ``-j`` it runs ``VERILATOR_JOBS`` (4) of its own. A
  unit testbench compiles with ``-j VERILATOR_JOBS``; a small one is one file (Verilator joins
  files below its split size). As with every recursive make line, ``make -n`` still runs the
  top-level build recipes.
* ccache: when ccache is on PATH the Makefile exports ``OBJCACHE=ccache``, which Verilator's
  generated makefiles put before every compile, so an object whose C++ is unchanged (the RTL
  and testbench of its part unchanged) is reused; ``.ci/run`` installs ccache (Debian package
  ``ccache``). The cache is in the build folder (``CCACHE_DIR``, set in
  ``dv/mutants/mutants.mk``, so that a CI run with an empty ``HOME`` and the mutant copies
  share it); ``.ci/run`` bounds it to 3 GB (``CCACHE_MAXSIZE``).
* Disk: after every check ``dv/run_check.sh`` deletes the generated C++ and the objects of the
  Verilator builds in the check's folder (``obj*``: about 200 MB per unit testbench, 300 MB per
  top-level build); the executables stay, so the top-level builds keep serving their
  programs, and a rebuild takes its objects from ccache. A mutant's copy of the repository and
  its build are deleted after its run, its logs kept (``dv/mutants/wk_mutant.sh``).
  ``WK_KEEP_OBJ=1`` keeps both. Without this a CI run filled its machine's disk 11 minutes in
  (16 GB of build folder on the 8-core machine at the end of a whole run, 6.3 GB of it the
  mutant copies). ``.ci/run`` also drops the downloaded Debian packages and installs Spike
  without pip's cache, and prints the free disk at its start and the build folder's size at
  its end. ``dv/run_check.sh`` records each check's wall and CPU time
  (``results/<check>.time``); ``.ci/run`` prints their sum and the ten largest.
* Top-level mutants (Mutants, above): the copy of a top-level mutant builds the sensor-gateway
  testbench with ``VERILATOR_COV_FLAGS`` empty (no line or branch points; ``--coverage-user``
  stays) and ``VERILATOR_OPT`` set to ``MUTANT_TOP_OPT`` (``OPT_FAST=-O0 OPT_SLOW=-O0
  OPT_GLOBAL=-O1``). Its changed line changes every generated file, so this build is always
  cold: 191 C++ files instead of 247. ``make mutant-24`` (copy, co-simulation library,
  Verilation 55 s, compile, link, the program's run) took 274 s of CPU so, and 604 s with the
  per-cycle code at ``-O1`` (no line coverage either), measured with ``make -j2`` on the
  shared machine. The unit testbenches keep ``-O1``: ``bpu_sensor`` took 161 s of CPU at
  ``-O1`` (its run 6 s) and 187 s at ``-O0`` (its run 21 s), each compiled from scratch.
* Optimization by file kind (``VERILATOR_OPT``, passed to the generated makefile):
  ``OPT_FAST=-O1`` for the code that runs every cycle (evaluation, coverage counters),
  ``OPT_SLOW=-O0`` for the code that runs once (construction, initial and settle blocks, the
  registration of the coverage points: the largest files), ``OPT_GLOBAL=-O1`` for Verilator's
  run-time library. Measured on the largest files of the sensor-gateway coverage build, each
  compiled alone without the precompiled header: a 1.5 MB per-cycle file took 6.8 s of CPU
  at ``-O1``, 8.5 s at ``-Os`` (Verilator's default) and 9.9 s at ``-O2``; the 4.3 MB
  coverage-registration file took 16 s at ``-O0`` (in the build) and had not finished after
  192 s of CPU at ``-O1`` (stopped).

Build times of the top-level testbench (the build folder's ``tb_<cfg>`` check: Verilation and
C++ build), each from an empty ccache unless marked, with ``make -j8`` on the shared 8-core
machine at the load average given (other builds ran meanwhile, so the wall times are inflated;
the CPU time, user and system of Verilator and every compile, is the better guide). Before:
the flow without the split, grouping and optimization settings above (``--binary -j 2``, four
compile units, ``OPT_FAST=-Os``); covergroups only means ``--coverage-user`` without
``--coverage-line``.

================ ======= ============================= ======== ======== ===========
configuration    flow    coverage                      wall (s) CPU (s)  load
================ ======= ============================= ======== ======== ===========
sensor-gateway   before  covergroups only              1,022    619      25 to 30
sensor-gateway   after   covergroups only              700      430      43 to 46
sensor-gateway   after   line, branch and covergroups  606      587      30 to 38
sensor-gateway   after   the same, ccache filled       163      77       about 50
edge-application before  covergroups only              2,741    --       25 to 40
edge-application before  line, branch and covergroups  > 3,600  --       25 to 40
edge-application after   covergroups only              863      627      44 to 55
edge-application after   line, branch and covergroups  1,162    902      35 to 38
================ ======= ============================= ======== ======== ===========

The two edge-application "before" rows are the earlier measurements of this document (the
second stopped by the check's time limit, one of its four compile units still running); the
sensor-gateway "before" build with line coverage was not measured. Verilation alone takes 60 s
(sensor-gateway) and 90 s (edge-application) of CPU; with the ccache filled the rest is the
link and the precompiled headers' hits (239 of 239 compiles were ccache hits).

Run time of the instrumented build, CPU time of the simulator (``- Verilator: cpu``) on the
same seeds, measured one after the other: ``isa_alu`` 0.35 s without line coverage and 1.01 s
with it on sensor-gateway, 0.68 s and 1.73 s on edge-application (about 0.7 to 1 s is the
registration and the write of the coverage points at the end); ``rand_mix_1`` 3.21 s and 4.86 s
(sensor-gateway), 7.16 s and 10.26 s (edge-application): the instrumentation adds about half
to the simulation itself. That is affordable for every run, so one instrumented build per
configuration serves all programs; there is no second, uninstrumented build.

CI time
-------

``.ci/run`` builds Spike and the co-simulation library first (``make cosim``), then runs ``make
-k -j<processors> lint test elab formal coverage`` and the summary. The co-simulation library
comes first because make, finding a prerequisite of a target still being built, goes on with
every later target before it returns: in a first attempt the two top-level builds waited
behind Spike's installation and had not started 14 minutes into the run, while unit tests took
every job slot; that attempt was stopped. ``make test`` lists the two top-level builds before the tests,
so that they, the longest, start at once.

Measured: ``.ci/run`` with every target (``make -k -j8 lint test elab formal coverage mutants``)
on a clean clone of the tree at commit 074ddb0 (``git clone``, ``HOME`` an empty folder, so an
empty ccache and Spike installed anew), on this 8-core, 23 GB machine with no other build
running (load average 2 to 14): 31 min 25 s from the start of ``.ci/run`` to its closing line,
of which 1,882 s for the make command (``make: ... s since the start`` in its log); 254 checks,
245 passed, 9 failed. Of the nine, the format check (one bind file not formatted) and five
sensor-gateway programs (an LQ checker bound on the ungated clock) failed on faults of that
tree's checkers, fixed in the next commits and rerun alone on the final tree (format check and
the five programs pass); ``top_edge_perf_region`` and ``top_edge_perf_stream_fast`` are listed
figure misses; ``coverage`` failed on two stale whole-file exclusions (``wk_pmu.sv`` has points
now, ``wk_bpu_l3.sv`` had none), and with those two entries fixed the judge passes on that
run's data (below). The 30 mutants and their base checks ran inside those 31 minutes, beside
the tests. Two processors: not measured; the run used 10,634 s of CPU (user 9,750 s, system
884 s, ``/usr/bin/time``), so two processors need at least 89 minutes, under the 120-minute
limit if the jobs keep both busy; the serial parts (lint's Verilations, the coverage judge at
the end) make the real figure longer by an amount not measured.

The earlier, unfinished measurement:

Measured: ``.ci/run`` on a clean clone of the tree (``git clone``, ``HOME`` an empty folder, so
an empty ccache), started at 19:21 on the shared 8-core, 23 GB machine, ``make -j8``. The load
average was 20 to 39 throughout (other sessions' synthesis, layout and builds), memory was
full (20 to 21 of 23 GB in use by the other jobs, the layout runs alone 8 GB), and the kernel's
out-of-memory killer stopped the Verilation of the edge-application top-level build 11 minutes
in (exit status 137). That build was started again by hand with ``make -j2`` in the same build
folder, as the two-job measurement of it; it had compiled 100 of its 332 files after 22 minutes.
The run was stopped 39 minutes in, unfinished: lint done (5 checks, 452 s to the last), 15 of
the 36 unit tests done (the longest ``bpu_sensor`` 2,005 s, ``bpu_smoke`` 1,589 s, ``btbpf``
948 s, ``alu_bru`` 786 s of wall time), the sensor-gateway top-level build still compiling;
its whole process tree had used 2,440 s of CPU, about one of the eight processors on average.
So no CI wall time is known, and the target of 45 minutes is neither shown met nor missed by
it.

What is known of the parts, from the measurements above: the two top-level builds take 1,489 s
of CPU (587 and 902) from a cold ccache, the largest unit testbench (``bpu``) 333 s of CPU for
its build and run (it took over 50 minutes of wall time in the old flow on this machine, with
its C++ in four compile units), a top-level program 1 to 30 s of CPU. Two processors: not
measured; they need at least half of the whole run's CPU time, which this run, unfinished,
does not give.

Coverage
--------

``make coverage`` is the check ``coverage`` (``dv/coverage/coverage.mk``): it runs every test
(it depends on each ``test-<name>``, so it alone runs the tests), then judges the line and
branch coverage of ``rtl/`` and the covergroup bins with ``dv/coverage/wk_cov_report.py``. The
test plan's rules and figures are in ``testplan.rst``, Coverage.

*Collection.* Every testbench build is Verilated with ``--coverage-line`` (the Makefile's
``VERILATOR_COV_FLAGS``), and those with covergroups also with ``--coverage-user`` (the LSU and
MMU unit tests and the two top-level builds): one build per testbench, the same build that the
test runs, so the two top-level builds (one per configuration) serve every top-level program
and the coverage check alike (Build flow, above, gives their cost). The line and branch figures
therefore cover every file that a unit test or the core elaborates. The configuration file
``dv/coverage/wk_cov.vlt`` turns coverage off for every file under ``dv/``, so line and branch
points are placed in the RTL only; covergroup bins are kept. Every run writes its own data
file into its check folder: ``<dir>/<check>/coverage.dat``, or ``coverage_<run>.dat`` for a
check of several runs (``alu_bru``, ``muldiv``, ``decoder``, ``ifu_fetch``: one per
configuration or build). A check removes its old data files first; a run that ends in an
error writes none.

*Points.* Verilator's data file holds one record per point and instance, its keys separated
by ``\x01`` and ``\x02``: ``f`` file, ``l`` line, ``n`` column, ``t`` type, ``o`` kind,
``S`` the source lines the point counts, ``h`` hierarchy (for a bin: covergroup, coverpoint
and bin). Type ``line`` is a statement block (kind ``block``) or one arm of an if/else chain
or a case (``if``, ``elsif``, ``else``, ``case``); type ``branch`` is an if without an else
(``if`` and the implicit ``else``, which has no lines) or an arm of ``?:`` (``cond_then``,
``cond_else``); type ``covergroup`` is a bin. The report counts:

* lines: each source line of ``rtl/`` named in the ``S`` key of a line or branch point; a
  line is hit if a point that counts it was hit;
* branches: each decision outcome, that is every point of kind ``if``, ``elsif``, ``else``,
  ``case``, ``cond_then`` or ``cond_else`` in ``rtl/``;
* cover points: every covergroup bin, named ``<file>:<covergroup>.<coverpoint>.<bin>``.

Verilator places line points in procedural blocks (``always_ff``, ``always_comb``, functions,
tasks); a continuous assignment has none unless it holds a ``?:``, whose arms are branch
points. So the line figure measures the procedural logic, and the branch figure also the
selections of the continuous assignments.

*Merging.* ``verilator_coverage --write`` merges the data files of all checks into
``<dir>/coverage/merged.dat`` (also written as lcov ``merged.info``). The report then merges
points by source location (file, line, column, kind), over instances, tests and the two
configurations: a point counts once, and is hit if any run of either configuration hit it.
Both configurations compile the same files, so the union judges the source; a line that only
one configuration elaborates (a parameter's other branch) is counted once and is hit if that
configuration's runs hit it. Code that no build elaborates has no point and is not counted.

*Exclusions.* ``dv/coverage/wk_cov_exclude.txt``: a line range of a file under ``rtl/`` (its
line and branch points), a whole file under ``rtl/`` that has no point at all, or one bin, each
with its reason. Only what no test of either configuration can reach belongs there. An entry
that matches no point fails the check (stale), and so does an entry whose points a run reached
or a whole-file entry for a file that has points.

*Judgement.* The check fails when lines or branches, in total after the exclusions, are below
90 % (the requirements' figure), when a file under ``rtl/`` has no point in the data (no run
elaborated it, or it holds no procedural code and no ``?:``) and is not excluded as a whole
with its reason, when a bin was never hit, when a covergroup that the test plan names
(``dv/...sv:cg_...`` in a ``testplan*.rst``) has no bin in the data, when a check that passed
left no data file, or when there is no data. A check that failed and left no data is listed
(``NOTE``); its own failure is counted by that check. The log
(``<dir>/coverage/coverage.log``) gives lines and branches per unit folder of ``rtl/`` and in
total, the largest uncovered areas (file and line range), the bins per covergroup and every
file of ``rtl/`` with its line and branch figures or its exclusion (also in
``<dir>/coverage/files.txt``); ``<dir>/coverage/uncovered.txt`` lists every uncovered line
range and branch point.
``make coverage-top`` still lists the covergroup bins of the top-level runs alone.

*Cost.* Measured on a shared machine at a load average of 25 to 40 on 8 cores (wall times are
inflated by the load; CPU times are the better guide). ``alu_bru`` (edge-application build):
Verilation and C++ build 24.6 s user CPU without coverage, 30.9 s with it (+26 %, wall 92.6 s
and 108.9 s); its run 0.42 s and 0.49 s CPU. The top-level builds and runs: Build flow, above.

