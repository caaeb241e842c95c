Debug support
=============

Wicklow-CPU implements the RISC-V External Debug Support specification, version 1.0, for one
hart, in both configurations: a JTAG debug transport module (DTM), a Debug Module (DM), debug
mode in the core and Sdtrig triggers. Where version 0.13.2 and 1.0 differ, the core follows
1.0 (``dmstatus.version`` reads 3); the triggers are ``mcontrol6`` triggers (type 6), which
only 1.0 defines. An off-the-shelf debugger that speaks the specification over JTAG halts,
inspects and steps the core.

The shared definitions are in ``rtl/pkg/wk_dbg_pkg.sv``; the units are in ``rtl/dbg/``.

.. contents::
   :local:

Structure and clocks
--------------------

::

   TCK domain              |  core clock, free-running (never gated)
                           |
   JTAG --> wk_dbg_dtm --DMI request--> [wk_cdc_fifo] --> wk_dbg_dm --haltreq, resethaltreq--> hart
            (TAP, DTMCS,   <--DMI response-- [wk_cdc_fifo] <--      <--window accesses (BIU)--- hart
             DMI)          |                                  --SBA requests (BIU)--> AXI
                           |                                  --hart reset, ndmreset-->

* The DTM runs on TCK, reset by ``trst_ni`` and by the TAP's Test-Logic-Reset state. Its DMI
  requests and responses cross to the core clock through two ``wk_cdc_fifo`` (the common
  asynchronous FIFO, Gray pointers through ``wk_sync``, with its reset handshake); nothing
  else crosses. The SDC declares TCK asynchronous to both other clocks (``syn/wk_core.sdc``).
* The DM runs on ``clk_core_i`` before any clock gate, reset only by ``rst_dm_ni`` (a
  power-on reset of its own, asserted and released at core clock edges by a ``wk_rst_gen``).
  It keeps its state across the core's reset; ``dmcontrol.dmactive`` low holds the rest of
  the DM in its reset state. Its window ports are reset with their requester, the bus
  interface; its system bus engine sees that reset only as data and ends an access that the
  bus interface loses at the AXI reset with ``sberror`` 7.
* ``ndmreset`` and ``hartreset`` reset the hart: the DM drives a reset request from a flop
  into the core's reset generator (``wk_rst_gen``) as a synchronous request (its ``clr_i``):
  the core's reset falls at the edge after the flop rises and rises two edges after it falls.
  The bus interface,
  on the AXI reset, finishes what it issued across it (doc/biu.rst). ``ndmreset`` is also an
  output for the SoC's other blocks.

Resets across domains
~~~~~~~~~~~~~~~~~~~~~

Resets meet here from four domains: ``trst_ni`` (TCK domain), the DM's reset (``rst_dm_ni``),
the core's reset (the hart) and the bus reset (the bus interface). A flop of one reset set clears at a slightly
different instant from its neighbours, so a reset's asynchronous assertion must not reach a
register of another reset domain as data: a combinational output of half-cleared flops can
pulse, and a flop that samples a change between clock edges can go metastable. Each place:

===================================== ======================================================
path                                  isolation
===================================== ======================================================
DMI requests, TCK to the DM           ``wk_cdc_fifo`` with ``RST_HANDSHAKE``: ``trst_ni``
                                      clears only the TCK side; the core side sees the TCK
                                      side's request through two flops, empties itself at a
                                      core clock edge and holds ``dmi_req_valid_o`` low
                                      meanwhile. The pointer synchronizers have three
                                      stages, so the request is always seen before any bit
                                      of the cleared pointer.
DMI answers, DM to TCK; ready into    the same handshake in both crossings and both
the DM and the TCK-side DMI state     directions: the DM's reset clears only the core sides,
                                      the TCK side empties itself at TCK edges and holds
                                      its valid and ready low (``rsp_rd_valid``,
                                      ``req_wr_ready`` of the DTM), and ``trst_ni`` never
                                      clears the response crossing's ``wr_ready_o`` into the
                                      DM.
DM outputs into the hart, the bus     the DM's reset is asserted at a clock edge
interface and the SoC (``haltreq``,   (``wk_rst_gen``: ``rst_dm_ni`` through a two-flop
``resethaltreq``, the hart reset,     synchronizer into the synchronous request of a
``ndmreset``, ``dmactive``, the SBA   ``wk_rst_sync``), so every DM flop changes only at an
request, FLAGS and buffer reads of    edge and its outputs are ordinary synchronous paths
the window)                           into the receiving flops. The reset needs the running
                                      core clock (three cycles at least). While the core and
                                      AXI resets are low as well (power-on), the receivers
                                      are in reset and ``rst_dm_ni`` asserts the DM's reset
                                      at once.
Core and bus outputs into the DM      the core's and the bus's resets are asserted at clock
(the window requests, the system bus  edges as well (``wk_rst_gen``, doc/integration.rst,
grant and answers)                    Resets), so these are ordinary synchronous paths too;
                                      the hart's reset state enters through a two-flop
                                      synchronizer.
Window answers to the LSU and the     the ports' handshake state is reset with the bus
I-cache                               interface (``rst_win_ni``), not by the DM's reset:
                                      requester and responder reset together, and every
                                      access taken is answered, also across a DM reset.
The bus interface's reset into the    That reset is data to the system bus engine: two
system bus engine                     flops of the DM's domain (``u_win_rst_sync``, a
                                      ``wk_sync`` reset by the DM's reset to "in reset")
                                      sample ``rst_win_state_ni``, the bus reset
                                      generator's flop (not the reset net), and the engine
                                      ends the access it holds while they read "in reset"
                                      (Register behaviour).
===================================== ======================================================

While the TCK side of a crossing has no clock (TCK stopped), the core side stays empty and
refuses (no request reaches the DM, no answer is written) until TCK runs again and the
handshake completes, a few TCK cycles, well within the scan that precedes the next DMI
update. A SoC that ties ``trst_ni`` low leaves the DMI crossing empty for good.

