Common cells
============

The common cells in ``rtl/common`` are the only place where the design meets the technology
(RAM macros, the clock-gate latch) and the only cells through which a signal may cross a clock or
reset domain. Every other unit builds its RAMs, clock gates, synchronizers, FIFOs, arbiters and
encoders from them. Each cell is one module in one file; each has a checker module in
``dv/assertions/common`` (``wk_<cell>_sva``), bound to every instance by
``dv/assertions/common/wk_common_bind.sv``.

General rules for all cells:

- Parameters are checked at elaboration: an illegal value stops Verilator, slang and Yosys with an
  error that names the parameter.
- Control state has an active-low asynchronous reset ``rst_ni``. Storage and data registers have
  write enables and no reset; their contents are undefined until written.
- Indices are ``$clog2`` of the size, at least one bit wide.
- No cell has a combinational path from an input to an output unless its description says so.

.. contents::
   :local:

RAM wrappers
------------

Both wrappers take ``WIDTH`` (bits per word, at least 1) and ``DEPTH`` (words, at least 2; any
value, not only powers of two). An address at or above ``DEPTH`` is illegal and is flagged by the
checker. An array of at most 4,096 bits (``WIDTH * DEPTH``) is a flop array; a larger one is tiled
from ASAP7 macros (see `Macro tiling`_), because the flow refuses memories above 4,096 bits.
Both implementations have the same ports, latency and behaviour, so a caller never knows which
one it got.

Both wrappers also take ``MACRO`` (default 0): set, the array is tiled from macros whatever its
size. A caller sets it where a flop array at or below the limit would be far larger than its
macros: each flop bit of a single-port array needs its write-enable multiplexer and a share of a
``DEPTH``-to-1 read multiplexer, about six cells per bit (a 64 x 64 D-cache bank of sensor-gateway
was 26,500 cells in ``make synth SYNTH_CFG=sensor``, synthesis.rst), where a macro of the same
shape is one cell. The forced tiling must use at least half of the bits of its macros (an
elaboration error otherwise): a shape that no macro fits, such as a 16-word array, is left in flops
by its caller. The macros' outputs come about 220 ps after the clock edge instead of a flop's 50
ps, and their inputs need 50 ps of setup: a caller whose read data feeds a long path in the next
cycle keeps flops.

wk_ram_1p: single-port RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~

============ ===== ============================================================
Port         Dir   Meaning
============ ===== ============================================================
clk_i        in    clock
rst_ni       in    reset of the read-tracking state (macro implementation only)
req_i        in    access request for this cycle
we_i         in    with ``req_i``: write ``wdata_i`` to ``addr_i``; else read
addr_i       in    word address, ``$clog2(DEPTH)`` bits
wdata_i      in    write data, ``WIDTH`` bits
rdata_o      out   read data, ``WIDTH`` bits
============ ===== ============================================================

A read (``req_i`` high, ``we_i`` low) at the rising edge of cycle *t* presents the word on
``rdata_o`` during cycle *t+1*. ``rdata_o`` then holds that word until the next read, through idle
cycles and writes, including a write to the same address. Before the first read after reset
``rdata_o`` is undefined. There is no write mask: a caller that writes part of a word reads it,
merges its bytes and writes the whole word back.

wk_ram_1r1w: one read port and one write port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============ ===== ============================================================
Port         Dir   Meaning
============ ===== ============================================================
clk_i        in    clock of both ports
rst_ni       in    reset of the read-tracking state (macro implementation only)
we_i         in    write ``wdata_i`` to ``waddr_i`` at this edge
waddr_i      in    write address
wdata_i      in    write data
re_i         in    read ``raddr_i`` at this edge
raddr_i      in    read address
rdata_o      out   read data
============ ===== ============================================================

Read latency and hold behaviour are those of ``wk_ram_1p``. A read and a write in the same
cycle are independent, except for the **read-during-write** case: when ``re_i`` and ``we_i`` are
both high and ``raddr_i`` equals ``waddr_i``, the read returns the **new data** (``wdata_i`` of
that cycle). The flop array forwards the write data into the read register; the macro
implementation, whose own result is undefined for a same-word collision, registers the write data
and a collision flag and selects them in the next cycle. The checker asserts this behaviour, which
callers rely on (for example a predictor table that is trained and read in the same cycle).

