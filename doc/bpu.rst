Prediction unit
===============

The prediction unit ``wk_bpu`` (``rtl/bpu``) predicts one fetch block per cycle and writes it
into the fetch target queue (``wk_ftq``, see the FTQ section). It holds the L1-BTB, the L2-BTB,
the bimodal direction predictor, the return stack and the speculative history, and it repairs
its speculative state from the checkpoints that the FTQ keeps for every block. It runs on
``clk_i`` with the synchronized active-low reset ``rst_ni``. Sizes are parameters that default
from ``wk_cfg_pkg`` and are checked at elaboration.

.. contents::
   :local:

Scope of this release
---------------------

Built: the L1-BTB, the L2-BTB with its P2 to P4 override, victim path and per-set
replacement, the bimodal predictor, the TAGE-class direction predictor and the indirect target
predictor with their P3 override, the return stack with checkpoint repair, the speculative
global and path history, next-PC selection, training from the FTQ and BTB correction from
decode-time resteers, and the attachment of the L1-BTB prefetcher (``wk_btbpf``, its own
section): the prefetch buffer probed in P1 beside the L1-BTB, the wait for a reserved buffer
entry, the promotion of buffer hits into the L1-BTB, the triggers, the copy of every L1-BTB
write and the prefetcher's share of the L2-BTB port; the L3-BTB (edge-application only: a
configuration parameter, absent in sensor-gateway) with its P5 override, its victim path from
the L2-BTB and its prefetch port (`L3-BTB`_).

Fetch blocks
------------

A fetch block starts at its start PC ``S`` (any 2-byte aligned address) and lies within the
32-byte region of ``S``. A prediction gives at most one branch for the block, the one recorded
in the BTB entry of ``S``:

* **predicted taken** (``taken`` = 1): the block ends with the branch at parcel offset
  ``br_off`` (a 4-byte branch in the last parcel takes its upper half from the next region);
  the next block starts at ``target``;
