Test plan: JTAG debug transport and Debug Module
================================================

The unit test ``tb_dbg`` (``dv/unit/dbg``) runs ``wk_dbg_dtm`` and ``wk_dbg_dm`` connected as
``wk_core`` connects them. The testbench plays everything around them: a JTAG debugger (the
JTAG agent), the hart (a model that executes from the DM's window as the core does in debug
mode) and the bus interface's system-bus port (a slave memory with error windows, reset with
the bus domain). ``rst_win_ni``, the bus domain's reset, has a driver of its own, changed at
core clock edges as the bus domain's reset generator changes it. Expected
values come from a transaction-level reference model of the DM written from the RISC-V
External Debug Support specification (version 1.0) and ``doc/debug.rst``, and from the hart
model's own interpreter, never from the design.

.. contents::
   :local:

Running
-------

============================ ========================= ===============================
make target                  configuration             seed
============================ ========================= ===============================
``test-dbg``                 edge-application          81
``test-dbg_sensor``          sensor-gateway            82
``test-jtag_agent``          none (agent self-test)    71
============================ ========================= ===============================

The DM and the DTM are the same in both configurations (only ``DBG_IDCODE`` and the
configuration package come from each); both runs are kept so that each configuration's
package is elaborated with them. Each prints ``PASS`` or fails with a non-zero exit when a
reference check, an assertion or the watchdog fails; then the covergroup bins are listed from
the run's coverage file (``dv/coverage/wk_cov_report.py``). Line coverage of the RTL as every
unit test (``VERILATOR_COV_FLAGS``).

Structure
---------

================================= ===========================================================
file                              role
================================= ===========================================================
``dv/agents/wk_jtag_agent.sv``    JTAG debugger bus-functional model (doc/testbench.rst)
``tb_jtag_agent.sv``              the agent's self-test against a behavioural TAP and DTM
``tb_dbg.sv``                     clocks, resets, the design, the port monitors, the DTM check
``dbg_tb_tests.svh``              directed tests and the random DMI sequence, four passes
``dbg_tb_pkg.sv``                 register map, address maps, ``dbg_iss`` (RV64 interpreter)
``dbg_tb_model_pkg.sv``           the DM reference model (hypotheses, events, checks)
``dbg_tb_hart.sv``                hart model on the window ports
``dbg_tb_sba.sv``                 system-bus slave
``dbg_tb_cov.sv``                 covergroups
================================= ===========================================================

Checks
------

* DTM, end to end: every access of the agent must reach the DM's DMI port exactly once (op,
  address, data), and the agent must capture the answer the DM gave (read data, status 0);
  a request refused as busy must never reach the DM. The agent checks TDO_EN against its own
  TAP state machine at every rising TCK edge and that TDO changes only while TCK is low;
  IDCODE, the IR capture (``00001``), BYPASS (any other code), DTMCS (version 1, abits 7,
  idle not 0).
* DM, by the reference model: every DMI answer (register values and ``DMI_RSP_OK``, writes
  answer 0); every value the hart reads from the window (WHERETO, program buffer, impebreak,
  data0-1, FLAGS go and resume); every system-bus request (address, size, direction, written
  bytes) and the data that comes back; the hart-control outputs (``dmactive``, ``ndmreset``,
  the hart reset, ``resethaltreq``, ``haltreq``) in every cycle between events.
* Abstract commands end to end: at the ``ebreak`` or exception that ends an abstract program
  or program buffer, the hart model's GPRs, FPRs, ``dpc``, ``dcsr``, ``mstatus`` (FS aside),
  ``mscratch``, ``mepc``, ``mcause``, ``mtvec``, ``fcsr`` and its RAM must equal the model's
  copy of the hart after the transfer and the program buffer (run by ``dbg_iss`` on the
  model's copy); data0-1 must hold what the model predicts; the outcome (``ebreak`` or
  exception) must match. At ``dret`` the registers and the resume PC (``dpc``) must match.
  The directed tests compare each register read and written with the hart model's register.
* Hart side of the window protocol: the four beats of a line read critical first and
  wrapping, each once, ``last`` on the fourth, the MSHR index echoed; no exception inside the
  debug ROM.