Ports of ``wk_core`` (doc/integration.rst):

===================== ===== ===================================================================
port                  dir   function
===================== ===== ===================================================================
``tck_i``             in    JTAG test clock, asynchronous to both other clocks
``tms_i``             in    JTAG test mode select, sampled on the rising TCK edge
``tdi_i``             in    JTAG test data in, sampled on the rising TCK edge
``trst_ni``           in    JTAG test reset, active low, asynchronous
``tdo_o``             out   JTAG test data out, changes on the falling TCK edge
``tdo_en_o``          out   ``tdo_o`` is driven (Shift-IR or Shift-DR)
``rst_dm_ni``         in    Debug Module reset, active low, asynchronous; core clock samples it
``ndmreset_o``        out   ``dmcontrol.ndmreset`` to the SoC; core clock domain, from a flop
``dmactive_o``        out   ``dmcontrol.dmactive``: the DM is in use (the SoC keeps the core
                            clock running)
``stoptime_o``        out   the hart is in debug mode with ``dcsr.stoptime`` set: the SoC's
                            timer stops; core clock domain, from a flop
===================== ===== ===================================================================

Debug transport module (``wk_dbg_dtm``)
---------------------------------------

* TAP controller: the IEEE 1149.1 sixteen-state machine on the rising TCK edge; TDO changes on
  the falling edge. Instruction register of 5 bits, reset to IDCODE.
* Instructions: ``0x01`` IDCODE (32 bits, ``wk_cfg_pkg::DBG_IDCODE``), ``0x10`` DTMCS,
  ``0x11`` DMI, ``0x1F`` BYPASS; every other code selects BYPASS.
* DTMCS: ``version`` 1, ``abits`` 7, ``dmistat``, ``idle`` (the Run-Test/Idle cycles that a
  debugger must leave between a DMI update and the next capture for the answer to be back,
  computed from the crossing's latency at the slowest stated TCK), ``dmireset`` (clears the
  sticky error), ``dmihardreset`` (abandons an outstanding access: its answer, when it
  arrives, is dropped).
* DMI register (41 bits: address 7, data 32, op 2). Update-DR with op read or write sends one
  request across the crossing. Capture-DR loads the last answer and its status. An update or
  a capture while an access is outstanding sets the sticky busy status (3), which every later
  capture reports and which only ``dmireset`` clears; the access that was refused is not sent
  and never lost silently (the debugger sees busy and repeats it). A failed DM access reports
  2 and is sticky likewise.

Microarchitecture
~~~~~~~~~~~~~~~~~

``wk_dbg_dtm`` holds the TAP controller (``wk_dbg_tap``: state machine and instruction
register), the data registers, the two crossings and a small core-clock side.

* Every TCK-domain flop has ``trst_ni`` as its asynchronous reset; the Test-Logic-Reset state
  loads the same values synchronously (instruction register IDCODE, shift registers cleared,
  sticky status 0, no access outstanding, last answer 0), with one exception: the request tag (below) counts on, so that
  an answer abandoned by Test-Logic-Reset can never be taken for a later one.