* **not taken, or no branch**: the block runs to the end of the 32-byte region; the next block
  starts at the next 32-byte boundary, ``{S[63:5] + 1, 5'b0}`` (*fall-through*). A conditional
  branch predicted not taken does not end the block.

The BTBs are indexed by ``S`` and hold one branch per block. Never-taken branches get no entry.

Pipeline and timing
-------------------

======= ===============================================================================
stage   work in the cycle (2.5 ns)
======= ===============================================================================
P1      PC register ``pc_p1``: L1-BTB set read (flops) and tag compare of all ways, way
        select, in parallel the prefetch-buffer probe (16-entry compare and select),
        bimodal counter read (flops), return-stack top read, next-PC select, the
        redirect priority mux into ``pc_p1``, the FTQ entry write and the return-stack and
        history update at the end of the cycle. In parallel: the index and tag hashes of the
        four TAGE tables and of the two indirect target tables from ``pc_p1`` and the history
        registers, and their RAM read requests (enabled by the L1-BTB entry's type and
        alternate bit)
P2      the P1 block's pipeline register; for an L1-BTB and prefetch-buffer miss, the L2-BTB
        read request (address from this register into the four way RAMs) and, in parallel, the
        L3-BTB read request (also for a block waiting for a reserved buffer entry); the
        promotion of a
        prefetch-buffer hit into the L1-BTB (U-stage request). TAGE and indirect-table RAM
        access; the read words are registered into P3
P3      the L2-BTB RAMs' read data; registered into P4 (four ways); the L3-BTB RAMs' read
        data, registered into the L3-BTB's compare stage; for a block waiting for a
        reserved prefetch-buffer entry, the check of that entry, registered into P4. TAGE tag
        compares, provider and alternate select, final direction; indirect tables' tag
        compares, provider and alternate select, target compare; the P3 override redirects P1 at the end of the cycle and writes the FTQ
        entry's predictor metadata (and, on an override, its branch)
P4      partial-tag compare of the four ways, way select, direction and target; the override
        redirects P1 at the end of the cycle and corrects the FTQ entry; the hit is copied into
        the L1-BTB (request registered for the U stage). For an L2-BTB miss, the L2 way that
        an L3-BTB hit would be copied into (from the words just compared), registered into P5.
        L3-BTB: partial-tag compare and way select of the words read in P3, registered into P5
P5      (L3-BTB only) the registered L3-BTB answer of a block that missed the L1-BTB, the
        arrived prefetch-buffer entries and the L2-BTB (and found no waited-for entry): the
        override redirects P1 at the end of the cycle and corrects the FTQ entry; the hit is
        copied into the L1-BTB and the L2-BTB
U       L1-BTB update stage (write side): set read, tag compare, hit or victim choice, write at
        the end of the cycle, victim into the L2 write queue
T       training stage of the TAGE and indirect tables: the training message accepted in the
        previous cycle is registered; its index and tag hashes are recomputed from the
        checkpointed history, the update and allocation rules choose the writes, the RAM write
        ports are driven at the end of the cycle
======= ===============================================================================

Throughput and latency, all from the definitions below:

* One prediction per cycle while the FTQ accepts: a block predicted in cycle *t* has its
  successor predicted in *t+1*, also after an L1-BTB taken hit (no bubble).
* L2-BTB hit after an L1-BTB miss: the block missed in P1 at *t*; its taken successor is
  predicted in *t+4*. The three predictions made in *t+1* to *t+3* (fall-through path) are
  squashed: **three bubbles**. A hit that predicts not taken leaves them in place (no bubble).
* L3-BTB hit after an L1-BTB and L2-BTB miss (edge-application): the block missed in P1 at
  *t*; its taken successor is predicted in *t+5*; the four predictions of *t+1* to *t+4* are
  squashed: **four bubbles** (the requirement of the next release: at most five).
* P3 override (TAGE direction or indirect target differs from P1's): the block predicted in
  P1 at *t* is overridden at the end of *t+2*; its corrected successor is predicted in *t+3*.
  The two predictions made in *t+1* and *t+2* are squashed: **two bubbles**. A P3 lookup that
  agrees with P1 costs nothing.
* External redirect (flush, mispredict, resteer) seen in cycle *r*: P1 predicts the block at
  the redirect PC in *r+1*; the FTQ can offer it to the fetch unit in *r+2*.

Estimated paths at the slow corner (budget: a 32-bit add takes about 1.1 ns):

* **P1 (critical, about 1.8 ns without the prefetch buffer, 1.95 ns with it; see the L1-BTB
  prefetcher section for the probe's share):** ``pc_p1`` to the set index (one XOR), 16:1 set mux of the
  four ways with its fan-out buffering, one 59-bit equality compare per way, 4:1 one-hot way
  select of type, offset and target, taken decision (type decode with the bimodal bit), 3:1
  next-PC mux (target, return-stack top, fall-through), 5:1 redirect priority mux, ``pc_p1``.
  The FTQ write data and write enables take the same path minus the last two muxes. In
  parallel, and not longer: the bimodal 2048:1 read mux (11 levels plus index buffering), the
  return-stack top (16:1 mux from the pointer register), the fall-through increment of
  ``pc_p1[63:5]`` (59-bit incrementer from the register, so no adder is in series with the
  compare) and the return address of a call (a 5-bit add of the offset and the choice between
  ``pc_p1[63:5]`` and its increment).
* P2 (about 0.4 ns plus RAM setup from the P2 register; about 1.6 ns plus RAM setup through
  the P4 override that withdraws the request of a killed block): register, set-index XOR, port
  arbitration against the write queue and the prefetcher, RAM address and request pins.
* P3: RAM access and the wrapper's row mux, into the P4 registers.
* P1 TAGE and indirect index (about 0.5 ns plus RAM setup, not in series with the L1-BTB
  path): each folded history bit is the XOR of at most eight history bits (a 64-bit history
  folded into at least 8 bits; the 32-bit path history into an indirect index of at least 4
  bits: at most eight), three XOR2 levels, then one XOR with the PC fold, into the RAM address
  pins. The read
  enables come from the selected L1-BTB way's type and alternate bit (about 1.4 ns, the
  way-select point of the P1 path, before the next-PC muxes) ANDed with the enable bits.
* P2 (TAGE): RAM access (macro clock-to-output, or the flop wrapper's registered read of a
  128:1 or 512:1 mux done at the end of P1), into the P3 registers.
* P3 (about 1.3 ns to the override decision, 2.2 ns with the FTQ pointer update): four 9-bit
  tag compares (0.25 ns), the 4-way longest-hit priority and the 4:1 counter mux of provider
  and alternate (0.4 ns), the weak-counter test and the final direction (0.2 ns), the compare
  with the P1 direction, the kill by a P4 squash of the same cycle (``squash_p4``, ready at
  about 1.2 ns), the redirect priority mux into ``pc_p1`` and the history restore mux. The
  indirect tables' two 9-bit tag compares, the 2:1 provider select and the 63-bit target
  equality with the P1 target (0.9 ns) run in parallel, as does the alternate compare of the
  metadata.
  The FTQ's override position, distance compares and ``tail``/``fch`` update add about
  1.0 ns after the override decision.
* T (about 1.2 ns): registered message, hashes (0.5 ns), rule decisions from the registered
  metadata (0.4 ns), RAM write address, data and enables.
* P4 (about 1.2 ns): four 8-bit compares, lowest-way priority, 4:1 way select, taken
  decision, target mux, redirect priority mux into ``pc_p1``; FTQ correction write.
* External redirect (about 1.6 ns, the FTQ's share included): the FTQ's priority among flush,
  mispredict and resteer, its 16:1 checkpoint and start-PC mux, the return-address increment,
  the return-stack and history write; the redirect PC to ``pc_p1``. This assumes
  ``wk_flush_t``, ``wk_br_update_t`` and ``wk_resteer_t`` come from registers of their units.
* U (about 1.4 ns): registered request, 16:1 set mux, four 59-bit compares, way choice, write
  enables of the L1-BTB flops.

Structures
----------

Index and tag functions
~~~~~~~~~~~~~~~~~~~~~~~

All three tables are indexed by the block start PC ``S`` with the same fold, which spreads
blocks that start inside a region over different sets:

  ``fold_W(S)``: bit *i* (0 <= *i* < W) is ``S[5+i] ^ S[1+i]`` for *i* < 4 and ``S[5+i]`` for
  *i* >= 4.

============= ============================== ========================================
table         index                          tag
============= ============================== ========================================
L1-BTB        ``fold_S1W(S)``, S1W = log2    ``{S[63:5+S1W], S[4:1]}`` (63 - S1W bits):
              (L1 sets)                      a full tag, the set recovers the rest
L2-BTB        ``fold_S2W(S)``, S2W = log2    partial tag ``S[5+S2W +: PTAG_W] ^``
              (L2 sets), S2W >= 4            ``(S[4:1] << (PTAG_W - 4))`` (the start
                                             parcel in the four high bits: no two
                                             blocks of one aligned 2^(1+S2W+PTAG_W)-
                                             byte window alias)
Bimodal       ``fold_BW(S)``, BW = log2      none
              (BIMODAL_ENTRIES), BW >= 4
TAGE table    ``fold_IW(S) ^ hfold(ghist,``  ``S[5+IW +: TW] ^ hfold(ghist, L_t, TW)``
*t*           ``L_t, IW)``, IW = log2        ``^ (hfold(ghist, L_t, TW-1) << 1)``
              (TAGE_ENTRIES)                 (TW = TAGE_TAG_W)
Indirect      ``fold_JW(S) ^ pfold(phist,``  ``S[5+JW +: JT] ^ pfold(phist, M_t, JT)``
table *t*     ``M_t, JW)``, JW = log2        ``^ (pfold(phist, M_t, JT-1) << 1)``
              (ITTAGE_ENTRIES / 2)           (JT = ITTAGE_TAG_W)
============= ============================== ========================================

The history fold ``hfold(h, L, W)`` (W-bit result) cuts the youngest ``L`` bits of a history
register into W-bit chunks and XORs them: bit *j* (0 <= *j* < W) is the XOR of ``h[k*W + j]``
over every *k* >= 0 with ``k*W + j < L``. ``<< 1`` is a shift by one within TW bits (the top
bit is dropped, bit 0 is zero). The TAGE history lengths are ``L_t`` = 8, 16, 32, 64 for
tables *t* = 0 to 3 (``TAGE_HIST_LEN`` in ``wk_bpu_pkg``); ``PHIST_W`` = 32.

The path-history fold ``pfold(h, M, W)`` (W-bit result) places the youngest ``M`` bits of the
path history by entry: history bit *i* belongs to entry *k* = *i* / 4 (``PATH_BITS`` = 4 bits
per taken branch) as its bit *b* = *i* mod 4, and enters result bit (*k* x 2 + *b*) mod W
(``PATH_STRIDE`` = 2, half an entry); bits that land on one position are XORed. A plain fold
(offset *k* x 4) into 8 bits would put entry *k* exactly on entry *k* + 2: the dispatch jump
of an interpreter loop, which is every other taken branch, would cancel itself and the
handlers' branches would be reduced to the XOR of their codes (measured: 16 contexts of one
dispatch on 8 indices). With half-entry offsets, entries *k* and *k* + 2 lie side by side.
The history lengths of the indirect tables are ``M_t`` = 16 and 32 bits (the last 4 and 8
taken branches; ``itc_hist_len`` in ``wk_bpu_pkg``).

================= ======================= ========================
size              edge-application        sensor-gateway
================= ======================= ========================
L1-BTB            16 sets x 4 ways,       4 sets x 4 ways,
                  index S[8:5]^S[4:1],    index S[6:5]^S[2:1],
                  tag 59 bits             tag 61 bits
L2-BTB            512 sets x 4 ways,      64 sets x 4 ways,
                  partial tag S[21:14]    partial tag S[18:11]
                  ^ S[4:1]                ^ S[4:1]
L3-BTB            2048 sets x 4 ways,     none (``L3BTB_ENTRIES``
                  index fold_11(S) =      = 0: nothing is
                  S[15:5]^S[4:1],         generated)
                  partial tag S[23:16]
                  ^ S[4:1]
Bimodal           2048 counters, flops    512 counters, flops
Return stack      16                      8
TAGE tables       4 x 512 entries, tag 9  4 x 128 entries, tag 8
                  bits (S[22:14]), 12-bit bits (S[19:12]), 11-bit
                  word in 4 fakeregfile   word in flops; u: 128 x
                  128x64 macros each; u:  2 bits in flops
                  512 x 2 bits in flops
Indirect tables   2 x 128 entries, tag 9  2 x 16 entries, tag 8
                  bits (S[20:12]), 73-bit bits (S[16:9]), 72-bit
                  word in 2 fakeregfile   word in flops; counters
                  128x64 macros each;     16 x 4 bits in flops
                  counters 128 x 4 bits
                  in flops
Global history    64 bits                 64 bits
Path history      32 bits                 32 bits
================= ======================= ========================

BTB data
~~~~~~~~

Both BTBs store, per block, ``wk_bpu_btb_data_t`` (72 bits): ``br_type`` (``wk_br_type_e``),
``br_off`` (``wk_fetch_off_t``, the branch's PC[4:1]), ``br_rvc`` (the branch is a 16-bit
instruction; used for the return address of a call), ``target`` (PC[63:1]) and ``alt`` (the
alternate-direction bit). Type ``BR_NONE`` in an L1-BTB entry is a *negative entry*: the block
is known to hold no predicted branch (written by a decode-time invalidation, see
`Training and BTB updates`_); it predicts fall-through and suppresses the L2-BTB lookup.

L1-BTB (``wk_bpu_l1btb``)
  Flops. Per entry: ``valid`` (reset to 0), the tag, the data and an L2 way hint
  (``l2_valid``, ``l2_way``: the entry came from that way of the L2-BTB, which still holds a
  copy). Per set a round-robin pointer (reset to 0). One read port for P1 and one
  lookup-and-write port for the U stage. The U stage never creates a second entry with the same
  tag in a set, so a P1 lookup hits at most one way.

L2-BTB (``wk_bpu_l2btb``)
  One ``wk_ram_1p`` per way, ``L2 sets`` words: ``valid``, the partial tag, the data and the
  L3 key ``l3key`` (the L3-BTB set and partial tag of the block, ``L3_KEY_W`` = 19 bits in
  edge-application, one bit tied to zero without an L3-BTB: 100 and 82 bits). Tiled from
  macros by the wrapper in both configurations (edge-application: six ``fakeram7_256x34`` per
  way, where the 81-bit word without the key took six ``fakeram7_256x32``; sensor-gateway:
  three ``fakeram7_64x28`` per way, as before). Per set a three-bit tree pseudo-LRU
  (``wk_bpu_l2btb_repl``, flops) chooses the way for a victim without a hint. A write queue of
  four entries holds pending writes (set, word, kind, way); `L2-BTB and L3-BTB write queues`_.

L3-BTB (``wk_bpu_l3btb``, ``L3BTB_ENTRIES`` > 0)
  One ``wk_ram_1p`` per way, ``L3 sets`` words of 81 bits (``valid``, partial tag, data); in
  edge-application 2048 x 81 per way, tiled by the wrapper from three ``fakeram7_2048x39``
  macros per way (12 macros, an existing shape of the platform list). A two-bit replacement
  counter (flops) chooses among full sets; a write queue of four entries with a one-entry
  input hold register; `L3-BTB`_.

Bimodal (``wk_bpu_bimodal``)
  ``BIMODAL_ENTRIES`` 2-bit saturating counters, predict taken when the upper bit is set.
  Up to 4,096 bits (both configurations) a flop array, reset to 01 (weakly not taken), read in
  P1 with the index of ``pc_p1``. Above 4,096 bits a ``wk_ram_1r1w`` read with the index of the
  PC being loaded into ``pc_p1`` (so the word is on the RAM output in P1), initialized to 01 by
  a sweep after reset during which P1 reads 01 and training writes are dropped.

Return stack (``wk_bpu_ras``)
  ``RAS_ENTRIES`` words of PC[63:1] plus a valid bit each (reset to 0), and a pointer ``ptr``
  (reset to 0) at the top word. Circular: overflow overwrites the oldest word, underflow
  wraps. The top is ``stack[ptr]``.

Speculative history (``wk_bpu_hist``)
  ``ghist`` (``GHIST_W`` = 64 bits, reset to 0): one bit per predicted block whose applied
  branch is conditional, the direction, the youngest in bit 0. ``phist`` (``PHIST_W`` = 32
  bits, reset to 0): four bits per block whose applied branch is taken (any type), the
  youngest in bits [3:0]: ``phist = {phist[27:0], br_pc[4:1] ^ br_pc[8:5]}`` with ``br_pc``
  the branch's PC. Both registers are updated by the block effect of step 5 below and restored
  from the checkpoint by every repair. No folded-history register is kept: the folds of the
  `Index and tag functions`_ are computed in P1 from these two registers (at most eight
  inputs per folded bit at these lengths, see `Pipeline and timing`_), so a repair restores
  the history registers and the folds follow in the same cycle.

Checkpoint ``wk_bpu_ckpt_t``
  ``{ras_ptr, ras_top_valid, ras_top, ghist, phist}``: the return-stack pointer, the valid bit
  and word at the pointer, and both histories, all as they were *before* the block's own
  effect. P1 writes it into the block's FTQ entry.

TAGE tables (``wk_bpu_tage``)
  ``TAGE_TABLES`` = 4 tagged tables of ``TAGE_ENTRIES`` entries. Each table is one
  ``wk_ram_1r1w`` of words ``{tag, ctr}`` (``ctr``: 3-bit counter, predict taken when
  ``ctr[2]``; weak when 3 or 4) and one ``wk_ram_1r1w`` of 2-bit useful counters ``u``, so that
  a useful-bit decrement writes ``u`` without knowing the word. An initialization sweep after
  reset writes every word to ``{tag 0, ctr 3}`` and every ``u`` to 0: row *r* in the *r*-th
  cycle after the reset release (*r* = 0 to ``TAGE_ENTRIES`` - 1, ``tage_sweep`` high in those
  cycles); during it no lookup is made and training is dropped (an initial word that happens to match a tag is weak with
  ``u`` = 0, so the alternate prediction is used, see below).

Indirect target tables (``wk_bpu_ittage``)
  An ITTAGE-class predictor: ``ITC_TABLES`` = 2 tagged tables of ``ITTAGE_ENTRIES`` / 2
  entries each, direct-mapped, indexed by the block PC and the youngest ``M_t`` bits of the
  path history (table 0 the 16-bit, table 1 the 32-bit history). Per table a ``wk_ram_1r1w``
  of words ``{valid, tag, target[63:1]}`` and a ``wk_ram_1r1w`` of counter words ``{u, conf}``
  (2-bit useful counter, 2-bit confidence), written together with the word or alone. The
  short table learns a target that follows from the last two dispatches; the long one
  separates the contexts that collide or alias in the short one. Its own sweep
  (``itc_sweep``, ``ITTAGE_ENTRIES`` / 2 cycles from the reset release, both tables in
  parallel) writes ``valid`` = 0 and the counters to 0 everywhere; no lookup and no training
  during it.

Prediction in P1
----------------

For the block at ``S = pc_p1``, with ``hi = S[63:5]``:

1. **L1-BTB lookup**: ``hit`` when a way of set ``fold_S1W(S)`` is valid and its tag equals
   the tag of ``S``; ``e`` is its data. Otherwise, when the prefetch-buffer probe of ``S``
   hits an arrived entry, ``hit`` = 1 and ``e`` is that entry's data (the L1-BTB wins when both
   hold the block). ``br_valid = hit && e.br_type != BR_NONE``.
2. **Direction**: ``taken = br_valid && (e.br_type != BR_COND || ctr[1])`` with ``ctr`` the
   bimodal counter at ``fold_BW(S)``.
3. **Target**: for ``BR_RET`` the return-stack top when its valid bit is set, else
   ``e.target``; for every other type ``e.target``.
4. **Next PC**: ``taken ? target : {hi + 1, 5'b0}``.
5. **Effect** on the speculative state (the same function is used by every repair below), for a
   branch of type ``t``, direction ``d`` at ``br_pc = {hi, br_off, 1'b0}``:

   * ``BR_COND``: ``ghist = {ghist[GHIST_W-2:0], d}``;
   * any type with ``d`` (taken): ``phist = {phist[PHIST_W-5:0], br_pc[4:1] ^ br_pc[8:5]}``
     (in addition to the rows below);
   * ``BR_CALL``, ``BR_ICALL`` (with ``d``): push the return address ``br_pc + (br_rvc ? 2 :
     4)``: ``ptr = ptr + 1``, then that address and a set valid bit into ``stack[ptr]``;
   * ``BR_RET`` (with ``d``): pop, ``ptr = ptr - 1``;
   * otherwise nothing.

   An indirect call that also pops (``jalr`` with both link registers) is treated as a push.

6. **FTQ entry** ``wk_bpu_pred_t``: ``start_pc = S``, the branch ``wk_bpu_br_t``
   (``br_valid``, ``br_type`` or ``BR_NONE``, ``br_off``, ``br_rvc``, ``alt``, ``taken``,
   ``target`` = the next PC when taken), the counter ``ctr`` and the checkpoint.
7. **Lookups of the P3 predictors** (read requests; the results are used in P3):

   * TAGE lookup ``tage_look = tage_en_i && !tage_sweep && br_valid && e.br_type == BR_COND &&
     e.alt``: the four tables are read at ``idx_t`` (tag/counter word and ``u``), and the
     four tags ``tag_t`` are computed, from ``S`` and ``ghist`` (before the block's effect);
   * indirect lookup ``itc_look = ittage_en_i && !itc_sweep && br_valid && e.br_type`` is
     ``BR_IJUMP`` or ``BR_ICALL`` (never ``BR_RET``, which keeps the return stack): the
     two indirect tables are read at their indices, from ``S`` and ``phist``.

   The two are exclusive (one branch per block). Both flags and the computed tags move to P2
   with the block when it is accepted; the RAM words are read in every cycle with a lookup,
   accepted or not (a held block reads again).

The block is enqueued (``bpu_ftq_enq_valid_o``) in every cycle after the first cycle after
reset, unless a P4 or P3 override is taken in that cycle. The FTQ accepts it when it is not full
and no external redirect is in the cycle. When it is accepted, ``pc_p1`` takes the next PC, the
effect is applied and the block moves to P2 with its FTQ index (``ftq_bpu_enq_idx_i``).
Otherwise ``pc_p1`` holds, the state is unchanged, and the payload may change in the next cycle
(the L1-BTB or the bimodal may have been written): the FTQ samples it only on a transfer.

After reset ``pc_p1`` is loaded with ``boot_pc_i`` in the first cycle; P1 predicts from the
second cycle.

L2-BTB lookup and P4 override
-----------------------------

Each accepted block moves through P2, P3 and P4 in consecutive cycles (they never stall),
unless killed (see `Redirects and repair`_). For a block that missed the L1-BTB and the
prefetch buffer (no arrived entry, no reserved entry) and that no P4 override kills in the
same cycle, P2 reads set ``fold_S2W(S)`` of all four ways, if the port is granted (a killed
block's lookup would be discarded, so its cycle goes to the prefetcher or the write queue;
during a chain of L1-BTB misses, where every fourth cycle holds an override, this keeps the
write queue from filling and taking a lookup that is needed):

======== ==========================================================================
priority L2-BTB port use in a cycle (``PORT_WAIT`` = 4)
======== ==========================================================================
1        initialization sweep after reset (every way written at one set per cycle)
2        write queue full: its oldest write (the P2 lookup of this cycle is not made)
3        the oldest queued write, when it has waited ``PORT_WAIT`` cycles or more
4        the prefetcher's read, when it has waited ``PORT_WAIT`` cycles or more
5        the P2 demand lookup
6        the prefetcher's read
7        the oldest queued write (the queue head's probe read or write)
======== ==========================================================================

In priorities 2, 3 and 7 "write" is the queue head's port operation: its probe read for an
``ALLOC`` or ``MATCH`` entry not yet probed, else its write; a head waiting for its probe
answer does not request the port (`L2-BTB and L3-BTB write queues`_).

A block whose lookup is not made, or that hit the L1-BTB or the prefetch buffer, passes P3 and
P4 without effect. A block whose P1 probe found a reserved prefetch-buffer entry makes no lookup
and waits for it: in P3 it checks the entry, and a hit (arrived, same block) is used in P4 as an
L2-BTB hit with the entry's data and L2 way (all rules below apply). The prefetcher's reads use
the same RAM pipeline: granted in a cycle, data in the next, compared in the one after with the
rule below, answered to the prefetcher. In
P4, way *w* hits when its word is valid, its type is not ``BR_NONE``, its partial tag equals
``S[5+S2W +: PTAG_W]`` and its ``br_off`` is at least ``S[4:1]`` (a block's branch never lies
before the block's start: an earlier one belongs to another block of the region, and taking it
would skip the instructions from the start); the lowest hitting way wins. For a hit with data ``e``:

* the corrected branch is computed as in P1 steps 2 and 3, with the counter ``ctr`` and the
  return-stack top of the block's own checkpoint (both carried from P1);
* **correction**: ``bpu_ftq_ovr_o`` carries the FTQ index and the corrected branch;
  ``squash`` is set when the corrected branch is taken (P1 predicted fall-through, so only a
  taken hit changes the next block);
* **override** (``squash``): the three younger blocks (in P3, P2 and the P1 enqueue of this
  cycle) are killed, ``pc_p1`` takes the corrected next PC, the return stack and history are
  restored from the block's checkpoint and the corrected effect is applied (step 5);
* **no squash** (a conditional predicted not taken): the FTQ entry is corrected and nothing
  else changes; in particular the history does not receive that block's bit;
* **copy**: the hit is written into the L1-BTB through the U stage with the way as hint;
* **trigger**: the block, its entry and the P4 direction go to the prefetcher as an initial
  trigger;
* events: ``EVT_L1BTB_DEMAND_MISS`` for every P4 hit (own lookup or waited-for buffer entry),
  ``EVT_L2BTB_OVERRIDE`` for every override, one cycle later on ``bpu_evt_o``.

A P2 block (not killed) whose P1 prediction came from the prefetch buffer is promoted into the
L1-BTB (a ``WRITE`` with the entry's L2 way as hint), counted as ``EVT_PFB_HIT`` and, when no
P4 trigger is in the same cycle, sent as an initial trigger with its P1 direction.

L2-BTB replacement: per set, a three-bit tree pseudo-LRU (flops, ``L2 sets`` x 3 bits, reset to
zero) of ``wk_bpu_l2btb_repl``. A hit compared in P4 (demand or prefetch) and every write make
their way the most recent of their set. A victim without a hint is an ``ALLOC`` of the write
queue: it rewrites an older copy of the block when its set holds one, else takes an invalid
way, a ``BR_NONE`` way or the pseudo-LRU way of its set, in that order (`L2-BTB and L3-BTB
write queues`_). This replaces a round-robin pointer shared by all sets, with which a set's
victim could overwrite the entry just written into it.

A partial-tag false hit installs another block's branch for ``S``. Its cost is bounded: the
fetch unit's decode-time resteer or the branch unit corrects it, and the resteer turns the
entry into a negative entry. No architectural state depends on a prediction.

L2-BTB and L3-BTB write queues
------------------------------

Each of the two RAM levels has one write queue of ``WQ_DEPTH`` = 4 entries (flops, a FIFO;
only its head uses the port). An entry is ``{set, word, kind, mask}``; the kinds are:

``HINT``
  Write ``word`` into the one way given by ``mask`` (one port cycle). L2-BTB only: an L1-BTB
  victim with an L2 way hint, a stale-copy write of an L1-BTB entry with a hint, and the copy
  of an L3-BTB hit (its way chosen in P4, below).
``ALLOC``
  Insert ``word``: the head first makes a **probe read** of its set (all ways, one port
  cycle); its answer is the set's words two cycles later (the cycle in which a lookup's words
  are compared). Then ``mask`` = every way whose word is valid with the word's partial tag
  (an older copy of the block, or of an alias with the same partial tag: all are
  overwritten, so no set holds two words with one partial tag after the write); if none, one
  way, the **allocation way**: the lowest way whose word is invalid, else the lowest way whose
  word has type ``BR_NONE`` (a removed copy), else the level's replacement choice (L2-BTB: the
  set's pseudo-LRU way when the answer is registered; L3-BTB: the replacement counter, which
  then advances by one). The write of ``mask`` is a second port cycle, at the earliest in the
  cycle after the answer. In the L2-BTB, the word displaced from an allocation way that is
  valid and not ``BR_NONE`` is an **L2-BTB victim**: sent to the L3-BTB in the cycle of the
  probe answer (not at the write) as an ``ALLOC`` with set and partial tag from its ``l3key`` (when the L3-BTB exists and is enabled; else it is
  lost as before). L2-BTB ``ALLOC``: an L1-BTB victim without a hint. L3-BTB ``ALLOC``: an
  L2-BTB victim.
``MATCH``
  Rewrite existing copies only: probe read as for ``ALLOC``; ``mask`` = the ways whose word is
  valid with the word's partial tag; an empty mask ends the entry at the answer without a
  port cycle. Used for stale-copy removal and update without a hint (`Training and BTB
  updates`_), in both levels.

The head is popped after its write (or at an empty ``MATCH`` answer). Between the probe read
and the write no other write reaches the array (only the head writes), so the mask is still
exact when written; reads go on meanwhile. A head that waits for its probe answer requests
nothing; a head whose probe is answered uses the port for its write by the same priority.
One write drives the request pins of every way in its mask with the same word.

Input of the L2-BTB queue, up to three requests a cycle: the L1-BTB victim of the U stage
(enters directly), the stale-copy write of the U stage (enters directly when no victim is
offered, else waits in a one-entry sync hold register, from which it enters in the next cycle
without a victim) and the copy of a P5 L3-BTB hit (the same, with its own one-entry hold
register, below the sync). A request whose hold register is still full is dropped (lost by
design: a copy the L3-BTB still holds, or a stale copy that costs a resteer). Input of the
L3-BTB queue, up to three a cycle, in this order: the stale-copy ``MATCH`` of the U stage
(directly), the L2-BTB victim of a probed ``ALLOC`` and the word displaced by the L2-BTB copy
of a P5 hit (each directly when nothing before it is offered, else from its own one-entry hold
register in a later cycle; dropped when that register is full). A request that finds its
queue full is dropped (a victim is lost, a removal leaves a stale copy that costs a
resteer). The generic rule of both queues: input 0 enters directly; input *k* >= 1 enters
directly when no earlier input and no earlier hold register offers a request, else waits in
its hold register; hold register *k* enters before a new request of input *k*.

L2-BTB replacement, with the queue: the pseudo-LRU is touched by every compared hit (demand
or prefetch) and by every write (its lowest masked way). A full queue keeps priority 2 of the
port table; while its head waits for a probe answer, the port serves the others.

L3-BTB
------

The third BTB level, ``wk_bpu_l3btb``, present when ``L3BTB_ENTRIES`` > 0
(edge-application: 8192 entries, ``L3BTB_WAYS`` = 4, ``L3BTB_PTAG_W`` = 8; sensor-gateway:
``L3BTB_ENTRIES`` = 0, the module and its ports generate nothing and every output reads zero).

Organisation
~~~~~~~~~~~~

``L3 sets`` = ``L3BTB_ENTRIES / L3BTB_WAYS`` (2048), S3W = log2(``L3 sets``) (11). Set
``fold_S3W(S)``; partial tag ``S[5+S3W +: PTAG_W] ^ (S[4:1] << (PTAG_W - 4))`` (S[23:16] ^
``{S[4:1], 4'b0}``), the same function as the L2-BTB's with the L3 width. Word: ``{valid,
ptag, data}``; a way hits in the compare stage exactly as in the L2-BTB (valid, type not
``BR_NONE``, partial tag equal, ``br_off`` >= ``S[4:1]``), the lowest hitting way wins.
Replacement: a two-bit counter (reset 0) for the whole array, used and advanced only by an
``ALLOC`` whose set has no matching, invalid or ``BR_NONE`` way. Reset and initialization: a
sweep writes every way of one set per cycle invalid for ``L3 sets`` cycles after the reset
release; during it the port serves nothing else and no hit is reported. ``l3key`` of a block
``S`` = ``{fold_S3W(S), ptag3(S)}``: the L2-BTB stores it in each word so that an L2-BTB
victim can be inserted without its PC.

Inclusion: neither inclusive nor exclusive. The L3-BTB receives the L2-BTB's victims (the
words that an allocation displaces); an L3-BTB hit is copied into the L2-BTB and the L1-BTB and
the L3-BTB keeps its copy (as the L2-BTB keeps its copy on an L2-BTB hit). An insertion of a
block already present rewrites its copy (the ``ALLOC`` probe), so the L3-BTB holds at most one
word per partial tag and set. A prefetch read answered by the L3-BTB fills the prefetch buffer
only (no L2-BTB copy; the block reaches the L2-BTB when its L1-BTB entry is evicted).

Demand lookup and P5
~~~~~~~~~~~~~~~~~~~~

Stages of a demand lookup of the block ``S`` that P1 saw at cycle *t*:

====== ====== ==================================================================================
stage  cycle  work
====== ====== ==================================================================================
P2     *t+1*  request: ``l3_req_p2`` = the P2 block is valid, missed the L1-BTB and the arrived
              prefetch-buffer entries (a block waiting for a reserved entry does request), no P4
              or P5 override of this cycle kills it, and ``l3_en_i``; granted by the port table
              below; set index into the RAM address pins
P3     *t+2*  SRAM read (the macro's access and the wrapper's row mux), the four words
              registered (own stage)
P4     *t+3*  partial-tag compare of the four words, lowest-way select, registered:
              ``{hit, data}`` (own stage); in parallel the L2-BTB compare of the same block
P5     *t+4*  the registered answer is used when the block's L3 read was granted, the block was
              not served in P4 (no L2-BTB hit, no waited-for buffer entry) and the answer hits
====== ====== ==================================================================================

For a P5 hit with data ``e`` (``hit_p5``, in a cycle without an external redirect):

* the corrected branch as in P4 (P1 steps 2 and 3 with the block's own counter and
  return-stack top from its checkpoint);
* **override** when it is taken (``squash_p5``): the four younger blocks (P4, P3, P2 and the P1
  enqueue of the cycle) are killed, ``pc_p1`` takes the corrected next PC, the speculative state
  is restored from the block's checkpoint with the corrected effect (as a P4 override): four
  bubbles; a P4 or P3 override of the same cycle is dropped (their blocks are younger);
* **FTQ correction** on ``bpu_ftq_ovr_o`` (``valid``, ``squash`` = taken, ``ftq_idx``, ``br``):
  the one correction slot goes to a P5 override first, else to a P4 correction, else to a P5
  correction without squash; a P5 correction without squash in a cycle with a P4 correction is
  not sent (the FTQ entry keeps the fall-through prediction, which is right for a
  not-taken conditional; only its ``alt`` training is missed);
* **copy into the L1-BTB**: a ``WRITE`` through the U stage, with the hint of the L2-BTB way
  chosen for the L2-BTB copy (below);
* **copy into the L2-BTB**: a ``HINT`` write of ``{1, ptag2(S), e, l3key(S)}`` into set
  ``fold_S2W(S)``, way ``cu_way`` chosen in P4 from the L2-BTB words that the block's own
  L2-BTB lookup compared: the lowest way whose word is valid with ``ptag2(S)``, else the
  allocation way of the ``ALLOC`` rule (invalid, else ``BR_NONE``, else the set's pseudo-LRU
  way at P4); the word it displaces (valid, not ``BR_NONE``, not matching) is an L2-BTB victim
  for the L3-BTB. A block whose L2-BTB lookup was not made (the port was taken, or it waited
  for a buffer entry) has no ``cu_way``: its copies are made without an L2-BTB copy and with
  an L1-BTB write without hint;
* **trigger**: an initial trigger to the prefetcher with the P5 direction (priority over P4 and
  P2 triggers of the same cycle, which are dropped);
* events: ``EVT_L3BTB_HIT`` (19); ``EVT_L2BTB_OVERRIDE`` is not counted (the L2-BTB missed).

A P4 hit whose cycle holds a P5 override is killed (no correction, copy, trigger or event).
The P2 L2-BTB and L3-BTB requests are withdrawn in a cycle with a P4 or P5 override. An
external redirect kills P2 to P5. fence.i is an external redirect here: the demand lookups in
flight are discarded; the L3-BTB contents are not cleared (as the L1-BTB and L2-BTB: a stale
entry costs a resteer); a prefetch read answered after a fence.i is dropped by the
prefetcher's generation rule (L1-BTB prefetcher section).

Port arbitration
~~~~~~~~~~~~~~~~

One single-port RAM per way; one port use per cycle, by priority (``PORT_WAIT`` = 4):

======== ==========================================================================
priority L3-BTB port use in a cycle
======== ==========================================================================
1        initialization sweep after reset
2        write queue full: the head's probe read or write
3        the head's probe read or write, when it has waited ``PORT_WAIT`` cycles or more
4        the prefetcher's L3 read, when it has waited ``PORT_WAIT`` cycles or more
5        the P2 demand lookup
6        the prefetcher's L3 read
7        the head's probe read or write
======== ==========================================================================

Wait counters count the cycles the head (with a request) and the prefetch read are present
and not granted, saturate at ``PORT_WAIT`` and clear on grant. The L2-BTB keeps its table of
`L2-BTB lookup and P4 override`_ with the write queue's head op (probe read or write) in place
of "the oldest queued write". Asserted (``dv/assertions/bpu/wk_bpu_l3btb_sva.sv``): at most one
port use per cycle (sweep, write, demand read, prefetch read, probe read); a grant only for a
request; demand granted only without a higher-priority use; a prefetch read holds until
granted and is granted within ``PORT_WAIT`` + 2 cycles when the queue is not full; a write
only of the head, only after its probe answer (``ALLOC``/``MATCH``), to the ways of its mask;
nothing but the sweep during the sweep; an answer three cycles after every read grant and
only then; at most one probe outstanding.

Prefetch reads
~~~~~~~~~~~~~~

``pf_bpu_l3_req_i`` (``wk_bpu_pf_l2req_t``: valid, block PC; held until granted),
``bpu_pf_l3_gnt_o`` and ``bpu_pf_l3_rsp_o`` (``wk_bpu_pf_l2rsp_t``, valid three cycles after
the grant, from the compare-stage register: hit, data; ``way`` reads zero). The prefetcher
issues such a read when its L2-BTB read misses (L1-BTB prefetcher section).

Control and events
~~~~~~~~~~~~~~~~~~

``l3_en_i`` = ``WKCTRL.L3BTB`` (bit 6, reset 1). Clear: no demand lookup and no prefetch read
is granted, L2-BTB victims are not inserted (dropped at the L3-BTB input); ``MATCH`` removals
are still performed, so that the contents stay consistent when the bit is set again; the
L2-BTB's own rules (probes, ``l3key``) do not change. Events on ``bpu_evt_o``, one cycle
later: ``EVT_L3BTB_READ`` (18) for every demand lookup granted, ``EVT_L3BTB_HIT`` (19) for every
P5 hit used. ``EVT_L3BTB_PF_HIT`` (20) is the prefetcher's.

Configuration parameters (``wk_cfg_pkg``): ``L3BTB_ENTRIES`` (8192 / 0), ``L3BTB_WAYS`` (4),
``L3BTB_PTAG_W`` (8). Measuring (the next release's targets, on edge-application):
``EVT_L3BTB_READ`` counts every granted demand read, also those of the wrong-path blocks
behind a block that misses (the fall-through blocks predicted in the three cycles before its
P5 override read the L3-BTB too, until the override kills them), so on a loop of missing
blocks it counts about three reads per L2-BTB miss and ``EVT_L3BTB_READ`` -
``EVT_L1BTB_DEMAND_MISS`` is not the number of L2-BTB misses. The L3-BTB hit ratio is
``EVT_L3BTB_HIT`` over the block visits that miss the L2-BTB (known from the program's layout,
or the visits minus ``EVT_L1BTB_DEMAND_MISS`` and ``EVT_PFB_HIT``); bubbles per L3-BTB hit
are measured as the L2-BTB figure (cycles of N blocks against 2N); the L3-BTB's own effect by
running the program with ``WKCTRL.L3BTB`` set and clear.

Timing at 2.5 ns (estimates, not synthesized): P2 request as the L2-BTB's (about 0.5 ns plus
RAM setup; 1.6 ns with the P4/P5 withdrawal, ``squash_p5`` is from registers); P3 the macro's
access into the word registers (the whole stage); P4 four 8-bit compares and a 4:1 select of
72 bits (about 0.6 ns) into the answer register; P5 from registers: the type decode, target
mux and redirect priority (about 0.9 ns), shorter than P4's path.

TAGE-class direction predictor and P3 override
----------------------------------------------

The bimodal table stays the one-cycle base prediction in P1. For a block with ``tage_look``,
the four tagged tables were read at the end of P1; the words are registered at the end of P2;
P3 computes (with ``ctr_b`` the block's bimodal counter from P1 and ``d1`` its P1 direction):

1. ``hit_t = (word_t.tag == tag_t)`` for *t* = 0 to 3.
2. **Provider**: the highest *t* with ``hit_t`` (``prov``, ``prov_valid``); **alternate**: the
   highest hitting table below ``prov``. ``prov_pred = ctr_prov[2]``; ``alt_pred`` =
   ``ctr_alt[2]`` when an alternate exists, else ``ctr_b[1]``.
3. **Final direction** ``tage_pred``: ``ctr_b[1]`` without a provider; ``alt_pred`` when the
   provider is *new* (weak, ``ctr_prov`` 3 or 4, and its ``u`` 0: a new or unproven entry) and
   the use-alternate counter ``use_alt_na`` is not negative; else ``prov_pred``.
   ``use_alt_na`` is one 4-bit signed saturating register (-8 to 7, reset 0, so after reset
   a new provider yields to the alternate as before) in ``wk_bpu_tage``, read in P3 from the
   register.
4. **Override** when ``tage_pred != d1``: the corrected branch is the P1 branch with ``taken =
   tage_pred`` (``target`` unchanged: the BTB target when taken).

The **metadata** of the lookup (``wk_bpu_meta_t``, below) is written into the block's FTQ entry
in P3 whether or not it overrides.

Indirect target predictor
~~~~~~~~~~~~~~~~~~~~~~~~~

For a block with ``itc_look``, P3 computes per table ``hit_t = word_t.valid && word_t.tag ==
itag_t``. The **provider** is the longest hitting table; ``itc_hit`` = a provider exists; the
predicted target is the provider's ``{word.target, 1'b0}``. The **alternate** is table 0 when
both tables hit, else the P1 target (the BTB entry's). When ``itc_hit`` and the provider's
target differs from the P1 target, P3 overrides with the P1 branch whose ``target`` is the
provider's (still taken; an indirect call keeps its return-address push, re-applied by the
repair). The metadata is written in P3 as for the TAGE, with ``itc_alt_diff`` = the alternate
target differs from the provider's.

P3 override
~~~~~~~~~~~

``wk_bpu`` turns either override into one P3 request of the same kind as the P4 one (FTQ
correction with squash, next PC, repair from the block's checkpoint with the corrected effect)
and feeds it into the redirect priority below P4. Rules:

* only a valid P3 block that hit the L1-BTB with a branch can override (``tage_look`` and
  ``itc_look`` imply it);
* a P3 override kills the blocks in P2 and the P1 enqueue of its cycle: **two bubbles**;
* an external redirect in the same cycle drops it (the redirect kills the P3 block as well);
* a P4 override with ``squash`` in the same cycle drops it (the P3 block is younger and is
  killed); a P4 correction without ``squash`` (an L2-BTB hit predicting not taken) in the same
  cycle does not: both FTQ entries are written in that cycle, the P4 one (older) and the P3 one
  with its squash (resolution by age, nothing lost; asserted in ``wk_bpu_tage_sva``);
* the P3 FTQ write (``bpu_ftq_ovr_o.p3``) carries the metadata of every P3 block with a
  lookup, and the corrected branch and ``ovr`` = 1 when it overrides;
* events: ``EVT_TAGE_OVERRIDE`` for every TAGE override taken, ``EVT_ITTAGE_OVERRIDE`` for
  every indirect override taken, one cycle later on ``bpu_evt_o``.

With ``tage_en_i`` low no TAGE lookup is made: directions are the bimodal's and the tables are
not trained. With ``ittage_en_i`` low no indirect lookup is made: indirect targets are the
BTB entry's. The control register bits ``WKCTRL_TAGE_BIT`` and ``WKCTRL_ITTAGE_BIT`` drive the
two inputs (both reset to 1). A change of either bit takes effect for the next P1 lookup;
entries already in the FTQ keep their metadata and train.

Prediction metadata
~~~~~~~~~~~~~~~~~~~

``wk_bpu_meta_t`` (33 bits), held in the FTQ entry and returned in the training message:

==================== ========================================================================
field                meaning
==================== ========================================================================
``tage_used``        the TAGE lookup was made (``tage_look``); the TAGE fields are valid
``tage_hit``         4 bits: ``hit_t`` of each table
``prov_valid``       a provider exists
``prov``             2 bits: the provider table
``prov_ctr``         3 bits: its counter as read
``alt_pred``         the alternate prediction (step 2)
``tage_pred``        the final TAGE direction (step 3)
``tage_u``           4 x 2 bits: ``u`` of each table's word as read (hit or not)
``itc_used``         the indirect lookup was made (``itc_look``); the fields below are valid
``itc_hit``          2 bits: ``hit_t`` of each indirect table
``itc_conf``         2 x 2 bits: ``conf`` of each table's word as read (hit or not)
``itc_u``            2 x 2 bits: ``u`` of each table's word as read (hit or not)
``itc_alt_diff``     a provider exists and the alternate target differs from its target
==================== ========================================================================

Training of the TAGE and indirect tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every accepted training message (``ftq_bpu_train_valid_i && bpu_ftq_train_ready_o``; the
acceptance rule is unchanged) with ``meta.tage_used && dir_valid`` or with ``meta.itc_used``
and a final branch ``br`` that is a taken ``BR_IJUMP`` or ``BR_ICALL`` is registered into the
T stage of ``wk_bpu_tage`` and of ``wk_bpu_ittage`` respectively. In T the indices
and tags are recomputed from ``start_pc`` and the message's ``ghist`` and ``phist`` (the
block's checkpoint, so they equal the P1 ones) and the writes below are made at the end of T.
Writes are dropped during the table's initialization sweep. Each table has its own write ports, so all
writes of a message happen in one cycle; a P1 read of a word written in the same cycle returns
the new word. The metadata is the state at prediction: an entry changed between prediction and
training is overwritten from the older state (a lost update costs accuracy, never a result).

TAGE, with outcome ``o = br.taken``:

1. **Provider counter**: when ``prov_valid``: table ``prov`` word at ``idx_prov`` =
   ``{tag_prov, prov_ctr`` one step toward ``o`` (saturating at 0 and 7)``}``.
2. **Useful counter**: when ``prov_valid`` and ``prov_ctr[2] != alt_pred``: ``u`` of table
   ``prov`` = ``tage_u[prov]`` + 1 when ``prov_ctr[2] == o``, else - 1 (saturating at 3 and 0).
3. **Allocation on a misprediction**: when ``tage_pred != o`` and the provider is not table 3
   (or there is none): the candidates are the tables above ``prov`` (all four without a
   provider). If a candidate has ``tage_u`` = 0, the lowest such table *j* gets word ``{tag_j,
   o ? 4 : 3}`` at ``idx_j`` and ``u`` = 0. Otherwise every candidate's ``u`` is decremented
   (``tage_u[j] - 1``): **graceful aging**, useful counters of entries that block allocations
   decay one step per failed allocation instead of a periodic global reset.

4. **Use-alternate counter**: when ``prov_valid``, the provider was new (``prov_ctr`` 3 or 4
   and ``tage_u[prov]`` 0) and ``prov_ctr[2] != alt_pred``: ``use_alt_na`` + 1 when
   ``alt_pred == o``, else - 1 (saturating at 7 and -8), at the end of T. The counter learns
   whether new entries or their alternates are right more often in the running program.

**Base (bimodal) training**, for a message with ``dir_valid``: the counter is trained (P1's
``ctr`` one step toward ``o``, the rule of `Training and BTB updates`_) when the bimodal
provided the prediction or the alternate that TAGE weighed: ``!meta.tage_used`` (no TAGE lookup
was made: the bimodal alone predicted), or ``!prov_valid`` (no table hit), or the provider was
new and no table below it hit (``tage_hit`` has no bit below ``prov``: the bimodal was the
alternate). Otherwise the bimodal is not trained: a provider that is not new owns the branch,
as in TAGE, and the bimodal keeps predicting the blocks that have no TAGE lookup.

Indirect tables, with ``T = br.target``, ``c = corrected`` (the target was changed after
prediction by a mispredict or resteer: the predicted target was wrong) and ``p`` the provider
(the highest table with ``itc_hit``, if any); all writes of table *t* go to ``idx_t``:

1. **Provider** (when there is one): on ``!c``, ``conf_p`` = ``itc_conf[p]`` + 1 (saturating
   at 3) and, when ``itc_alt_diff``, ``u_p`` = ``itc_u[p]`` + 1 (saturating at 3: the entry
   was right where the alternate would have been wrong); on ``c`` with ``itc_conf[p]`` > 0,
   ``conf_p`` = ``itc_conf[p]`` - 1; on ``c`` with ``itc_conf[p]`` = 0, the word becomes
   ``{1, itag_p, T}`` with ``conf_p`` = 0 and ``u_p`` unchanged (replace the target). The
   counter word is written with the values as read where a field does not change.
2. **Allocation on a wrong target** (``c``) when the provider is not table 1 (or there is
   none): the candidates are the tables above ``p`` (both without a provider). The lowest
   candidate *j* with ``itc_u[j]`` = 0 gets word ``{1, itag_j, T}`` and counters ``{u 0,
   conf 0}``. Otherwise every candidate's ``u`` is decremented (graceful aging, as for the
   TAGE), its ``conf`` written back as read.
3. A correct target without a provider (the BTB target was right): nothing.

The provider's replacement and an allocation never write the same table (the allocation is
above the provider), so each table gets at most one word write and one counter write per
message, through its own write ports; a provider in table 0 with a wrong target at zero
confidence is replaced and an entry is allocated in table 1 in the same cycle.

Redirects and repair
--------------------

The FTQ receives ``wk_flush_t``, ``wk_br_update_t`` and ``wk_resteer_t``, applies the
priority of the interfaces section (flush, mispredict, resteer) and passes the winner to the
prediction unit as ``ftq_bpu_redirect_i`` (``wk_bpu_redirect_t``) in the same cycle. Priority
inside ``wk_bpu``: external redirect, P4 override, P3 override, own P1 prediction.

========================= ===========================================================
source in cycle *r*       effect at the end of *r*
========================= ===========================================================
external redirect         ``pc_p1`` = redirect PC; the P1 block and every block in P2
                          to P4 are killed (no override, copy or lookup result of
                          theirs is used); state repaired as below
P4 override               ``pc_p1`` = corrected next PC; P1 block, P2 and P3 killed
P3 override               ``pc_p1`` = corrected next PC; P1 block and P2 killed
none                      P1 as above
========================= ===========================================================

Repair: when ``ckpt_valid`` the return stack and history are restored from ``ckpt``:
``ptr = ckpt.ras_ptr``, ``stack[ckpt.ras_ptr]`` and its valid bit = ``ckpt.ras_top`` and
``ckpt.ras_top_valid``, ``ghist = ckpt.ghist``, ``phist = ckpt.phist``; then, when ``apply``, the effect of the
corrected branch (``br_type``, ``taken``, ``br_pc``, ``br_rvc``) is applied as in P1 step 5.
The FTQ fills these fields as its section describes: a mispredict or resteer restores the
checkpoint of its block and applies the resolved or decoded branch; a flush restores the
checkpoint of the oldest uncommitted block, if any, and applies nothing.

Limits of the pointer-and-top repair: a wrong-path pop followed by a push overwrites a word
below the restored pointer, which a later return then mispredicts. This costs a mispredict,
never a wrong result.

Training and BTB updates
------------------------

All L1-BTB writes go through the U stage, one request per cycle, registered by ``wk_bpu_upd``
(``upd_*``).
Sources, in priority order: (1) the BTB correction of a resteer (``ftq_bpu_fix_i``), (2) the
copy of a P5 hit, (3) the copy of a P4 hit, (4) the promotion of a P2 prefetch-buffer hit,
(5) the head of the **copy queue**, (6) the FTQ's training message. A copy or promotion
((2) to (4)) that is present and not chosen enters the copy queue (``UPD_Q_DEPTH`` = 4
entries of ``{pc, data, hint_valid, hint_way}``, flops, up to two entries written per cycle in
source order, one read per cycle); one that finds no free entry is dropped (lost by design:
the next lookup of the block misses again). So a promotion that meets a resteer correction or
a P4 copy in its cycle is written one or more cycles later, not lost. The training message
waits (``bpu_ftq_train_ready_o`` low) while any of (1) to (5) is present (the queue not empty);
(1) cannot occur with (2) to (4) in practice, because the resteer's redirect kills P2 to P5,
but it is served first when it does. The copy queue is not cleared by redirects (its entries
are BTB contents read before, not predictions). Every write of the U stage is copied to the
prefetcher (block PC, one-hot way) in its cycle.

Request kinds and their effect in U, for block start ``S``:

``WRITE`` (data ``d``, optional hint; also the promotion of a prefetch-buffer hit)
  Lookup of ``S``. On a hit, the way is rewritten with ``d``; its ``alt`` becomes
  ``d.alt | old.alt`` when the old and new entries are both ``BR_COND`` at the same offset, else
  ``d.alt``; the hint becomes the request's if it has one, else stays. On a miss, the victim is
  the lowest invalid way, else the way of the set's round-robin pointer, which then advances by
  one. A valid victim whose type is not ``BR_NONE`` is queued for the L2-BTB (below).
  A ``WRITE`` without a hint that hits an entry and changes its ``br_type`` (old type not
  ``BR_NONE``; a resteer correcting a ``jalr`` whose kind changed, or a training write from a
  branch-unit correction) also rewrites the lower-level copies with the stale-copy write
  ``{1, ptag2(S), new data, l3key(S)}``: a ``HINT`` write to the hint's way when the entry has
  a hint, else a ``MATCH`` in set ``fold_S2W(S)``; and with an L3-BTB a ``MATCH`` of ``{1,
  ptag3(S), new data}``. So after a kind change the L1-BTB entry and the lower copies all carry
  the new type, and a later L1-BTB miss or a prefetch read of the block does not bring the old
  one back (the prefetch buffer's arrived copy is invalidated by the L1-BTB write itself, and a
  reserved one is marked to be dropped, L1-BTB prefetcher section). A ``WRITE`` that misses
  sends no stale-copy write: its entry, when evicted, reaches the L2-BTB as an ``ALLOC``,
  which rewrites an older copy there, and that copy's eviction rewrites the L3-BTB's.
``ALT``
  On a hit whose entry is ``BR_COND`` at the request's offset: ``alt`` = 1. Else nothing.
``NONE`` (decode-time invalidation)
  As ``WRITE`` with data of type ``BR_NONE`` and no hint: the block becomes a negative entry.
  Unless the lookup hits an entry that is already negative (its copies were removed when it
  became one), the L2-BTB copy is removed too, by the **stale-copy write** ``{1,
  ptag2(S), data of type BR_NONE, l3key(S)}`` to set ``fold_S2W(S)`` (an L2 word of type
  ``BR_NONE`` never hits): a ``HINT`` write to the hint's way when the lookup hits an entry
  with an L2 way hint, else (no hint: a copy that came without one, or the entry was evicted
  since the prediction) a ``MATCH`` that removes every word of the set with the block's
  partial tag. With an L3-BTB the same removal is sent to it as a ``MATCH`` (``{1, ptag3(S),
  data of type BR_NONE}`` in set ``fold_S3W(S)``). On a miss, the allocation's victim enters
  the L2-BTB queue in the same cycle and the removal waits in the sync hold register.

L2-BTB write of a victim at start ``V`` (recovered from its tag and set): set
``fold_S2W(V)``, word ``{1, V[5+S2W +: PTAG_W], data, l3key(V)}``; a ``HINT`` write to the
victim's hint way when it has one (overwriting the copy it came from), else an ``ALLOC``
(probe, then an older copy, an invalid, a ``BR_NONE`` or the pseudo-LRU way).
The queue is drained by the port priority above. An L2-BTB hit keeps its copy.

Training message ``wk_bpu_train_t`` of a committed block (from the FTQ, one per cycle), with the
block's final branch ``br`` (after all corrections), ``dir_valid`` (``br`` is a conditional
whose direction resolved), ``corrected`` (the branch was changed by a mispredict or resteer
after prediction) and the counter ``ctr`` read at prediction:

* bimodal: when ``dir_valid`` and the base-training rule of the TAGE section holds, the
  counter at ``fold_BW(start_pc)`` is written with ``ctr + 1`` (taken) or ``ctr - 1`` (not
  taken), saturating at 3 and 0, in the cycle after acceptance;
* L1-BTB: ``WRITE`` with ``{br_type, br_off, br_rvc, target, alt = 0}`` when
  ``br.br_valid && br.taken && corrected``; ``ALT`` when ``dir_valid && !br.taken &&
  !br.alt``; nothing otherwise.

Resteer correction ``wk_bpu_fix_t`` (from the FTQ in the resteer cycle, with the block's start
PC): ``NONE`` when ``inval``, else ``WRITE`` with the decoded branch when ``write``.

Ordering: a write in U at the end of cycle *u* is seen by P1 lookups from *u+1* and by the
next U request. A bimodal write at the end of *w* is seen by P1 from *w+1*.

Error behaviour
---------------

The unit has no error outputs: every value it produces is a prediction that the fetch unit,
the decoder or the branch unit checks, so a stale, aliased or lost entry costs a resteer or a
mispredict. Writes that can be lost by design: an L2 victim arriving while the write queue is
full during the initialization sweep; a P5 or P4 copy and a P3 override killed by a
higher-priority redirect; a copy or promotion that finds the copy queue full; a stale-copy
write or an L3-BTB hit's L2-BTB copy whose hold register is full; an L2-BTB victim or an
L3-BTB removal that finds the L3-BTB queue or its hold register full; a P5 correction without
squash in a cycle with a P4 correction (the FTQ entry keeps its fall-through); a TAGE or indirect-table training message during the initialization sweep; a table
entry changed between a block's prediction and its training (the training writes from the
prediction-time metadata). X-safety: every bit that steers the next PC is reset or initialized (L1-BTB valid
bits, bimodal counters, return-stack valid bits, L2-BTB and L3-BTB valid bits by their sweeps,
every TAGE
and indirect-table word by their sweep, the history registers by reset). Illegal
parameter values stop elaboration with an error naming the parameter.

Ports of ``wk_bpu``
-------------------

Parameters: ``L1BTB_ENTRIES``, ``L1BTB_WAYS``, ``L2BTB_ENTRIES``, ``L2BTB_WAYS``,
``L2BTB_PTAG_W``, ``BIMODAL_ENTRIES``, ``RAS_ENTRIES``, ``TAGE_ENTRIES``, ``TAGE_TAG_W``,
``ITTAGE_ENTRIES``, ``ITTAGE_TAG_W``, ``L3BTB_ENTRIES``, ``L3BTB_WAYS``, ``L3BTB_PTAG_W``,
defaulting from ``wk_cfg_pkg`` (``L3BTB_ENTRIES`` = 0: no L3-BTB). Checked (the L3-BTB's
values only when it exists: ways a power of two, sets a power of two from 16, the partial tag
holding the start parcel and fitting above the set index):
ways and set counts are powers of two, L2 sets at least 16, the partial tag fits the PC,
bimodal at least 16 and a power of two, ``RAS_ENTRIES`` a power of two from 2 to the
package's value (the checkpoint width), TAGE entries a power of two from 16 to 4096,
indirect entries (both tables together) a power of two from 32 to 4096, tag widths from 4 to
16 and within the PC.

============================ ===== =============================================================
port                         dir   meaning
============================ ===== =============================================================
``clk_i``, ``rst_ni``        in    clock, asynchronous active-low reset
``boot_pc_i``                in    first PC after reset (``wk_vaddr_t``), static
``tage_en_i``                in    TAGE lookups enabled (``WKCTRL_TAGE_BIT``)
``ittage_en_i``              in    indirect-table lookups enabled (``WKCTRL_ITTAGE_BIT``)
``l3_en_i``                  in    L3-BTB lookups, prefetch reads and insertions enabled
                                   (``WKCTRL_L3BTB_BIT``); ignored without an L3-BTB
``bpu_ftq_enq_valid_o``      out   a predicted block for the FTQ (P1)
``bpu_ftq_enq_o``            out   ``wk_bpu_pred_t``
``ftq_bpu_enq_ready_i``      in    the FTQ accepts (registered: not full)
``ftq_bpu_enq_idx_i``        in    FTQ index the block gets (``wk_ftq_idx_t``)
``bpu_ftq_ovr_o``            out   ``wk_bpu_ovr_t``: P5 or P4 correction and P3 write of FTQ
                                   entries
``ftq_bpu_redirect_i``       in    ``wk_bpu_redirect_t``: external redirect and repair
``ftq_bpu_fix_i``            in    ``wk_bpu_fix_t``: BTB correction of a resteer
``ftq_bpu_train_valid_i``    in    training message valid
``ftq_bpu_train_i``          in    ``wk_bpu_train_t``
``bpu_ftq_train_ready_o``    out   message accepted this cycle when valid
``bpu_evt_o``                out   ``wk_events_t``, registered; only bits
                                   ``EVT_L1BTB_DEMAND_MISS``, ``EVT_PFB_HIT``,
                                   ``EVT_L2BTB_OVERRIDE``, ``EVT_TAGE_OVERRIDE``,
                                   ``EVT_ITTAGE_OVERRIDE``, ``EVT_L3BTB_READ`` and
                                   ``EVT_L3BTB_HIT`` are driven
``bpu_pf_*``, ``pf_bpu_*``   i/o   the prefetcher's probe, check, trigger, L1-BTB write copy,
                                   L2-BTB port and L3-BTB port (``pf_bpu_l3_req_i``,
                                   ``bpu_pf_l3_gnt_o``, ``bpu_pf_l3_rsp_o``; L1-BTB prefetcher
                                   section); the inputs default to zero (no prefetcher) when
                                   unconnected
============================ ===== =============================================================

Combinational paths from inputs to outputs: ``ftq_bpu_fix_i`` and ``ftq_bpu_redirect_i`` to
``bpu_ftq_train_ready_o``.
``bpu_ftq_enq_valid_o`` and ``bpu_ftq_ovr_o`` do not depend on any input of the same cycle
(the FTQ discards them itself in a redirect cycle).

Types of ``wk_bpu_pkg`` (``rtl/bpu/wk_bpu_pkg.sv``), shared by ``wk_bpu`` and ``wk_ftq``:

=========================== ===================================================================
type                        fields
=========================== ===================================================================
``wk_bpu_btb_data_t``       ``br_type``, ``br_off``, ``br_rvc``, ``target`` [63:1], ``alt``
``wk_bpu_br_t``             ``br_valid``, ``br_type``, ``br_off``, ``br_rvc``, ``alt``,
                            ``taken``, ``target`` (``wk_vaddr_t``, the next PC when taken)
``wk_bpu_ckpt_t``           ``ras_ptr``, ``ras_top_valid``, ``ras_top`` [63:1], ``ghist``,
                            ``phist``
``wk_bpu_meta_t``           the prediction metadata (`Prediction metadata`_)
``wk_bpu_p3wr_t``           ``valid``, ``ovr``, ``ftq_idx``, ``br``, ``meta``: the P3 write
``wk_bpu_pred_t``           ``start_pc``, ``br``, ``ctr``, ``ckpt``
``wk_bpu_ovr_t``            ``valid``, ``squash``, ``ftq_idx``, ``br`` (the P4 correction),
                            ``p3`` (``wk_bpu_p3wr_t``)
``wk_bpu_redirect_t``       ``valid``, ``pc``, ``ckpt_valid``, ``ckpt``, ``apply``,
                            ``br_type``, ``taken``, ``br_pc``, ``br_rvc``
``wk_bpu_fix_t``            ``valid``, ``start_pc``, ``write``, ``inval``, ``br_type``,
                            ``br_off``, ``br_rvc``, ``target``
``wk_bpu_train_t``          ``start_pc``, ``br``, ``dir_valid``, ``corrected``, ``ctr``
``wk_bpu_pf_*_t``           the prefetcher interface (L1-BTB prefetcher section)
=========================== ===================================================================

Submodules: ``wk_bpu_l1`` (the P1 tables and their update path: ``wk_bpu_l1btb``,
``wk_bpu_bimodal`` and ``wk_bpu_upd`` inside; the P1 read, the U-stage write and the L1-BTB
victims and stale copies towards the L2-BTB), ``wk_bpu_l2`` (P2 to P4: the block registers of
the three stages, ``wk_bpu_l2btb`` inside with its write paths, the prefetch-buffer state of
these stages with the P3 check and the promotion's trigger, the P4 correction of an L2-BTB
hit or a waited-for buffer entry), ``wk_bpu_l3`` (the L3-BTB path: ``wk_bpu_l3btb`` and
``wk_bpu_p5`` inside), ``wk_bpu_l1btb`` (L1-BTB array, P1 read, U stage), ``wk_bpu_l2btb`` (way RAMs,
sweep, write queue, port arbitration, P2 request, P4 compare, the copy way of an L3-BTB hit),
``wk_bpu_btb_wq`` (the write queue with its probe state, shared by both levels),
``wk_bpu_l2btb_repl`` (per-set pseudo-LRU), ``wk_bpu_l3btb`` (L3-BTB way RAMs, sweep, write
queue, port arbitration, compare stage), ``wk_bpu_p5`` (the P5 stage: the L3-BTB answer's
correction, override and copies), ``wk_bpu_bimodal``, ``wk_bpu_ras``, ``wk_bpu_upd``
(U-request arbitration with the copy queue, and bimodal training), ``wk_bpu_hist`` (global and path history registers, effect and repair),
``wk_bpu_spec`` (the choice of the cycle's speculative-state change by redirect priority, with
``wk_bpu_hist`` and ``wk_bpu_ras`` inside), ``wk_bpu_p3`` (the P1 lookup conditions, the P3
override and its FTQ write, with ``wk_bpu_tage`` and ``wk_bpu_ittage`` inside), ``wk_bpu_tage``
(TAGE tables, sweep, P1 hashes, P3 select, T-stage training), ``wk_bpu_ittage`` (the two
indirect tables, the same stages); each holds its index and tag functions, used by both its P1
and its T stage, and ``wk_bpu_pkg`` the history fold and the path-history bits. ``wk_bpu``
keeps the P1 branch and next-PC logic, the redirect priority with the kills of each stage,
the FTQ enqueue and correction slot, the choice of the prefetcher's initial trigger (P5, P4,
P2) and the performance events, its submodules connected by name.

Verification
------------

Bound checkers (``dv/assertions/bpu``, list ``wk_bpu_sva.f``): in ``wk_bpu_sva``, the P1
L1-BTB hit vector is one-hot or zero (no duplicate tags), the U stage writes at most one way,
``pc_p1`` is 2-byte aligned, no enqueue in a P4 override cycle, the P1 transfer rule, an
override with ``squash`` is taken, every external redirect and P4 override empties P2 to P4,
and the control outputs are known; in ``wk_bpu_l2btb_sva``, one L2-BTB port operation per
cycle (sweep, write, demand lookup or prefetch read), the demand and prefetch grant rules, a
write without priority only on an idle port, a full write queue drains, a write goes to the
ways of the head's mask (one way for ``HINT``) and only after its probe answer for ``ALLOC``
and ``MATCH``, a lookup or probe reads all ways, a victim is dropped only during the sweep or
while the full queue's head waits for its probe answer, and the two wait bounds (write head
at most ``PORT_WAIT`` cycles, prefetch read at most ``PORT_WAIT`` + 1 cycles not counting
cycles with a full write queue). In ``wk_bpu_l3btb_sva`` the L3-BTB port rules of
`Port arbitration`_; in ``wk_bpu_sva`` also: a P5 override empties P2 to P4 and blocks the
enqueue, a P5 override and a P4 override never both take effect, the copy queue never holds
more than its depth, and the P5 block's answer is used only when its L3 read was granted.