Macro tiling
~~~~~~~~~~~~

The macros are the ASAP7 platform's single-port ``fakeram7_*`` and ``fakeram_*`` RAMs (ports
``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``; no write mask) and its
``fakeregfile_*`` register files (separate read and write ports, a bit write mask that the wrapper
ties high). ``wk_ram_macro_pkg`` holds the table of every such macro: word width, depth and LEF
size. For a given ``WIDTH`` and ``DEPTH`` a constant function evaluates each macro of the right
kind:

- columns = ``ceil(WIDTH / macro width)``, rows = ``ceil(DEPTH / macro depth)``;
- cost = columns x rows x the macro's footprint including the placement halo of 2 um on each side
  (the ``MACRO_PLACE_HALO`` of the flow settings);

and picks the lowest cost, then the fewest tiles, then the first in the table. Word bits are
split over the columns (the last column's upper bits are tied to zero and not read back); the
upper address bits select the row, the lower ones address the macro. A row's macros are enabled
only for an access to that row, so an access costs the power of one row. The read row is
registered and selects the row's output in the next cycle, after which one register per wrapper
holds the word (a macro's output is undefined after a write or an idle cycle). A fakeram macro
is written on ``ce_in`` and ``we_in`` and read on ``ce_in`` alone.

Sizes the core needs, and the tiling the rule gives:

================================== ========== ==================================
Array                              Size       Tiling
================================== ========== ==================================
D-cache data bank (of 8), 32 KiB   512 x 64   2 x ``fakeram_256x64`` (2 rows)
L1 tag array, one way, 128 sets    128 x 50   1 x ``fakeram7_128x64``
L2-BTB, one way, 512 sets          512 x 80   6 x ``fakeram7_256x32`` (3 columns, 2 rows)
sensor-gateway L2-BTB way          64 x 80    3 x ``fakeram7_64x28``
D-cache bank, sensor-gateway       64 x 64    3 x ``fakeram_64x22`` (``MACRO``)
I-cache data bank, sensor-gateway  32 x 64    2 x ``fakeram_32x46`` (``MACRO``)
I-cache tag array, sensor-gateway  32 x 45    1 x ``fakeram_32x46`` (``MACRO``)
================================== ========== ==================================

The files in ``rtl/common/asap7`` are the project's behavioural **simulation models** of these
technology macros, one module per macro named exactly as the macro, used by simulation, lint and
the elaboration check. The synthesis flow takes the macros' liberty and LEF views instead and
treats these modules as black boxes. The models are pessimistic: their read output is ``X`` after
a write, an idle cycle or a register-file read-write collision, so a wrapper that relied on such
a value fails its test.

wk_clock_gate: clock gate
-------------------------

Ports ``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``. ``clk_o`` is ``clk_i`` while the latched
enable is high and stays low otherwise. The enable (``en_i`` or ``test_en_i``) is captured by a
latch that is transparent while ``clk_i`` is low, so it may change anywhere in the cycle and
``clk_o`` never glitches: a gated cycle is a whole cycle. ``en_i`` must be raised in the cycle
before the first edge the gated logic needs (it is sampled at that edge). ``test_en_i`` forces the
clock on for scan. This latch is the only latch in the design; the elaboration check fails on any
other. No reset.

wk_sync: synchronizer
---------------------

Parameters ``WIDTH`` (default 1), ``STAGES`` (default 2, at least 2) and ``RESET_VALUE``
(default 0). Ports ``clk_i``, ``rst_ni``, ``d_i``, ``q_o``. A chain of ``STAGES`` flops per bit in
the destination clock; ``q_o`` follows ``d_i`` after ``STAGES`` edges. Reset (asynchronous) loads
``RESET_VALUE`` into every stage. The bits are synchronized independently, so a multi-bit input
must change at most one bit at a time (a Gray-coded pointer or a level that is stable for longer
than ``STAGES`` destination cycles).

wk_rst_sync: reset synchronizer
-------------------------------

Ports ``clk_i``, ``rst_ni`` (asynchronous), ``test_mode_i``, ``rst_no``. ``rst_no`` falls together
with ``rst_ni`` (asynchronous assertion, no clock needed) and rises at the second rising edge of
``clk_i`` after ``rst_ni`` rises (synchronous release through two flops). With ``test_mode_i``
high, ``rst_no`` is ``rst_ni`` so that the tester controls the reset directly.

wk_rst_gen: reset asserted at clock edges
-----------------------------------------

The reset of a domain whose registers other reset domains sample: its assertion, like its
release, happens at a rising edge of the domain's clock, so no receiver sees an asynchronous
change. ``wk_core`` generates its three core-clock reset domains with it (doc/integration.rst,
Resets).

============== ===== ==============================================================
Port           Dir   Meaning
============== ===== ==============================================================
clk_i          in    clock of the reset domain, free-running
rst_ni         in    reset input, asynchronous, active low; sampled as data
rcv_rst_ni     in    low: every receiver of the domain's outputs is in reset
clr_i          in    synchronous reset request from a flop of the ``clk_i`` domain
test_mode_i    in    scan mode: ``rst_no`` is ``rst_ni``
rst_no         out   reset of the domain, active low
rst_state_no   out   the reset stage's last flop: ``rst_no`` outside scan mode, for use as
                     data by another domain's synchronizer
============== ===== ==============================================================

Structure: a two-flop ``wk_sync`` samples ``!rst_ni`` (reset value 1, the request held); its
output, ORed with ``clr_i``, is the synchronous request (``clr_i``) of a ``wk_rst_sync``
without its own bypass, whose output is ``rst_state_no``; ``rst_no`` is ``rst_state_no``
behind the scan-mode bypass. The bypass gate drives the domain's whole reset net, so a
register that samples the reset as data takes ``rst_state_no``, whose path does not run
through that load. Every flop has the asynchronous reset ``rst_ni || rcv_rst_ni``
(``rst_ni`` alone in test mode); no initial value is relied upon.

Behaviour (edges are rising edges of ``clk_i``):

- ``rst_ni`` falls while ``rcv_rst_ni`` is high: ``rst_no`` falls at the third or fourth edge
  after it, never between edges. ``rst_no`` rises at the fourth or fifth edge after ``rst_ni``
  rises (with ``clr_i`` low), never between edges. ``rst_ni`` must be held low for at least
  three cycles of the running clock to be taken for certain.
- ``clr_i`` high at an edge: ``rst_no`` is low from that edge and rises at the second edge
  after ``clr_i`` is sampled low (and the request of ``rst_ni`` is low).
- ``rst_ni`` and ``rcv_rst_ni`` both low: ``rst_no`` is low at once, without a clock edge
  (power-on: no receiver is out of reset). It then rises at the fourth or fifth edge after
  ``rst_ni`` rises, whichever of the two inputs rises first. ``rcv_rst_ni`` low alone does
  nothing.
- ``test_mode_i`` high: ``rst_no`` equals ``rst_ni`` (combinational).

wk_cdc_fifo: asynchronous FIFO
------------------------------

Parameters ``WIDTH`` and ``DEPTH`` (a power of two, at least 4).

============== ===== =====================================================
Port           Dir   Meaning
============== ===== =====================================================
test_mode_i    in    scan mode: bypasses the internal reset synchronizers
wr_clk_i       in    write clock
wr_rst_ni      in    write-side reset, asynchronous
wr_valid_i     in    write request
wr_ready_o     out   write accepted at this edge if ``wr_valid_i``
wr_data_i      in    write data
rd_clk_i       in    read clock
rd_rst_ni      in    read-side reset, asynchronous
rd_valid_o     out   ``rd_data_o`` holds the oldest entry
rd_ready_i     in    entry taken at this edge if ``rd_valid_o``
rd_data_o      out   read data
============== ===== =====================================================

Both sides are valid/ready handshakes: a transfer happens at a rising edge of the side's clock
where valid and ready are both high. ``rd_valid_o`` and ``rd_data_o`` stay stable until the entry
is taken (or a reset empties the FIFO). ``wr_ready_o`` does not depend on ``wr_valid_i`` and
``rd_valid_o`` does not depend on ``rd_ready_i``.

Structure: the storage is a flop array written on the write clock at the write pointer. Each side
keeps a binary pointer and a Gray-coded copy of it in flops (one more bit than the address). Each
Gray pointer crosses to the other side through a ``wk_sync`` of two stages; only one bit of it
changes per write or read cycle, so the synchronized value is always either the old or the new
pointer. The write side is full when its pointer equals the synchronized read pointer with the two
upper bits inverted; the read side is empty when its pointer equals the synchronized write
pointer. The read side reads the storage combinationally at its pointer: this read is the only
combinational path between the domains. It is safe because an entry becomes visible to the read
side two read-clock edges after it was written, and is not written again until the read pointer
that frees it has crossed back.

Latency: an entry written at a write edge makes ``rd_valid_o`` rise at the second or third
following read edge. A slot freed at a read edge makes ``wr_ready_o`` rise at the second or third
following write edge. The round trip is about six cycles at equal clocks, so a ``DEPTH`` of 8
sustains one transfer per cycle of the slower clock; ``DEPTH`` 4 is correct but slower (the unit
test measures about 1.0 and 0.88 transfers per slower-clock cycle while the ratio drifts).

Reset protocol. A reset of either side empties the FIFO on both sides:

1. The two reset inputs are combined (AND) and the result drives one ``wk_rst_sync`` per side,
   in that side's clock. Each side's pointers, synchronizers and state are reset by its own
   synchronizer output, which falls as soon as either ``wr_rst_ni`` or ``rd_rst_ni`` falls, with no
   clock needed on either side.
2. Each side leaves reset at the second edge of its own clock after **both** reset inputs are
   high again. Both pointers, and both synchronized copies, are then zero: the FIFO is empty.
   Entries present when the reset was asserted are lost; no entry from before the reset is ever
   delivered after it.
3. ``wr_ready_o`` is low while the write side is in reset and in its first cycle after it (a flop
   that is set on the first write-clock edge after release). ``rd_valid_o`` is low while the read
   side is in reset, since both of its pointers are zero.
4. The two sides may leave reset at different times. If the write side leaves first, it can write
   while the read side is still in reset; those entries are kept, since the read side's
   synchronizer starts sampling the write pointer once it leaves reset. If the read side leaves
   first, it sees an empty FIFO until writes arrive.

A reset input needs no clock on either side and no length beyond a clean pulse that clears a
flop; it must be released without glitches. A pointer changes by more than one bit only when it is
cleared, and that happens only while the other side's copy of it is held in reset by the same
combined reset, so such a jump is never sampled as a pointer value.

Expected behaviour around a reset, as checked by the unit test: every entry accepted at a write
edge (``wr_valid_i`` and ``wr_ready_o`` high) is delivered exactly once and in order, unless a
reset of either side is asserted after it was accepted and before it was delivered, in which case
it is never delivered. While either reset input is low, ``wr_ready_o`` and ``rd_valid_o`` are
low at every edge, and once both are high again ``wr_ready_o`` rises within six write-clock
edges.

wk_fifo: synchronous FIFO
-------------------------

Parameters ``WIDTH`` and ``DEPTH`` (at least 1, any value).

============== ===== =====================================================
Port           Dir   Meaning
============== ===== =====================================================
clk_i, rst_ni  in    clock and reset (reset empties the FIFO)
flush_i        in    empties the FIFO at this edge
in_valid_i     in    push request
in_ready_o     out   push accepted at this edge if ``in_valid_i``
in_data_i      in    push data
out_valid_o    out   ``out_data_o`` holds the oldest entry
out_ready_i    in    entry taken at this edge if ``out_valid_o``
out_data_o     out   oldest entry
count_o        out   number of entries, ``$clog2(DEPTH + 1)`` bits
empty_o        out   no entry
full_o         out   ``DEPTH`` entries
============== ===== =====================================================

An entry pushed at an edge is visible on ``out_valid_o``/``out_data_o`` from the next cycle
(no fall-through from input to output). ``in_ready_o`` is ``!full_o || out_ready_i``: a push and
a pop in the same cycle are allowed when the FIFO is full. This is the one combinational path
(``out_ready_i`` to ``in_ready_o``). ``count_o``, ``empty_o`` and ``full_o`` come from registers.
``flush_i`` wins over a push and a pop in the same cycle: the FIFO is empty after the edge and
the pushed entry is dropped; a pop in that cycle still hands the head entry to the consumer.
The storage is a flop array read combinationally at the read pointer; pointers wrap at ``DEPTH``
by comparison, so any depth costs no divider.

Arbiters and encoders
---------------------

All are combinational except the round-robin arbiter's pointer. Priority chains are built as
parallel prefix (``$clog2(N)`` levels of OR) so that a wide vector, such as a 96-entry free list,
keeps a short path.

wk_arb_fixed #(N)
  ``req_i`` (N bits) to ``gnt_o`` (N bits, one-hot or zero): the lowest-index request wins.
  ``gnt_o`` is zero only when ``req_i`` is zero.

wk_arb_rr #(N)
  Ports ``clk_i``, ``rst_ni``, ``req_i``, ``accept_i``, ``gnt_o``. Round-robin: the grant goes to
  the first request at or above the priority pointer, wrapping to the lowest request. The grant is
  combinational from ``req_i``. When ``accept_i`` is high and a grant is given, the grant was
  taken and the pointer moves to the index just above the granted one; without ``accept_i`` the
  pointer holds, so a waiting request keeps the grant unless a new request of higher priority
  (nearer the pointer) arrives. A request that stays high is granted after at most N-1 accepted
  grants to others. Reset sets the pointer to index 0.

wk_onehot_to_bin #(N)
  ``onehot_i`` (one-hot or zero) to ``bin_o``, the index of its set bit (zero for zero). A
  non-one-hot input is a caller error, flagged by the checker.

wk_prio_enc #(N)
  ``req_i`` to ``idx_o``, the index of the lowest set bit, and ``valid_o`` (any bit set).

wk_find_first_n #(N, K)
  ``req_i`` to ``gnt_o[K]``: ``gnt_o[k]`` is the one-hot select of the (k+1)-th lowest set bit of
  ``req_i``, and ``valid_o[k]`` says it exists. Used where up to K entries are allocated per cycle
  (free lists, issue select). The selects are disjoint and ordered by index.

Checkers
--------

Each checker is a module with concurrent assertions bound into every instance of its cell:

- RAMs: no unknown control inputs, addresses below ``DEPTH``, ``rdata_o`` stable between reads,
  and for ``wk_ram_1r1w`` new data on a read-during-write.
- ``wk_clock_gate``: a model of the latched enable predicts ``clk_o`` at all times (no glitch,
  whole cycles only).
- ``wk_sync``: the output equals the input of ``STAGES`` edges before, outside reset.
- ``wk_rst_sync``: ``rst_no`` is low whenever ``rst_ni`` is low and rises only after two edges
  with ``rst_ni`` high (functional mode); once a reset has been seen its two flops hold 00, 01
  or 11.
- ``wk_rst_gen``: in functional mode ``rst_no`` changes only at a clock edge, except for a
  fall while ``rst_ni`` and ``rcv_rst_ni`` are both low (then it is low); it is low from the
  fourth edge with ``rst_ni`` low and high from the fifth with ``rst_ni`` high and ``clr_i``
  low, low after an edge with ``clr_i`` high; once reset, a fall at an edge needs ``clr_i`` at
  that edge or ``rst_ni`` low at the second or third edge before, a rise ``rst_ni`` high at
  the second and third edges before and ``clr_i`` low at that edge and the one before; in test
  mode ``rst_no`` is ``rst_ni``.
- ``wk_cdc_fifo``: each Gray pointer changes by at most one bit per edge of its clock; the
  occupancy each side sees stays within 0 to ``DEPTH`` (no write when full, no read when empty);
  ``rd_valid_o`` and ``rd_data_o`` stable until taken; no ``wr_ready_o`` and no ``rd_valid_o``
  in reset; once both sides have seen a reset: a reset input resets both sides, the Gray copies
  match the binary pointers, each pointer moves by at most one per edge, the total occupancy
  stays within ``DEPTH``, each synchronizer stage holds a pointer no newer than the stage
  before it, and a tracked word (the first written while none is tracked) stays in its slot
  and is read out in order and unchanged.
- ``wk_fifo``: count within 0 to ``DEPTH``, count changes by push minus pop, flags agree with the
  count, output stable until taken unless flushed; the pointers stay below ``DEPTH`` and the
  write pointer is the read pointer plus the count; a tracked word (the first pushed while none
  is tracked) stays in its slot and comes out in order and unchanged.
- Arbiters: grant one-hot or zero, a subset of the requests, non-zero when any request is set;
  fixed priority gives the lowest index (also as the expression ``req & (~req + 1)``); the
  round-robin grant is the first request at or above the pointer, the pointer mask is well
  formed and moves just above the grant on accept only, and no request waits through N
  accepted grants to others.
- Encoders: ``wk_onehot_to_bin`` input one-hot or zero, and then the output is the index of the
  set bit; ``wk_prio_enc`` valid equals any request and the index is that of the lowest set bit
  (0 when none); ``wk_find_first_n`` selects one-hot or zero, disjoint, subsets of the request,
  in index order, each equal to the (k+1)-th lowest set bit.

The same properties, with the inductive invariants they need, are proved by SymbiYosys for the
configurations the core instantiates (``make formal``, ``doc/testplan.rst``, Formal proofs);
the checkers hold their concurrent twins.

Unit tests
----------

Each test is a self-checking Verilator testbench with assertions on, started from random initial
state (``+verilator+rand+reset+2``) on a fixed seed, registered in ``dv/unit/<name>/test.mk``.
Expected values come from reference models in the testbench, written from this section.

common_cdc_fifo
  Two FIFOs (``DEPTH`` 4 and 8) with their own traffic. Each clock's half period sweeps up and
  down between 300 ps and 1,200 ps by a few picoseconds per cycle, at different rates, so the
  ratio drifts slowly across the whole range from 1:4 to 4:1. Valid and ready are random with
  probabilities that change in phases (bursts, back-pressure, idle). Resets of the write side,
  the read side or both are asserted at random times under traffic. A scoreboard queue checks
  order, loss and duplication, with the reset rule above (entries accepted before a reset
  assertion are dropped from the queue). It also checks ``wr_ready_o`` and ``rd_valid_o`` low
  during reset, ``wr_ready_o`` back within six edges after reset, and that everything written
  after the last reset drains at the end. A streaming phase (both sides always ready, no reset)
  measures transfers per cycle of the slower clock over 50 ns windows and requires at least 0.95
  for ``DEPTH`` 8.

common_fifo
  ``DEPTH`` 1, 3 and 4 against a queue model with random push, pop and flush and two resets
  under traffic, checking every output in every cycle, including push and pop together when
  full.

common_arb
  ``wk_arb_fixed`` and ``wk_arb_rr`` for N of 1, 3, 5 and 8 against reference models (lowest
  index; first request from the pointer with the pointer moving only on accept), with random
  requests and accepts and a reset under traffic; for the round-robin arbiter, no request waits
  through more than N-1 accepted grants to others, and the longest wait seen must reach N-1.

common_ram
  ``wk_ram_1p`` and ``wk_ram_1r1w`` at flop sizes and at macro-tiled sizes (several rows and
  columns, a depth that is not a power of two, a width that leaves unused macro bits, ``MACRO``
  set below the flop limit) against an
  associative-array reference, with random requests, writes and addresses, checking the read
  data after each read and its hold through idle and write cycles, and new data on read-during-
  write.

common_enc
  ``wk_onehot_to_bin``, ``wk_prio_enc`` and ``wk_find_first_n`` against reference loops,
  exhaustively for small N and randomly for N = 96.

common_clk
  ``wk_clock_gate`` (clock passes or stops for whole cycles only, test enable forces it on, enable
  changes at random times in the cycle), ``wk_sync`` (latency and reset value) and
  ``wk_rst_sync`` (asynchronous assertion, release after two edges, test-mode bypass).