* All actions happen at the rising TCK edge that leaves the state: Capture-xR loads the shift
  register, Shift-xR shifts it (TDI into the top bit of the selected register's length),
  Update-xR takes its value. ``tdo_o`` and ``tdo_en_o`` come from flops on the falling TCK
  edge: in Shift-IR or Shift-DR they present bit 0 of the shift register, which the debugger
  samples at the next rising edge. Capture-IR loads ``00001``.
* One 41-bit shift register serves every data register: 1 bit for BYPASS (captures 0), 32 for
  IDCODE and DTMCS, 41 for DMI.
* DTMCS reads ``errinfo`` 0 (not implemented), ``idle`` 3, ``dmistat`` (the sticky status),
  ``abits`` 7, ``version`` 1. ``dmireset`` (bit 16) clears the sticky status;
  ``dmihardreset`` (bit 17, ``dtmhardreset`` in 1.0) clears it, forgets the outstanding access
  and clears the last answer.
* ``idle``: a request written at an update edge reaches the DM within four core cycles (the
  crossings' three-stage pointer synchronizers), the DM answers in two, and the answer is
  written into the response crossing one cycle later: at 400 MHz at most 17.5 ns, less than
  one TCK period at the fastest TCK that the SDC states (20 MHz, 50 ns) and at 50 MHz (20
  ns). The answer is then visible on the TCK side three or four TCK edges after it was
  written, so the capture must come at least five TCK edges after the update; without idle
  cycles it comes two edges after, so three Run-Test/Idle cycles suffice, and ``idle`` reads
  3. At a slower TCK they are more than needed; a capture that comes too early reports busy
  and costs a ``dmireset`` and a retry, never a lost access.
* Request tags. Each request carries a 3-bit tag, the count of requests sent, through the
  request crossing. The core-clock side keeps the tag of every request the DM has accepted in
  a two-entry FIFO (``wk_fifo``) and attaches it to the DM's answer, which the DM gives in
  request order, one per request. The TCK side takes an answer only while it waits for one
  and only with the tag of the access it sent; any other answer (one whose access was
  abandoned by ``dmihardreset`` or Test-Logic-Reset) is dropped on arrival. An abandoned
  access may still be carried out by the DM; only its answer is lost.
* DMI status rules at the TCK side, in this order: an update with op 1 or 2 is ignored while
  the sticky status is not 0; an update or a capture while an access is outstanding sets the
  sticky status to busy (3), and the update is not sent; an update that finds the request
  crossing full (only possible while abandoned requests wait in it) is refused as busy
  likewise. An answer with ``DMI_RSP_FAILED`` sets the sticky status to 2 if it is 0. A
  capture reports the sticky status (after the rules of this edge), the data of the last
  answer (taken in this very edge if it arrives now) and the address of the last request
  sent. Op 0 (nop) and op 3 send nothing.
* Crossings: the request crossing (``wk_cdc_fifo``, depth 4, 44 bits: tag and
  ``wk_dmi_req_t``) is written on TCK and read on the core clock; the response crossing
  (depth 4, 37 bits: tag and ``wk_dmi_rsp_t``) the other way, both with ``RST_HANDSHAKE``.
  Their TCK-side reset is ``trst_ni``, their core-side reset ``rst_ni``; each clears only its
  own side, and a reset of either side empties both through the handshake (resets across
  domains, above). These are the only signals between the two domains.
* Core-clock side: ``dmi_req_valid_o`` is the request crossing's valid while the tag FIFO has
  room (taken from its registered ``full_o``, so no path runs from the answer back to the
  request); ``dmi_rsp_ready_o`` is the response crossing's ``wr_ready_o``. A reset of the DM
  side (``rst_ni``) also empties the tag FIFO; requests and answers lost in it leave the TCK
  side busy until the debugger writes ``dmihardreset``.
* Across ``trst_ni``, an answer that the DM held while the crossings were in reset arrives
  within a few TCK cycles after the handshake ends and is dropped (no access is outstanding
  then); a new access needs at least 40 TCK cycles of scanning first.

Debug Module (``wk_dbg_dm``)
----------------------------

Registers (DMI addresses): ``data0``-``data1`` (0x04-0x05), ``dmcontrol`` (0x10), ``dmstatus``
(0x11), ``hartinfo`` (0x12), ``abstractcs`` (0x16), ``command`` (0x17), ``abstractauto``
(0x18), ``progbuf0``-``progbuf7`` (0x20-0x27), ``authdata`` (0x30, absent: reads 0,
``dmstatus.authenticated`` 1), ``haltsum0`` (0x40), ``sbcs`` (0x38), ``sbaddress0``-``1``
(0x39-0x3A), ``sbdata0``-``1`` (0x3C-0x3D). Other addresses read 0.

* ``dmcontrol``: haltreq, resumereq, hartreset, ackhavereset, setresethaltreq,
  clrresethaltreq, ndmreset, dmactive; ``hartsel`` selects hart 0 only (``hartsellen``: the
  written bits read back, any other hart is nonexistent).
* ``dmstatus``: version 3, authenticated 1, allhalted/anyhalted, allrunning/anyrunning,
  allunavail/anyunavail (hart in reset), allnonexistent/anynonexistent (hartsel other than 0),
  allresumeack/anyresumeack, allhavereset/anyhavereset, impebreak 1, hasresethaltreq 1,
  ndmresetpending.
* ``hartinfo``: ``dataaccess`` 1, ``datasize`` 2, ``dataaddr`` 0x3C0, ``nscratch`` 2.
* ``abstractcs``: ``datacount`` 2, ``progbufsize`` 8, ``busy``, ``cmderr`` (write 1 to clear).
* Abstract commands: Access Register only (cmdtype 0). ``regno`` 0x0000-0x0FFF CSRs,
  0x1000-0x101F GPRs, 0x1020-0x103F FPRs; ``aarsize`` 2 (32 bits) and 3 (64 bits);
  ``transfer``, ``write``, ``postexec``; ``aarpostincrement`` is not supported. Anything else
  answers ``cmderr`` 2 (not supported); a command while the hart is not halted answers
  ``cmderr`` 4 (halt/resume); an exception in the abstract program or the program buffer
  answers ``cmderr`` 3. Access Memory (cmdtype 2) and Quick Access (cmdtype 1) answer
  ``cmderr`` 2: memory is reached through the program buffer or system bus access.
* ``abstractauto``: autoexecdata for data0-1, autoexecprogbuf for progbuf0-7.
* System bus access: ``sbversion`` 1, ``sbasize`` 56, 8-, 16-, 32- and 64-bit accesses,
  ``sbreadonaddr``, ``sbreadondata``, ``sbautoincrement``, ``sbbusy``, ``sbbusyerror``,
  ``sberror`` (2 bad address for DECERR, 3 misaligned, 4 unsupported size, 7 other for
  SLVERR and for an access lost at a reset of the bus interface). The DM issues one access at
  a time as a requester of the bus interface with the AXI IDs ``AXI_RID_SBA`` and
  ``AXI_WID_SBA``. The access goes to AXI directly: it does not
  look into the D-cache, so a debugger that reads memory the hart has written through the
  cache executes ``fence`` through the program buffer (or reads through it) first.

Register behaviour where the specification leaves a choice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Every DMI access answers ``DMI_RSP_OK``; the DM never reports a failed access. A write
  answers data 0; op 0 answers 0 and does nothing.
* ``dmactive`` 0 holds every other register of the DM at its reset value, and a write to
  ``dmcontrol`` while ``dmactive`` is 0 changes only ``dmactive``; no DMI access starts an
  abstract command or a system bus access then. data0-1, progbuf0-7 and the system bus
  registers read 0 after it. The system bus engine finishes an access that is on
  the bus (the request stays valid until accepted) and drops its result; ``sbbusy`` reads 1
  until then (or until a reset of the bus interface ends it, without an error). The window
  keeps answering the hart.
* ``dmcontrol`` reads ``hartreset``, ``hartsel`` (all 20 bits, written bits read back, so
  ``hartsellen`` is 20), ``ndmreset`` and ``dmactive``; ``haltreq``, ``resumereq``,
  ``ackhavereset``, ``ackunavail``, ``setresethaltreq``, ``clrresethaltreq``, ``hasel``
  (0: no hart array) and the keepalive bits read 0. The per-hart fields (haltreq, resumereq,
  hartreset, ackhavereset, set/clrresethaltreq) act on hart 0 only when the written
  ``hartsel`` is 0. ``clrresethaltreq`` wins over ``setresethaltreq`` in the same write.
* ``haltreq`` is a level that the debugger clears; it stays set through a halt.
* ``resumereq`` is taken only while the hart is halted, no abstract command is busy and the
  same write does not set ``haltreq``; it clears ``resumeack`` and sets the resume flag,
  which the hart's RESUMING write clears (and ``resumeack`` is then set).
* ``havereset`` is 1 after the DM's reset and while ``dmactive`` is 0 (the hart has been reset
  since the DM was last reset, and nothing acknowledged it), is set in every cycle in which
  ``core_dm_in_reset_i`` is high, and is cleared by ``ackhavereset`` (a write in a cycle with
  the hart in reset leaves it set).
* ``anyunavail``/``allunavail`` follow ``core_dm_in_reset_i`` (``stickyunavail`` 0).
  While the hart is in reset it is neither halted nor running; a hart reset clears the halted
  state, ``resumeack`` stays.
* ``ndmresetpending`` is 1 while ``ndmreset`` is 1, and after ``ndmreset`` is cleared until the
  hart has been seen in reset and has left it.
* ``dm_core_reset_o`` is a flop loaded with ``ndmreset`` OR ``hartreset``. Neither resets the
  DM.
* ``haltsum0`` bit 0 is the halted state of hart 0 while ``hartsel[19:5]`` is 0.
* ``command`` reads 0; the last written command is kept for ``abstractauto``.
* Busy rules: while an abstract command is busy, a write of ``command``, ``abstractcs`` or
  ``abstractauto``, and any access (read or write) of data0-1 or progbuf0-7 set ``cmderr`` to 1
  if it is 0; the writes are ignored (a read returns the register). A write of ``command``
  while ``cmderr`` is not 0 is ignored; so is an autoexec.
* Checks of a command, in order: ``cmdtype`` not 0, ``aarpostincrement`` set, or (with
  ``transfer``) ``aarsize`` other than 2 and 3 or ``regno`` above 0x103F give ``cmderr`` 2;
  then a hart that is not halted gives ``cmderr`` 4. With neither ``transfer`` nor
  ``postexec`` the command completes at once. A CSR that does not exist raises an illegal
  instruction in the abstract program, which gives ``cmderr`` 3.
* A 32-bit write of a GPR or CSR sign-extends (``lw``); a 32-bit FPR write NaN-boxes
  (``flw``). A 32-bit read returns the low 32 bits.
* A hart reset while a command is busy ends it with ``cmderr`` 4.
* An exception in the abstract program of a CSR write, at the ``csrw``, leaves the written
  value in ``s0`` (the hart's ``s0`` is in ``dscratch1``); an abstract read of ``dscratch0``
  or ``dscratch1`` returns the saved ``s0``, not the register's own value.
* System bus: a write of ``sbaddress0``/``1`` or any access of ``sbdata0``/``1`` while
  ``sbbusy`` sets ``sbbusyerror`` and does nothing else. While ``sberror`` or ``sbbusyerror``
  is not 0, ``sbdata0``/``1`` accesses do nothing (writes are ignored, reads return the
  register and start no read); ``sbaddress0`` writes still load the address but start no
  read. The size and alignment checks (``sberror`` 4 and 3) are made when an access would
  start; such an access is not issued. ``sbautoincrement`` adds the access size after an
  access that completed without error. Read data is zero-extended from the access size into
  sbdata0-1. ``sbcs`` may be written while busy; the access on the bus keeps its size.
* System bus access at a reset of the bus interface (``rst_axi_ni``, which resets the bus
  interface and every access in it while the DM runs on): the DM samples the bus interface's
  reset through a two-flop synchronizer. While the synchronizer reads it in reset, the engine
  ends the access it holds, requested and not yet granted or granted and waiting for its
  answer: the request drops, ``sbbusy`` clears, ``sberror`` becomes 7 if it was 0, no answer
  is expected, ``sbaddress`` is not incremented and a read leaves ``sbdata`` unchanged. An
  access that would start in that time (a DMI write or read that starts one) ends at once
  with ``sberror`` 7 and is not issued. ``sbbusy`` is low from the third or fourth core clock
  edge after the bus interface's reset falls (within 8 core cycles). An access whose result
  is dropped (``dmactive`` cleared while it was on the bus) ends without an error. After the
  debugger clears ``sberror``, the next access works as usual once the bus interface is out
  of reset and the synchronizer has seen it (two core clock edges after the release).

Microarchitecture
~~~~~~~~~~~~~~~~~

``wk_dbg_dm`` connects four parts:

* ``wk_dbg_dm_regs``: takes one DMI request at a time (``dmi_req_ready_o`` is low while an
  answer is held), decodes it into one access pulse with address, direction and data for all
  parts, registers the answer (read data from the parts' registers as they were before the
  access) and holds it until taken. It holds ``dmcontrol``, the hart state (halted,
  resumeack, havereset, the resume flag, resethaltreq, ndmresetpending), ``dmstatus``,
  ``hartinfo`` and ``haltsum0``, and drives the hart-control outputs from flops.
* ``wk_dbg_dm_abs``: ``abstractcs``, ``command``, ``abstractauto``, the busy rules, the
  checks, and the abstract command sequencer (idle, go: waiting for GOING, run: waiting for
  HALTED or EXCEPTION). At the start of a command it produces the WHERETO word and the eight
  abstract program words; the window stores them in the same edge as it sets go.
* ``wk_dbg_dm_win``: the window's storage (WHERETO, abstract program, progbuf0-7, data0-1)
  and its two ports. The hart's writes to HALTED, GOING, RESUMING and EXCEPTION (any size at
  that word) become one-cycle events; writes to data0-1 write their byte lanes; every other
  write is ignored. Reads of offsets that hold nothing return 0. A device request is always
  accepted and answered in the next cycle from a register (data shifted to the low bytes as
  ``wk_dev_rsp_t`` requires, ``err`` 0), also during and across a DM reset (the ports'
  handshake flops are reset with the bus interface; in the DM's reset FLAGS read 0 and the
  hart's event writes are lost, which the park loop repeats). A line request is accepted when no
  line read is in progress (or its last beat is out) and answered by four registered beats in the
  next four cycles, critical beat first and wrapping, ``err`` 0. Each read is a mux of 64-bit
  words of the window (about 30 words with content) into a register.
* ``wk_dbg_dm_sba``: ``sbcs``, ``sbaddress0``-``1``, ``sbdata0``-``1`` and the bus engine
  (idle, request: valid held until ready, wait: response; back to idle from either at the
  edge after the synchronized bus reset, ``biu_dm_in_reset_i``, is seen high). The engine
  latches the request (address, size, write data) when it starts, so clearing the registers
  never changes a request on the bus. Only ``rst_ni`` resets the engine; a response that
  arrives while it is idle (after a DM reset) is ignored; a DM reset drops the request valid
  at a clock edge, and a write the bus interface has already granted completes from the
  request registers, which no reset clears. A DM reset with an access on the bus is safe
  only if that response arrives before the debugger can start another access (many TCK
  cycles later) or the bus interface is reset with the DM; the DM cannot tell an old
  response from a new one.

Abstract programs (``xN``/``fN`` from ``regno[4:0]``, ``csr`` from ``regno[11:0]``,
``l``/``s`` the 32- or 64-bit load or store from ``aarsize``):

================ ==============================================================================
command          words at 0x340
================ ==============================================================================
GPR read         ``sw``/``sd xN, 0x3C0(zero)``
GPR write        ``lw``/``ld xN, 0x3C0(zero)``
FPR read         ``fsw``/``fsd fN, 0x3C0(zero)``
FPR write        ``flw``/``fld fN, 0x3C0(zero)``
CSR read         ``csrw dscratch1, s0``; ``csrr s0, csr``; ``sw``/``sd s0, 0x3C0(zero)``;
                 ``csrr s0, dscratch1``
CSR write        ``csrw dscratch1, s0``; ``lw``/``ld s0, 0x3C0(zero)``; ``csrw csr, s0``;
                 ``csrr s0, dscratch1``
================ ==============================================================================

The remaining words are ``ebreak``, or ``nop`` with ``postexec`` so that execution falls
into the program buffer at 0x360. WHERETO holds ``jal zero, 0x340`` with ``transfer`` and
``jal zero, 0x360`` for ``postexec`` alone.

Memory window and debug ROM
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DM serves a 4 KiB window at physical address 0 (``DBG_WIN_BASE``). In debug mode fetch
and the LSU reach it uncached, untranslated (also when ``mstatus.MPRV`` and ``dcsr.mprven``
are set) and outside PMP; the bus interface routes those accesses to the DM, never to AXI.
Outside debug mode any access to the window is an access fault (fetch, load, store or AMO).

========== ============================================================================
offset     content
========== ============================================================================
0x100      HALTED: the hart writes its ID when it enters the park loop
0x104      GOING: the hart writes when it takes the go flag
0x108      RESUMING: the hart writes before dret
0x10C      EXCEPTION: the ROM writes when the hart took an exception in debug mode
0x300      WHERETO: a ``jal`` to the abstract program or to the program buffer
0x340      abstract program: up to 8 instructions that the DM builds from ``command``
0x360      progbuf0 to progbuf7, followed by an ``ebreak`` (``impebreak``)
0x3C0      data0, data1
0x400      FLAGS: bit 0 go, bit 1 resume (read by the hart)
0x800      debug ROM: halt entry (0x800), exception entry (0x808), park loop, resume
========== ============================================================================

Protocol: the core enters debug mode at ``0x800``; the ROM saves ``s0`` in ``dscratch0``,
writes HALTED and polls FLAGS. On go it writes GOING, restores ``s0`` and jumps to WHERETO;
the abstract program (which saves and restores its own temporary in ``dscratch1``) transfers
the register through data0/1 and ends with ``ebreak`` or, with postexec, falls into the
program buffer, which ends with ``ebreak``. ``ebreak`` in debug mode jumps to ``0x800``. An
exception in debug mode jumps to ``0x808`` without changing any CSR; the ROM writes EXCEPTION
and parks. On resume the ROM writes RESUMING, restores ``s0`` and executes ``dret``. The DM
marks the hart halted on HALTED, running on RESUMING, and the command done on the next
HALTED or on EXCEPTION.

The DM answers the window's accesses (64-bit device accesses from the LSU, 64-byte line reads
from the I-cache, four 128-bit beats) in its own cycle after the request, with no wait
states, whatever the DM's reset does meanwhile. The ROM is a constant table in ``wk_dbg_dm``.

The ROM (``wk_dbg_dm_win``, one 64-byte line):

======= ============ =================================== ======================================
offset  word         instruction                         function
======= ============ =================================== ======================================
0x800   ``7b241073`` ``csrw dscratch0, s0``              halt entry: free ``s0`` for the loop
0x804   ``00c0006f`` ``j 0x810``                         to the park loop
0x808   ``10002623`` ``sw zero, 0x10c(zero)``            exception entry: EXCEPTION
0x80c   ``00100073`` ``ebreak``                          re-enter at the halt entry
0x810   ``10002023`` ``sw zero, 0x100(zero)``            park: HALTED (hart ID 0)
0x814   ``40004403`` ``lbu s0, 0x400(zero)``             FLAGS
0x818   ``fe040ce3`` ``beqz s0, 0x810``                  neither go nor resume: poll again
0x81c   ``00147413`` ``andi s0, s0, 1``                  go?
0x820   ``00041863`` ``bnez s0, 0x830``                  go has priority over resume
0x824   ``10002423`` ``sw zero, 0x108(zero)``            RESUMING
0x828   ``7b202473`` ``csrr s0, dscratch0``              restore ``s0``
0x82c   ``7b200073`` ``dret``                            leave debug mode
0x830   ``10002223`` ``sw zero, 0x104(zero)``            GOING
0x834   ``0000100f`` ``fence.i``                         refetch what follows from the window
0x838   ``7b202473`` ``csrr s0, dscratch0``              restore ``s0``
0x83c   ``ac5ff06f`` ``j 0x300``                         WHERETO
======= ============ =================================== ======================================

The park loop writes HALTED in every pass, so the DM learns the halted state again after
``dmactive`` was cleared while the hart was parked; the DM takes a command as done only on a
HALTED after the GOING of that command. ``fence.i`` after GOING makes the front end refetch
WHERETO, the abstract program and the program buffer after the go flag was seen: fetch runs
ahead of the uncached FLAGS load, and the DM rewrites those words when it sets go, so words
fetched before could be stale.

Debug mode in the core
----------------------

Debug mode lives in the commit unit (``rtl/rob``, ``doc/rob.rst``) and the power controller
(``rtl/pmu``, ``doc/pmu.rst``); decode knows ``dret``. The DM's hart-control levels
``dm_core_haltreq`` and ``dm_core_resethaltreq`` come from DM flops on the same core clock,
whose reset is asserted at a clock edge (``wk_rst_gen``): the CSR file registers them once
(no synchronizer), the power controller uses them directly.

CSRs
~~~~

``dcsr`` (0x7B0), ``dpc`` (0x7B1), ``dscratch0`` (0x7B2), ``dscratch1`` (0x7B3), in
``wk_csr_debug`` (``doc/registers.rst`` gives the fields). Addresses 0x7B0 to 0x7BF are
debug-only: every access outside debug mode is an illegal instruction, and 0x7B4 to 0x7BF are
illegal in debug mode too. In debug mode the privilege is M (``csr_state.priv`` and
``priv`` of the CSR file read M: entry sets the privilege to M and ``dret`` restores
``dcsr.prv``), so every other CSR is accessible as from M. ``csr_state.debug_mode`` is the
registered debug-mode flag; ``csr_state.ld_st_priv`` is ``mstatus.MPP`` when ``mstatus.MPRV``
is set and, in debug mode, ``dcsr.mprven`` is set, else the privilege.

Entry
~~~~~

Entry is taken by the head state machine in ``RUN`` at an instruction boundary, as a trap
without a trap request: no op commits in that cycle, ``TRAP`` follows (the CSR file writes
``dpc``, ``dcsr.cause``, ``dcsr.prv`` = the privilege it leaves, privilege = M, debug mode
set, at the end of that cycle) and ``FLUSH`` kills every op that did not retire, with
``FLUSH_TRAP`` to ``DBG_WIN_BASE + DBG_HALT_ENTRY_OFF`` (0x800). ``mepc``, ``mcause``,
``mtval``, ``mstatus`` and their S-mode copies are not written. ``dpc`` is the PC of the head
op, which did not execute.

Causes at the head (slot 0 valid), highest priority first, as the specification's priority
table orders them (resethaltreq, haltreq, trigger, ebreak, step):

============= ===== ============================================================================
cause         code  condition at the head
============= ===== ============================================================================
resethaltreq  5     ``dm_core_resethaltreq`` was high in the first cycle after the core's reset:
                    entry before the first instruction (``dm_core_haltreq`` high in that
                    cycle does the same, with cause 3: the specification's rule for a hart
                    that leaves reset with a halt request)
haltreq       3     ``dm_core_haltreq`` (registered): like an interrupt, but regardless of
                    ``mstatus.MIE`` and ``mie``: before the head op, unless it is an
                    ``FU_LSU`` op that the LSU has already been given (below)
trigger       2     the head op is the event register's entry with cause ``EXC_DBG_TRIGGER``
                    (a trigger with action 1 fired on it): the op does not execute
ebreak        1     the head op is an ``ebreak`` (or ``c.ebreak``) and ``dcsr.ebreakm``,
                    ``ebreaks`` or ``ebreaku`` of the current privilege is set: no breakpoint
                    trap
step          4     the previous instruction was stepped (below): entry before the next one,
                    whatever it is, unless haltreq is taken instead
============= ===== ============================================================================

An interrupt is not taken when one of these applies. The LSU starts an ``FU_LSU`` head op's
device access, SC or AMO (or the walk that sets D) only once the op has been given to it
(``rob_lsu_head_valid_o`` high with the op at the head, ``doc/rob.rst``, Head state machine),
so no asynchronous cause comes between such a start and the op's commit. While resethaltreq,
a completed step or a halt request is pending (or an interrupt is due),
``rob_lsu_head_valid_o`` is low unless the head op has already been given, so the LSU never
starts it and the entry is taken before it, ``FU_LSU`` included. A halt request is therefore
taken before the head op of the first cycle in ``RUN`` with a valid head in which it is
registered, whatever that op is, unless that op is an ``FU_LSU`` op given to the LSU in an
earlier cycle; then it is taken before the op after it, once that op reaches the head.
Resethaltreq and step are known before the op reaches the head
(their flags are registers set at reset or at the previous commit) and hold the head whatever
it is (a haltreq pending in that cycle is then taken too, with its higher priority).

Single step
~~~~~~~~~~~

``dret`` with ``dcsr.step`` set arms the step. While armed, commit retires at most one op
per cycle and takes no interrupt (``stepie`` is 0). The step completes when one op retires
or one trap is taken (the stepped op's exception or a trap it causes); the next head op then
enters debug mode with cause 4: ``dpc`` is the next instruction, or the first instruction of
the trap handler if the stepped instruction trapped. A replay does not complete it (the op is
executed again). A ``wfi`` that is stepped does not wait (it is a no-op). An ``ebreak`` or a
trigger on the stepped instruction enters with its own cause, before it executes.

In debug mode
~~~~~~~~~~~~~

* No interrupt is taken, and haltreq, step and resethaltreq do not apply.
* An exception at the head (every cause, ``EXC_DBG_TRIGGER`` included) writes no CSR and
  changes no privilege: ``TRAP`` sends no trap request and the flush goes to
  ``DBG_WIN_BASE + DBG_EXCEPTION_ENTRY_OFF`` (0x808). An ``ebreak`` goes to 0x800 in the same
  way (no CSR change, whatever ``dcsr.ebreakm``). A replay is a replay.
* ``wfi`` is a no-op: it commits at once.
* ``mret`` and ``sret`` are illegal instructions (the specification leaves instructions that
  change the privilege unspecified in debug mode; the debugger changes it through
  ``dcsr.prv``), so the privilege stays M until ``dret``; ``ecall`` is an exception like any
  other.
* ``mcycle``, ``minstret`` and the event counters do not count while ``dcsr.stopcount`` is
  set: the retire count reaches the counters a cycle after the commit, when the debug-mode
  flag of the ops that retired is still (or already) the one they retired in, so no op that
  retired in debug mode counts, ``dret`` included, and every op retired before the entry
  counts.
* ``stoptime`` is a flop, high while in debug mode with ``dcsr.stoptime`` set (one cycle
  after both), to ``wk_core``'s ``stoptime_o``.
* ``dret`` (legal only in debug mode, else illegal instruction, checked at allocation like
  ``mret``) commits alone as a head action; the cycle after its commit the CSR file sets the
  privilege to ``dcsr.prv``, clears ``mstatus.MPRV`` if that is not M, and leaves debug mode;
  ``FLUSH_XRET`` to ``dpc`` follows.

Power controller
~~~~~~~~~~~~~~~~

* ``dm_core_haltreq`` is a wake: it ends light idle like ``mip & mie`` (``main_en`` opens in
  its cycle) and lets a waiting ``wfi`` commit, after which the halt is taken before the next
  instruction, a load or store included (``dpc`` the instruction after the ``wfi``: it reaches
  the head not yet given to the LSU, Entry), through the path of an interrupt wake without its
  two synchronizer cycles.
* ``QACTIVE`` is high while ``dm_core_haltreq`` is high.
* A quiesce request is denied (``QDENY``) while the hart is in debug mode or a halt request
  is pending, in every state where an interrupt would deny it.
* A system bus access asked for while the core is in Q_STOPPED waits: the bus interface grants
  no system bus request from the accept until ``QACCEPTn`` rises again, the waiting request
  raises ``QACTIVE`` so that the controller ends the stopped state, and the access goes to AXI
  after the exit (``sbbusy`` reads 1 until it completes). One asked for during the quiesce,
  before the accept, does not deny: it completes, and the accept waits for its response. The
  Debug Module runs on the core clock, so a controller that stops that clock in Q_STOPPED
  also stops the DM: the debugger's accesses are then not answered, and raise no
  ``QACTIVE``, until the clock runs again.

The retire monitor tells an op that retired in debug mode from ``csr_state.debug_mode``
(``u_rob.csr_state_o.debug_mode`` in ``wk_core``, the net ``csr_state.debug_mode``) in the
cycle of its retire record: the flag rises at the end of ``TRAP`` of the entry, before the
first op of the ROM retires, and falls at the end of the cycle after ``dret``'s commit, the
cycle of ``dret``'s own record. An entry into debug mode and an exception in debug mode
produce no trap record (there is no trap request).

Triggers (Sdtrig)
-----------------

``tselect`` (0x7A0), ``tdata1`` (0x7A1), ``tdata2`` (0x7A2), ``tdata3`` (0x7A3, reads 0),
``tinfo`` (0x7A4: type 6 only, version 1), ``tcontrol`` (0x7A5: mte, mpte); doc/registers.rst
gives the fields and write rules. Four triggers in edge-application and two in sensor-gateway
(``wk_cfg_pkg::DBG_TRIGGERS``), each an ``mcontrol6`` trigger: execute, load and store address
match (equal, NAPOT, greater or equal, less than), chained triggers, privilege bits m, s, u,
action 0 (breakpoint exception) or 1 (enter debug mode, writable only with ``dmode`` set, and
``dmode`` writable only from debug mode). The trap is precise; the matching instruction does
not execute (a matching load writes no register, a matching store or AMO writes no memory).

Units and timing
~~~~~~~~~~~~~~~~

* ``wk_dbg_trig`` (in the CSR file, ``wk_csr``) holds the registers and applies the CSR file's
  held write at commit. It broadcasts each trigger's settings (``wk_trig_cfg_t``,
  ``rtl/pkg/wk_dbg_pkg.sv``) to decode and the LSU: the match kind, chain, action, the
  privilege enables with the native-trigger rules below folded in (all zero in debug mode),
  ``tdata2``, and values derived from ``tdata2`` one cycle after a write so that no matching
  unit needs an adder: the NAPOT mask (``tdata2 ^ (tdata2 + 1)``), the range base
  (``tdata2 & (tdata2 + 1)``, or ``tdata2``), the halfword index that decides a 32-bit
  instruction's second parcel, and the doubleword before the base. Every change of a setting
  is made by a retired op that flushes all younger ops (a CSR write refetches the next
  instruction; traps and xRET redirect), so the first op that sees it reaches decode or the
  address stage several cycles later, with every field up to date.
* Execute triggers (``wk_dbg_trig_exec``, one per decode slot in ``wk_decode``): every
  instruction of the fetch group is checked on its PC in the decode stage, in parallel with its
  decoder: per trigger an equality compare of the halfword index against ``tdata2`` under the
  NAPOT mask, one against the precomputed second-parcel index, and one magnitude compare. A
  match turns the op into an exception op (``EXC_BREAKPOINT``, or ``EXC_DBG_TRIGGER`` for
  action 1), ranked above every other exception of the instruction; the ROB forms ``tval`` from
  the PC (``exc_upper``: PC + 2).
* Load and store triggers (``wk_dbg_trig_lsu``, in the LSU's M2, ``wk_lsu_m2``): the first
  (translating) pass of every load, store, LR, SC and AMO is checked on its virtual address,
  before translation: per trigger two equality compares of the doubleword address and one
  magnitude compare. A match completes the op with the exception (``tval`` the address), makes
  no DTLB lookup (no walk, no A/D update) and no cache access; a store's SQ entry completes
  with it and never drains.

Matching rules
~~~~~~~~~~~~~~

The rules follow the reference model (Spike) where the specification leaves a choice:

* An access matches if any of its bytes is in the trigger's range: equal (``tdata2`` is one
  of the bytes), NAPOT (the ranges overlap; the range is ``tdata2`` with its trailing ones and
  the zero above them as don't-care bits), greater or equal (the last byte is at or above
  ``tdata2``), less than (the first byte is below ``tdata2``).
* An instruction is checked as 2-byte parcels, as the reference model fetches it: the parcel
  at the PC, then, for a 32-bit instruction whose first parcel was fetched without fault, the
  parcel at PC + 2. The first parcel that fires decides; ``mtval`` is that parcel's address
  (PC or PC + 2). A fault on the first parcel leaves the second unchecked; a trigger on either
  parcel ranks above a fault on the second.
* A load or store access is the byte range of its size at its virtual address, also when it is
  misaligned (a misaligned load or store with a matching byte takes the breakpoint, not the
  misaligned exception). An AMO, LR or SC checks alignment first. A load or LR matches load
  triggers, a store or SC store triggers, an AMO both.
* A chain is a run of triggers with ``chain`` set and the trigger after them: it fires only if
  all of them match the same access or parcel. A trigger with ``chain`` set that is the last
  one never fires. Among triggers that fire on the same access, enter-debug-mode (action 1)
  wins over the breakpoint exception.
* Native triggers (action 0): in M mode a trigger fires only while ``tcontrol.mte`` and
  ``mstatus.MIE`` are set; in S mode, with breakpoints delegated (``medeleg`` [3]), only while
  ``sstatus.SIE`` is set. A trap into M mode copies mte to mpte and clears mte, ``mret``
  restores it. No trigger fires in debug mode. Privilege is the current privilege (not the
  effective privilege of ``mstatus.MPRV``).

Reference model
~~~~~~~~~~~~~~~

The co-simulation's Spike is given the configuration's trigger count (``wk_sb_triggers``),
the core's ``tinfo`` value and a ``tcontrol`` register; the Spike release of the PyPI package
has four triggers by default, no ``tcontrol`` when S mode exists, and uses only the
``mstatus.MIE``/``sstatus.SIE`` rule above. Spike's step that takes a trigger's breakpoint also
runs the first instruction of the handler: the co-simulation (``dv/scoreboard/wk_spike_hart.cc``)
sees the fire in the triggers' hit bits, reports the trap and keeps the handler instruction's
record for the next step; it clears the hit bits after every step, so they read 0 as the
core's do. The trigger programs (``dv/tests/cases/dbg_trig_*``,
in both configurations, in lockstep with Spike) keep to the behaviour both share; they are in
none of the standalone-Spike lists (standalone Spike has no ``tcontrol`` and four triggers).
Where the two differ (doc/known_issues.rst):