* Resets (``wk_dbg_dm_sva``, also at the top level): the hart-control outputs, ``ndmreset``,
  ``dmactive`` and the SBA request valid change only in the time step of a rising core clock
  edge; so do the window ports' valid and ready, except at their requester's own reset; the
  window answers every access taken, across a DM reset too.
* A system-bus access lost at a reset of the bus domain (``t_sba_bus_reset``): while
  ``rst_win_ni`` is low the slave is not ready and drops the answer it owes, as the bus
  interface and the interconnect forget an access at their reset. The model expects the DM to
  end every access it holds (granted, requested, or started by a DMI write while
  ``rst_win_ni`` is low): ``sbbusy`` low and ``sberror`` 7 for a DMI access taken 8 core cycles
  after the first edge that samples ``rst_win_ni`` low, no request granted afterwards, no
  answer expected, and the next access after ``sberror`` is cleared working as usual.

Ordering of events. The specification does not fix in which cycle a DMI access takes effect
relative to a hart write or a bus response that arrive a few cycles apart. The model keeps
both orders (hypotheses) for a DMI request within 3 core cycles of hart or bus events, drops
each hypothesis that an observation contradicts and fails when none is left; equal
hypotheses merge. The hart model leaves at least 7 cycles between two window accesses, so at
most one falls near a DMI request. Verilator simulates two states, so what the model does
not know (a window word that holds nothing, ``resumeack`` after the DM's reset, ``sbaddress1``
above bit 55) is masked out of the comparison explicitly.

Tests
-----

Four passes (``run_all``): TCK 37 ns against a 2.5 ns core clock (ratio 14.8) with every
test and the DTM reset cases; the fastest TCK the SDC states, 50 ns with 10 % jitter (ratio
20); TCK 20 ns with 5 % jitter (ratio 8, faster than the SDC states: the DTM answers busy more
often and the agent retries); TCK 20 ns against a 10 ns core clock (ratio 2) with every
test. Then ``t_sba_bus_reset`` once, at TCK 37 ns and a 2.5 ns core clock; it prints the
count of errors before it.

====================== ======================================================================
test                   what it does
====================== ======================================================================
``t_examine``          TRST and TMS reset, IDCODE, IR capture, BYPASS, DTMCS, every register
                       read, ``hartsel`` all ones (20 bits read back, nonexistent), other
                       addresses read 0
``t_halt_resume``      halt request (``dcsr.cause`` 3), resume and ``resumeack``, ``resumereq``
                       together with ``haltreq`` not taken, ``haltreq`` kept through the halt,
                       ``resumereq`` while running
``t_regs``             every GPR and FPR read and written at 32 and 64 bits (x0 ignored, 32-bit
                       GPR writes sign-extended, FPR writes NaN-boxed), sixteen CSRs read at both
                       sizes and seven written, ``dpc`` and ``dcsr``, a CSR that does not exist
                       and a read-only one (``cmderr`` 3)
``t_cmderr``           quick access and access memory, aarsize 1 and 4, aarpostincrement, regno
                       0x1040 and 0xC000 (``cmderr`` 2), commands ignored while ``cmderr`` is
                       set, write-1-to-clear per bit, a command with neither transfer nor
                       postexec, a command while running (``cmderr`` 4)
``t_busy``             a program buffer counting down 5000: ``busy``, every access that sets
                       ``cmderr`` 1 (data read and write, command, abstractauto, progbuf,
                       abstractcs) and none of them taking effect, ``resumereq`` ignored
``t_progbuf``          program buffers with loads and stores of every size to the hart's RAM,
                       CSR access, compressed instructions, fence, fence.i, wfi, jumps, FP loads,
                       stores and moves, transfer then postexec; access fault, illegal
                       instruction and ecall (``cmderr`` 3, the registers before the fault
                       kept); an ``ebreak`` in the middle; data0-1 through the window; eight
                       words ended by the impebreak