In ``wk_bpu_tage_sva`` (P3 override of ``wk_bpu``): a P3 write and a P4 squash never leave in
the same cycle; a P4 correction without squash and a P3 override in the same cycle both leave,
for different entries (no lost update); a P3 override is a TAGE or an indirect override, never
both; a P3 write names the P3 block's entry; with an enable low no lookup of that predictor;
the two lookups are exclusive; no enqueue in an override cycle and P2 and P3 empty in the next
cycle (two bubbles). In ``wk_bpu_tage_tbl_sva`` (``wk_bpu_tage``): no lookup and no training
during the sweep; the provider is the longest hit and the alternate the longest below it;
writes only from the T stage, at most one allocation above the provider and no write below
it. In ``wk_bpu_ittage_sva`` (``wk_bpu_ittage``): no lookup and no training during the sweep; a
hit needs a lookup; writes only from the T stage; a target is written only for a mispredicted
target, and with a counter write of zero confidence. In ``wk_ftq_p3_sva``
(``wk_ftq``): a redirect and a P4 squash drop the P3 write; a P4 correction and a P3 write in
one cycle are both applied to different entries; the squash source rule.

``dv/unit/bpu_smoke`` (``make test-bpu_smoke``, ``CFG=edge`` or ``sensor``) is a directed
bring-up test of ``wk_bpu`` with ``wk_ftq`` and every checker bound; expected values follow the
rules above. Run in both configurations, and by hand with ``-GBIMODAL_ENTRIES=4096`` (the RAM
implementation of the bimodal); measured in all three: 64 predictions in 64 cycles on an
L1-BTB taken-hit loop; an L2-BTB hit costs 3 bubbles, with the override squash of the block
already sent in the cycle after P4 and the block sent again one cycle later; 0 bubbles on the
next visit (copied into the L1-BTB); prediction restarts 1 cycle after a flush, a resteer and a
mispredict; nested calls and returns (one with a 16-bit call) through the return stack; a
mispredicted conditional trained at commit into the L1-BTB and the bimodal; the
alternate-direction bit after both directions. Planted faults in copies of the RTL (no L2-BTB
lookup, no return-stack target, no squash output, training condition inverted, push to the
wrong word, wrong squash pointer, wrong bimodal reset value, no P4 override, no alternate bit,
no resolution record, wrong L1 victim way) each make the test fail.