* ``tcontrol.mte`` clear with ``mstatus.MIE`` set in M mode: the core does not fire, Spike
  does (the programs clear MIE whenever mte is clear);
* written hit bits read 0 (Spike keeps them); ``select``, ``timing`` data triggers, match 4
  and 5 (mask low and high), actions 2 to 4 and the trigger types 2 to 5 are not built (Spike
  has them); ``tdata3`` reads 0 (Spike keeps the textra fields);
* an SC without a reservation whose address matches a store trigger takes the breakpoint;
  Spike fails the SC without checking triggers.

Not built: data-value triggers (``select`` 1), instruction-count, interrupt and exception
triggers (types 3, 4, 5), ``mcontext``/``scontext``, the hit bits, and timing "after".

Tests
~~~~~

Top-level programs in both configurations, self-checking and in lockstep with Spike
(``make test-top_<cfg>_<program>``): ``dbg_trig_csr`` (the registers' reset values and WARL
rules, the trigger count, ``tcontrol`` on traps and ``mret``), ``dbg_trig_exec`` (execute
triggers: equal on either parcel, NAPOT, greater or equal, less than, chains, m/s/u, the M-
and S-mode rules, branch, jump and indirect-jump targets, compressed instructions, triggers 2
and 3 on edge-application), ``dbg_trig_ldst`` (load and store triggers of every size, NAPOT
overlap, misaligned and straddling accesses, AMO, LR and SC, a forwarded store, a chain, U
mode) and ``dbg_trig_rand`` (64 rounds of random settings of two triggers over a U-mode body).
They also run through the scoreboard's reference core (``make test-sb_programs``). The trigger
unit's checker is ``dv/assertions/dbg/wk_dbg_trig_sva.sv``. Action 1 (enter debug mode) needs
``dmode``, which only a debugger in debug mode sets: no program runs it yet.

Verification
------------

* Unit testbench of the DTM and the DM (``dv/unit/dbg``): a JTAG bus-functional model drives
  the DTM with TCK asynchronous to the core clock; random DMI sequences are checked against
  a transaction-level model of the DM written from the specification; busy and error cases;
  reset of either side during an access; the crossings' reset with a skew of their register
  sets; the DM's reset with the hart parked and a window access in flight; a model of the
  hart's window accesses.
* Top-level tests (``dv/tests``): the same JTAG model on the core; a debugger-side sequence
  library (examine, halt, register access, program buffer, system bus access, step,
  triggers, ebreak, halt on reset, ndmreset and hartreset under AXI traffic, haltreq during
  WFI and during a Q-Channel request, ``rst_dm_ni`` with the hart parked). The Spike scoreboard
  stays on around each debug session: register and memory writes that the debugger made are
  applied to the reference before the hart resumes.