``t_autoexec``         autoexecdata streaming writes and reads through data0, autoexecprogbuf
``t_sba``              every size written and read back (``sbreadonaddr``), autoincrement with
                       ``sbreadondata``, 64-bit autoincremented writes, DECERR (``sberror`` 2),
                       SLVERR (7), misaligned (3), 128-bit (4), accesses ignored while
                       ``sberror``, ``sbbusyerror`` with a slow slave, write-1-to-clear
``t_reset``            ``ndmreset`` (``ndmresetpending``, unavailable, ``havereset``,
                       ``ackhavereset``), ``hartreset``, ``setresethaltreq`` (halt before the
                       first instruction, cause 5, ``dpc`` the reset PC), clear winning over set,
                       a hart reset during a command (``cmderr`` 4)
``t_dmi_busy``         a 400 ns core clock and no Run-Test/Idle cycles: busy answers,
                       ``dmireset`` and capture again without repeating the access; raw scans:
                       busy right after an update,
                       sticky, a request refused while sticky never reaching the DM,
                       ``dmistat`` 3, the answer after ``dmireset``
``t_hardreset``        ``dmihardreset`` with a read outstanding (core clock 3 us): the answer is
                       dropped, the last answer cleared, the next read correct
``t_trst``             TRST with a read outstanding, then TRST at a random time inside a scan;
                       the next accesses correct, no stale answer
``t_dm_reset``         ``rst_dm_ni`` with a read outstanding: ``dmihardreset`` recovers the DTM,
                       the DM reads its reset values
``t_sba_inactive``     ``dmactive`` 0, in the first pass, twice: after a write of 1 then 0 with
                       the hart halted and the system bus registers loaded, and from the DM's
                       reset with the hart running. Writes of ``sbcs`` (``sbreadonaddr``,
                       ``sbreadondata``, ``sbaccess`` 2 and 3, ``sbautoincrement``),
                       ``sbaddress0``-``1`` and ``sbdata0``-``1`` and reads of ``sbdata0``: no
                       system-bus request valid and no request to the hart during each access
                       and in the 50 core cycles after it; ``sbcs``
                       reads its reset value (``sbversion`` 1, ``sbaccess`` 2, ``sbasize`` 56,
                       ``sbaccess8``-``64``; ``sbbusy`` 0), the other system bus registers 0;
                       an abstract register read and a write with postexec start nothing
                       (``busy`` 0, ``cmderr`` 0, no hart model command, the halted hart's
                       ``s1`` unchanged). Then ``dmactive`` 1: a 32-bit write and a read of the
                       same address complete with the slave's data
``t_xing_skew``        reset skew in the DMI crossings (a harness in ``tb_dbg`` holds a
                       crossing's read-pointer registers 1.3 clock periods after the rest of its
                       read side has cleared): TRST with the crossings empty at a pointer other
                       than 0 and a core clock edge in the skew, the DM must take no request;
                       ``rst_dm_ni`` with a TCK edge in the skew, the TCK side must see no
                       answer
``t_dm_reset_parked``  ``rst_dm_ni`` at a random phase of the core clock,
                       20 cycles, with the hart parked, ``haltreq`` set and a window device
                       access (then a line read) in flight: every window access answered (else
                       the test stops), every DM output into another reset domain changing only at
                       a core clock edge (``wk_dbg_dm_sva``); then ``dmactive``, the hart seen
                       halted, a register read equal to the hart model's, resume
``t_random``           400, 300, 150 and 250 random DMI accesses (weighted: halt, resume, ack,
                       status reads, commands of every class and size with random transfer,
                       write and postexec, unsupported commands, data, program buffer words from
                       a menu of instructions, abstractauto, system-bus configuration, addresses
                       in memory and both error windows, data, hart reset with and without the
                       reset-halt request, ``ndmreset``, any address), checked by the model only
``t_sba_bus_reset``    ``rst_win_ni`` low for 4 to 20 core cycles (8 to 20 in the third case)
                       while the DM holds a 64-bit access, read and write, twice each, once
                       with the core's reset falling and rising with it: granted with its
                       answer owed (slave latency 2,000 cycles), requested with the slave
                       holding ready low, and started by a DMI write taken while
                       ``rst_win_ni`` is low. A read of ``sbcs`` waits at the DM's DMI port
                       (``dmi_hold`` in ``tb_dbg``) and is taken 8 cycles after the first edge
                       that samples ``rst_win_ni`` low: ``sbbusy`` 0, ``sberror`` 7; no
                       request granted in the 50 cycles after the reset; the slave dropped the
                       owed answer; after ``sberror`` is cleared, a write and a read of the
                       same address complete with the slave's data