``dv/unit/bpu`` (``make test-bpu``, ``test-bpu_sensor``; ``testplan_bpu.rst``) is the
independent reference-model testbench of the unit and the FTQ, written from this section by
another engineer; it measures one prediction per cycle on L1-BTB taken hits and three bubbles
per L2-BTB hit. Its reference model holds the TAGE-class predictor and both indirect tables
with the rules of this section (lookups, P3 override and metadata, T-stage training) and
removes the L2-BTB copy on a ``NONE`` request; the testbench drives ``tage_en_i`` and
``ittage_en_i`` per phase (both on except in ``predictors-off``).

The top-level programs run the unit in the core with both predictors enabled (the control
register's reset value), every retired instruction compared with Spike. Measured on both
cores with a scratch program outside the project (1,400 iterations after a warm-up of as
many), edge-application / sensor-gateway: a conditional branch following a period-7 pattern,
alone in its block, mispredicted 4 / 4 times with the TAGE enabled and 900 / 900 times with it
disabled (799 / 801 TAGE overrides); one ``jalr`` dispatching to 8 handlers in a repeating
order mispredicted 4 / 4 times with the indirect predictor enabled and 1,402 / 1,402 times with
it disabled (1,225 / 1,224 indirect overrides).

The interpreter loop of ``perf_indirect`` is one ``jr`` to 8 handlers in the 16-step order
0 1 2 3 4 5 6 7 7 5 3 1 6 4 2 0, in which every handler appears twice and every pair of
successive handlers once, so the next target follows from the last two. ``make
test-top_edge_perf_indirect`` measures 994 of 1000 dispatches predicted right (3 mispredicts
in 512 counted dispatches, 457 indirect overrides; the test's bound is 900, no requirement
sets a figure for indirect prediction); ``make test-top_sensor_perf_indirect`` prints 369 of
1000 (2 x 16 entries for the loop's 16 contexts).

That figure holds for that order, not for every loop of its kind. Other 16-opcode orders were
measured outside the suite (no make target runs them) on edge-application, AXI memory with an
8-cycle first-beat latency, M mode, in a dispatch loop of the same kind: a count-down exit
branch, the opcode loaded from the bytecode, the index wrapped by a branch, the handler
address loaded from a table, one ``jalr``, 8 handlers at 16-byte boundaries each adding to a
register and jumping back; one warm pass of 480 dispatches, one counted pass of 480, every
branch mispredict of the loop charged to the dispatches. The loop's conditional branches cost about 10 mispredicts, so it
reaches about 98 % at most. Of 40 random orders, 30 gave 91.7 % to 98.1 % (28 of them 97 % or
more) and 10 gave 78.3 % (6 7 3 6 7 0 1 2 2 3 6 3 6 7 2 3) to 85.6 %; among those 10 are
4 5 7 6 3 5 5 4 2 3 1 2 6 1 0 2 (85.4 %) and 5 6 2 6 0 7 3 5 3 1 5 2 7 4 3 4 (85.2 %), in
which the last two opcodes determine the next. The order 0 4 7 1 4 3 4 5 0 0 1 7 5 7 3 1,
whose next opcode also follows from the last two (six handlers, four of them three times),
gave 84.2 % (76 mispredicts, 465 indirect overrides), the same on commit e6be9e3. The stage
paths above are estimates; the unit's timed paths are in ``synthesis.rst``.

Next release (L3-BTB, write queues with probes, copy queue, TAGE rules), what was run: Verilator
and slang lint of both configurations, Verible format of the unit's files, the Yosys
elaboration check of sensor-gateway (``make elab-sensor``: pass; ``elab-edge`` was stopped to
free memory for a testbench build and not repeated). Unit tests with the reference models of
this section (``make test-bpu``, ``test-bpu_sensor``): the L3-BTB hit costs 4 bubbles
(``bpu_l3_hit_bubbles``, maximum and mean 4.00, target at most 5) and the L2-BTB hit 3; both
tests fail on differences listed in the known issues (the L2-BTB victim's timing toward the
L3-BTB, one L2-BTB difference in the random phase of sensor-gateway). ``make test-bpu_smoke``
passes. Top-level programs on sensor-gateway with the RTL before the last prefetch-buffer
changes (drop mark of the grant and answer cycles, the mark's end at the answer):
``perf_l2btb`` 3.000 bubbles, ``perf_branch``, ``perf_tage``, ``perf_indirect``,
``br_patterns``, ``bpu_hist_repair``, ``bpu_jalr_kind``, ``bpu_nonbranch`` and ``csr_custom``
pass; ``perf_region``, ``perf_bias`` and ``bpu_fencei_pf`` stopped on the prefetch buffer's
checker (a drop mark left on a freed entry, fixed since, not rerun). On edge-application with the
final RTL: ``perf_l2btb`` 3.000 bubbles per L2-BTB hit (target at most 3, met),
``perf_tage`` mispredict ratio 0.135 (met), ``perf_indirect`` 994 of 1000 (met),
``perf_branch`` 1.000 cycles per taken branch (met), ``br_patterns``, ``bpu_fencei_pf``,
``bpu_hist_repair``, ``bpu_jalr_kind``, ``bpu_nonbranch``, ``rand_br_1`` and ``csr_custom``
pass (every retired instruction compared with Spike, every checker bound); ``perf_l3btb``: 4.114 bubbles
per L3-BTB hit (target at most 5, met), 41,836 cycles with the L3-BTB on against 61,907 off
(met), 8,204 L3-BTB demand hits against 24,447 demand reads. Its hit ratio, computed first
from ``EVT_L3BTB_READ`` - ``EVT_L1BTB_DEMAND_MISS`` (which counts the wrong-path reads, above),
read 0; with the L2-BTB misses taken from the program's layout it is 1,000 x1000 (target at
least 900, met), with 4.056 bubbles per L3-BTB hit and 41,845 cycles on against 60,023 off
(``make test-top_edge_perf_l3btb``, integration run); ``rand_br_2``, ``rand_fe_1`` and ``rand_fe_2``
pass. Not run:
synthesis and timing of the L3-BTB path (the stage estimates above), a cell count (estimate:
about 1,500 flops and 5,000 cells for the L3-BTB logic and P5, beside its 12 macros).

Split of ``wk_bpu`` into ``wk_bpu_l1`` and ``wk_bpu_l2`` (no behaviour change), what was run:
Verilator and slang lint and the Yosys elaboration check of both configurations, Verible
format; ``make test-bpu``, ``test-bpu_sensor`` and ``test-bpu_smoke`` pass (the unit figures
as above: 1.00 predictions per cycle, 3 bubbles per L2-BTB hit, 4 per L3-BTB hit). The
edge-application programs gave the same figures and cycle counts on the testbench built
before and after the split (same seeds): ``perf_l2btb`` 12,384 cycles, 3.000 bubbles;
``perf_branch`` 3,201 cycles, 1.000 per taken branch; ``perf_bias`` 1,025 and 2 useless
prefetches; ``perf_l3btb`` 320,747 cycles, hit ratio 1,001 x1000, 4.041 bubbles per L3-BTB hit,
41,799 cycles on against 64,895 off; ``rand_fe_1`` 62,431 cycles; ``perf_region`` in its
earlier form 1,059, 518 and 479 demand misses (``make test-top_edge_<prog>``; the earlier
``perf_region`` and the runs before the split from the same testbench command on the earlier
build, which had the trace monitor of ``doc/btbpf.rst`` bound, silent unless enabled). After
the split: ``top_sensor_perf_l3btb`` (its sensor-gateway form: 74,676 cycles in
all, 6,682 cycles with the L3-BTB bit set against 6,630 clear, no L3-BTB) passes.
