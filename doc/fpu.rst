Floating-point unit
===================

The FPU (``rtl/fpu``) executes the F and D extensions: IEEE 754 double precision with single
precision NaN-boxed in the 64-bit registers. Status: specified; the RTL is not built yet (see
``known_issues.rst``): the decoder raises illegal instruction for every F and D encoding, misa
reports neither, and ``mstatus.FS`` reads Off. The FP rename map, free list, FP issue queue and
FP register file are built and wait for this unit.

Pipelines
---------

The FP issue queue issues one op per cycle to one of:

* **FMA pipeline**, five stages, pipelined: fadd, fsub, fmul, fmadd, fmsub, fnmadd, fnmsub in
  both formats. F1 unpack and exponent compare, F2 and F3 the 53x53 multiply as partial
  products reduced by carry-save adders (split so each stage holds a 27x27 equivalent), F3
  alignment of the addend, F4 the 161-bit add and leading-zero anticipation, F5 normalise,
  round and pack. All rounding modes, all five flags, subnormal inputs and outputs in
  hardware (no trap, no microcode).
* **Short ops**, two stages: sign injection, min/max, compares, classify, moves between
  register files and the conversions (integer to FP and FP to integer, single to double and
  back), with their flags.
* **Divide and square root**, iterative (radix 4 SRT with a redundant remainder, one
  quotient digit pair per cycle), both formats, all rounding modes and flags; one at a time,
  result-bus slot arbitrated with the FMA pipeline like the integer divider.

Results go on result bus 4 (``wk_wb_t`` with ``fp`` set for FP destinations, clear for
compares, classify, moves to integer and conversions to integer) and complete on ROB port 5
with the accrued exception flags, which the ROB ORs into ``fflags`` at commit. The rounding
mode is the instruction's, or ``frm`` for the dynamic mode; an invalid ``frm`` with the dynamic
mode makes the op illegal at the ROB (the decoder already rejects the reserved static modes).

FS and clock gating
-------------------

``mstatus.FS`` Off makes every FP instruction and the FP CSRs illegal; any write of an FP
register or ``fflags`` sets FS to Dirty. The power controller gates the FPU clock when FS is
Off or when no FP op is in the FP queue or the pipelines, raising the enable a cycle before
an op issues.

Verification
------------

A unit testbench compares every operation against Berkeley SoftFloat (the library inside the
Spike package) through DPI-C on random and corner operands (zeros, infinities, NaNs of both
kinds, subnormals, rounding boundaries) in every rounding mode, checking results and flags.