====================== ======================================================================

Model of the specification
--------------------------

The reference model covers: ``dmcontrol`` (every field, the per-hart fields acting only with
``hartsel`` 0, ``dmactive`` 0 holding the DM in reset and a write changing only ``dmactive``
then), ``dmstatus`` (every field: version 3, authenticated, impebreak, hasresethaltreq, halted,
running, unavailable, nonexistent, resumeack, havereset, ``ndmresetpending``), ``hartinfo``,
``haltsum0``, ``abstractcs`` (busy, cmderr and its rules, datacount, progbufsize),
``command`` (Access Register with every check of ``doc/debug.rst`` in its order, transfer,
write, postexec, the WHERETO jump), ``abstractauto`` (both fields, autoexec of the kept
command), data0-1, progbuf0-7, ``authdata``, other addresses; system bus access (``sbcs``
every field, ``sbaddress0``-``1``, ``sbdata0``-``1``, sizes 8 to 64 bits, 128 unsupported,
alignment, DECERR and SLVERR, busy error, read on address and on data, autoincrement only
after success, zero-extended read data, the access on the bus keeping its settings,
a result dropped after ``dmactive`` falls, an access lost at a reset of the bus domain ended
with ``sberror`` 7 and no answer); the window protocol (HALTED, GOING, RESUMING,
EXCEPTION, a command done only on a HALTED after its GOING, the go and resume flags); hart
reset (halted cleared, ``havereset``, a busy command ending with ``cmderr`` 4), ``ndmreset``
and ``hartreset`` to the hart reset output, ``resethaltreq``.

Not modelled: hart arrays and ``hasel`` (absent), authentication (absent), Quick Access and
Access Memory beyond ``cmderr`` 2, the abstract program's exact words (checked by their
effect on the hart instead), the debug ROM's words (the hart model runs them), the window's
offsets that hold nothing, triggers and single step (the core's; top-level tests).

Choices where ``doc/debug.rst`` is silent
-----------------------------------------

* An exception in an abstract command leaves every GPR and FPR as it was before the command
  (apart from program buffer instructions retired before the fault), except the CSR-write case
  that ``doc/debug.rst`` describes (``s0`` holds the written value). A debugger caches
  registers; any other clobbered register fails.
* A hart reset clears the resume flag: a resume request pending when the hart is reset is
  dropped, so a hart halted again by the reset-halt request stays halted.
* After ``dmactive`` falls while the hart is parked, ``halted`` and ``resumeack`` are unknown
  (not checked) until the park loop's next HALTED write.
* ``sbaddress1`` bits 31 to 24 (above ``sbasize`` 56) are not checked; addresses above bit 55
  are not used.
* A command to a nonexistent hart (``hartsel`` not 0) and an Access Register command with an
  unsupported ``aarsize`` but neither transfer nor postexec are not issued.
* Abstract writes of ``dscratch0`` and ``dscratch1``, ``dcsr``, ``mstatus`` and ``misa``
  are not issued by the random test (the ROM and the abstract programs use the scratch
  registers; the others would change the hart model's mode); abstract reads of ``dscratch0``
  and ``dscratch1`` return the saved ``s0``, as ``doc/debug.rst`` says.
* The hart model holds ``mstatus.FS`` non-zero; FP accesses with FS off are not tested.
* A lost system-bus access: the Debug Module section bounds the end (``sbbusy`` low) only from
  the fall of ``rst_win_ni``. The model gives an access started by a DMI write while
  ``rst_win_ni`` is low the same bound from the cycle the write is taken, and lets an access
  started within 3 cycles after ``rst_win_ni`` is sampled high again be lost or not (the
  synchronizer may still read the reset). Until the bound the model keeps the access and its
  end as two hypotheses. A grant or an answer of a lost access fails, and so does ``sbbusy``
  still set at the bound.

Coverage
--------

=================================================== =========================================
covergroup                                          bins
=================================================== =========================================
``dv/unit/dbg/dbg_tb_cov.sv:cg_dmi``                every register class at the DM's port,
                                                    read and write
``dv/unit/dbg/dbg_tb_cov.sv:cg_cmd``                register class (GPR, FPR, CSR, none,
                                                    unsupported), direction, size, cmderr 0-4
``dv/unit/dbg/dbg_tb_cov.sv:cg_sba``                size by direction, sberror 0, 2, 3, 4, 7
                                                    and the busy error
``dv/unit/dbg/dbg_tb_cov.sv:cg_bus_rst``            access lost at a bus-domain reset:
                                                    granted, waiting, started in the reset,
                                                    by direction (crossed)
``dv/unit/dbg/dbg_tb_cov.sv:cg_hart``               running, halted, unavailable,
                                                    nonexistent (dmstatus)
``dv/unit/dbg/dbg_tb_cov.sv:cg_dtm``                examine, busy retry, sticky busy and
                                                    dmireset, dmihardreset, TRST, DM reset,
                                                    DM reset with the hart parked, TRST and
                                                    DM reset with skew
``dv/unit/dbg/dbg_tb_cov.sv:cg_clk``                TCK to core clock ratio below 4, 4 to
                                                    10, above 10
=================================================== =========================================

Results
-------

A run stops at the first failed check (Verilator's error limit of 1), so an assertion that
fails fails the run.

On this tree ``make test-dbg`` (seed 81) and ``make test-dbg_sensor`` (seed 82) pass, every
test including ``t_sba_bus_reset`` and ``t_sba_inactive``: 4,718 and 4,280 DMI accesses (104
busy answers retried in each), 116 and 129 system-bus requests (4 answers dropped at a bus
reset in each), 243,371 and 245,596 events checked by the model (at most 2 hypotheses at a
time), 76 of 76 covergroup bins hit in each. On a Debug Module whose system bus engine starts
an access without ``dmactive`` (``make test-dbg_sensor``), ``t_sba_inactive`` fails at its
first ``sbdata0`` write with ``dmactive`` 0: the DM issues a 32-bit write to address 0, which
the model reports as an unexpected system-bus request and the test's own check as a request
valid and granted.

Before ``t_sba_bus_reset`` was added, ``make test-dbg`` (seed 81) passed: 4,004 DMI accesses
through the DTM (104 busy answers retried), 54 entries into debug mode, 473 abstract programs
or program buffers ended, 41 resumes, 84 system-bus accesses, 228,337 events checked by the
model with 1,945 reorderings kept as hypotheses (at most 1 at a time); 65 of 65 covergroup
bins hit. The line and branch
figures below and the sensor-gateway run are from the tree before the reset tests and the
DMI crossings' reset handshake (not measured again). Line and branch
coverage of ``rtl/dbg`` in that run (``dv/coverage/wk_cov_report.py --judge`` on its data
file alone): ``wk_dbg_dm_regs`` 100 % / 100 %, ``wk_dbg_dm_abs`` 98.6 % / 98.1 %,
``wk_dbg_dm_sba`` 95.5 % / 91.8 %, ``wk_dbg_dtm`` 96.9 % / 97.6 %, ``wk_dbg_dm_win`` 85.2 % /
74.6 %, ``wk_dbg_tap`` 86.1 % / 70.2 % (Pause and Exit2 states are never entered: the agent
does not pause scans); ``wk_dbg_dm`` has no point of its own (connections only).
``make test-dbg_sensor`` (seed 82, its own random sequence) passes likewise: 4,467 DMI
accesses, 58 entries, 475 command ends, 43 resumes, 96 system-bus accesses, 62 of 62 bins.
The edge-application binary also passed with ``+seed=1001``, ``1002`` and ``1003`` (run by
hand: other hart, slave, TCK phase and random-sequence streams). ``make test-jtag_agent``
passes. A run takes about 2 minutes of simulation and 5 to 10 minutes to build on a loaded
machine (one large generated file: the test sequence is one coroutine). The weaknesses and
gaps are in ``doc/known_issues.rst`` (Weaknesses found by review).
