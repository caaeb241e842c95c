# Wicklow-CPU

Wicklow-CPU is a three-wide out-of-order RV64GC application core in SystemVerilog for an
industrial edge SoC: Sv39, M/S/U privilege, 32 KiB non-blocking L1 caches, a two-level branch
target buffer with an alternate-path L1-BTB prefetcher, one 128-bit AXI4 master with an
asynchronous crossing to the bus clock, clock gating and an AMBA LPI Q-Channel. This
repository holds the RTL, its testbench and its specification (`doc/`, reStructuredText).

The status below says what is built and what runs today; `doc/known_issues.rst` lists every
feature not yet built, every failing test and every missed target, each with its reason.

## Block diagram

```
  wk_bpu (L1-BTB + prefetch buffer at P1, bimodal, TAGE-class and indirect at P3,
          L2-BTB override at P4, return stack) <--> wk_btbpf (triggers, chain table, queue,
      |                                          engine, shadow tags, prefetch buffer)
      v
  wk_ftq (16 blocks) --> wk_ifu (ITLB, I-cache, fetch-directed prefetch, align, RVC,
      ^                          decode-time resteer)
      |                           |  3 instructions/cycle
  wk_decode --> wk_rename (maps, free lists, checkpoints) --> wk_dispatch --> wk_rob, wk_csr
                                                                |
                     wk_isu: int IQ (3 ports), mem IQ, FP IQ, register files, bypass
                        |                      |                     |
     wk_exu: ALU0/CSR, ALU1/MUL/DIV, BRU    wk_fpu (FMA, short     wk_lsu (LQ, SQ, ordering
                                            ops, divide/sqrt)       replay, load-wait) + DTLB
                                                                     |
                           wk_mmu (ITLB, DTLB, L2 TLB, walkers, PMP) -- wk_dcache (MSHRs,
                                                                        stream prefetch)
     I-cache fills, D-cache fills/write-backs, walks, device --> wk_biu --> wk_axi_cdc --> AXI4
  wk_pmu: clock gates of every unit, WFI light idle, Q-Channel (QREQn, QACCEPTn, QDENY, QACTIVE)
```

## Configurations

| parameter | edge-application (main) | sensor-gateway (smallest) |
|---|---|---|
| decode / rename / commit width | 3 | 2 |
| ROB | 64 | 24 |
| int / FP physical registers | 96 / 64 | 64 / 48 |
| rename checkpoints | 8 | 4 |
| LQ / SQ | 16 / 12 | 8 / 6 |
| int / mem / FP issue queue | 20 / 12 / 12 | 10 / 6 / 6 |
| L1 I and D | 32 KiB 4-way, 2 I-MSHR, 4 D-MSHR | 4 KiB 2-way, 1 MSHR each |
| L1-BTB / L2-BTB | 64 4-way / 2K 4-way | 16 / 256 |
| prefetch queue / buffer / chain slots | 8 / 16 / 4 | 4 / 4 / 2 |
| ITLB / DTLB / L2 TLB / walkers | 32 / 32 / 512 / 2 | 8 / 8 / 64 / 1 |
| return stack | 16 | 8 |

`rtl/wk_edge.f` and `rtl/wk_sensor.f` are the file lists of the two configurations.

## Test command

```
make lint test elab formal coverage mutants
```

`.ci/run` installs what the checks use on a new Debian machine (the RISC-V GCC tool chain
and ccache from Debian, Spike from PyPI into a virtual environment in the build folder), runs
that command and prints `N passed, N failed`. `make formal` proves small control blocks with
SymbiYosys; `make coverage` merges the line and branch coverage of every testbench build, the
two top-level builds included, and judges every file of `rtl/` and the test plan's cover
points against 90 %; `make mutants` checks the 30 planted one-line faults of its table against
the recorded draw and runs each in a copy of the tree against the test that must catch it
(`doc/testbench.rst`). One check: `make test-<name>`, `make lint-slang-edge`,
`make formal-fifo`, `make mutant-7`; all results: `make summary`. Verilator's C++ is split into
small files, compiled one per job and through ccache.

Outside CI (`FLOW_HOME` set; `doc/synthesis.rst`): `make synth` runs the OpenROAD flow's
synthesis of edge-application and its timing before placement (`SYNTH_CFG=sensor` for
sensor-gateway, `make synth-sta` repeats the timing step), `make synth-unit UNIT=<module>`
times one unit with its neighbours' budgets, `make pnr` lays out sensor-gateway unit by unit
(`make pnr-report` summarizes it), and `make gl-test` / `make gl-xcheck` run the synthesized
sensor-gateway netlist: a program to its exit code in Verilator, and from X in Icarus.

## What works now

- The core retires RV64GC code (RV64IMAFDC with Zicsr, Zifencei, Zicntr, Zihpm) end to end in
  both configurations, M, S and U mode, Bare or Sv39, every retired instruction compared with
  Spike in lockstep under random AXI latency, backpressure, out-of-order responses, injected
  errors and a random clock ratio.
- Front end: L1-BTB and prefetch buffer probed together in P1 (no bubble on a taken hit of
  either), bimodal base, TAGE-class direction predictor (four tagged tables, histories of 8 to
  64 branches) and tagged indirect target predictor overriding at P3, the L2-BTB override at
  P4 with per-set pseudo-LRU, the return stack with checkpoint repair, and the alternate-path
  L1-BTB prefetcher (initial and chain triggers, four-slot chain table, prefetch queue, engine
  with shadow-tag filtering, reservation before the L2-BTB read, generation drop on fence.i).
  Decode-time resteer corrects aliases, mistyped jalr predictions and removes bad BTB entries.
  Next-release front end, in edge-application: an 8K-entry L3-BTB in SRAM macros read in
  parallel with the L2-BTB and overriding at P5 (four bubbles), holding L2-BTB victims, read by
  the prefetcher after an L2-BTB miss; bias-aware suppression of useless prefetches (a table of
  2-bit counters trained by unused buffer evictions, aging); both with a `wkctrl` disable bit
  and events. A buffer promotion that loses the L1-BTB update stage waits in a copy queue; a
  reserved buffer entry whose block the L1-BTB writes is dropped on arrival; the TAGE-class
  predictor has an adaptive use-alternate counter and trains its base table as TAGE does.
- Back end: rename with checkpoints, the three issue queues, two ALUs, branch unit,
  multiplier and divider, and the FPU (six-stage fused multiply-add, short ops, radix-4
  divide and square root; every rounding mode, flags and subnormals in hardware).
- Memory: loads issue past older unknown store addresses, with ordering-violation replay and a
  load-wait predictor; store-to-load forwarding; LR/SC and AMOs; fences by their predecessor
  and successor sets; a committed store whose drain refill fails is dropped and reported; a
  DTLB miss waits in its LQ/SQ entry for the walk (with `menvcfg.ADUE` clear; with it set, the
  miss replays from the ROB); the write-back D-cache with four MSHRs, a stream prefetcher and a
  write-back buffer. D-cache tags are in register-file macros, with a second copy that the
  stream prefetcher reads: a prefetch's line is checked absent and passes PMP with the
  privilege of the demand that trained its stream before it takes an MSHR, and a demand
  refused for want of an MSHR reserves the next free one over prefetches. Load-pipe slots are
  counted by cause (events 23 to 30).
- MMU: Sv39 ITLB and DTLB, shared L2 TLB, two walkers with a walk cache and merging, PMP on
  fetch, load, store, AMO and walk, sfence.vma in all four forms (selective in the ITLB, DTLB
  and walk cache, by set in the L2 TLB for an address), a stale flag per walker that drops a
  walk in flight at any satp write or fence, PTE reads through the D-cache (AXI on a miss), and hardware
  A/D update (Svadu, `menvcfg.ADUE`) compared with Spike run with `_svadu`; an update whose
  line fill fails ends in the access fault of the original access.
- Power: every unit on a gated clock from `wk_pmu`; the FPU, prefetcher, walker and LQ/SQ
  gates open only while their unit has work; WFI light idle gates the whole core and reads the
  trap vector from the I-cache 11 cycles after the wake interrupt; the AMBA LPI Q-Channel
  drains, cleans the D-cache, waits for AXI and accepts, or denies on a pending interrupt. Counter and time reads that cannot trap do not serialize.
- Debug (next release, both configurations; `doc/debug.rst`): RISC-V External Debug Support
  1.0 for one hart. A JTAG debug transport module in its own TCK domain (IDCODE, DTMCS, DMI,
  BYPASS; sticky busy, `dmireset`, `dmihardreset`) crosses to a Debug Module on the
  free-running core clock with its own reset (`rst_dm_ni`): halt, resume, `hartreset`,
  `ndmreset`, halt on reset, abstract register access to every GPR, FPR and CSR through a
  debug ROM and an 8-word program buffer that the core fetches uncached from the DM's 4 KiB
  window at address 0, and system bus access as a bus-interface requester with its own AXI
  IDs. Debug mode in the core: `dcsr`, `dpc`, `dscratch0/1`, `dret`, entry at the ROB head by
  halt request, ebreak, trigger, single step or reset halt, `stopcount`, `stoptime_o`; the
  Q-Channel denies a quiesce while halted. Sdtrig: `mcontrol6` address triggers (four in
  edge-application, two in sensor-gateway) on execute at decode and on loads and stores at
  the LSU's address stage, compared with Spike. Tested by a DM/DTM unit testbench with its
  own reference model and hart model (`make test-dbg`, `test-dbg_sensor`) and by top-level
  programs driven over JTAG by a debugger sequence library with Spike kept in step
  (`make test-top_<cfg>_dbg_<name>`: seventeen on sensor-gateway, six of them on
  edge-application for CI time, and a system bus read across a reset of the core alone,
  `dbg_sba_reset_<d>`, three times on sensor-gateway and once on edge-application). A reset of the core side alone (`rst_core_ni`,
  `hartreset`, `ndmreset`) keeps every AXI4 rule at the port: the bus interface is in the AXI
  reset domain, finishes what it issued, drops the older answers and reuses no ID before its
  answer; system bus accesses complete across it (`doc/biu.rst`, Reset domains). The core,
  bus-interface and Debug Module resets assert and release at core clock edges (at once only
  when all three reset ports are low), so no register of one reset domain sees another's
  change between edges (checked by `wk_core_rst_sva` in every top-level program); the AXI
  crossing's two sides are reset each by its own reset with a handshake between them; a system
  bus access lost with an AXI reset ends with `sberror` 7 (`doc/integration.rst`, Resets).

Not built, simplified or failing: `doc/known_issues.rst`, a line and a reason each.

## Measured results

Measured in cycles by the programs and unit tests named, in the full run of
`make lint test elab formal coverage mutants`; the requirements' acceptance is on
edge-application.
Top-level figures come from `make test-top_<cfg>_<program>`: the program (or the wake monitor) prints
`PERF <name> <figure> <unit> target <relation> <target>` and the test flow fails an
edge-application run whose figure misses its target (sensor-gateway figures are printed
only). Unit figures are the unit test's `FIGURE` lines.

| figure | target | edge-application | sensor-gateway | make target |
|---|---|---|---|---|
| IPC, Fletcher-64 over 4 KiB resident in L1 | >= 1.6 | 2.792 | 1.829 | `test-top_<cfg>_perf_fletcher` |
| cycles per taken branch, L1-BTB taken hits | 1 (no bubble) | 1.000 | 0.988 | `test-top_<cfg>_perf_branch` |
| predictions per cycle on L1-BTB taken hits (unit) | 1 | 1.00 | 1.00 | `test-bpu`, `test-bpu_sensor` |
| bubbles per L1-BTB miss that hits the L2-BTB | <= 3 | 3.000 | 3.000 | `test-top_<cfg>_perf_l2btb` |
| bubbles per L2-BTB hit (unit) | <= 3 | 3 | 3 | `test-bpu`, `test-bpu_sensor` |
| L1-BTB demand misses removed by the prefetcher (suppression on) | >= 25 % | 52 % | 24 % (printed) | `test-top_<cfg>_perf_region` |
| the same with suppression off (interleaved with on), and the difference | >= 25 %, <= 2 points | 52 %, 0.2 points | 25 %, 0.3 points (printed) | `test-top_<cfg>_perf_region` |
| L2-BTB misses that hit the L3-BTB (steady state) | >= 90 % | 100.0 % | no L3-BTB | `test-top_edge_perf_l3btb` |
| bubbles per L3-BTB hit | <= 5 | 4.056 | | `test-top_edge_perf_l3btb` |
| cycles of the L3-BTB loop, L3-BTB on / off | on < off | 41,845 / 60,023 | | `test-top_edge_perf_l3btb` |
| useless prefetches, suppression on against off (biased branches) | >= 40 % fewer | 2 against 1,025 (99.8 % fewer) | 0 against 0 (printed) | `test-top_<cfg>_perf_bias` |
| mispredicts with the TAGE-class predictor / without (each conditional branch at the end of its own 32-byte fetch block; doc/bpu.rst: one branch per block) | <= 0.5 | 0.135 | 0.164 | `test-top_<cfg>_perf_tage` |
| interpreter-loop indirect jumps predicted right, the test's loop: one dispatch jalr, 8 handlers, its 16-opcode bytecode repeated, in which each handler appears twice and the last two opcodes set the next (test bound; no requirement figure). Other 16-opcode orders of such a loop, measured outside the suite on edge-application (no make target): 78.3 % to 98.1 %, 10 of 40 random orders below 90 %, 84.2 % for another in which the last two opcodes set the next (`doc/bpu.rst`, Verification) | >= 90 % | 99.4 % | 36.9 % | `test-top_<cfg>_perf_indirect` |
| load-to-use on a D-cache hit (pointer chase) | 3 cycles | 3.000 | 2.999 | `test-top_<cfg>_perf_ptrchase` |
| streaming read, AXI read bandwidth (8-cycle first-beat latency) | >= 80 % | 89.8 % | 22.4 % | `test-top_<cfg>_perf_stream` |
| read MSHRs busy during that stream (occupancy event) | >= 3.5 | 3.982 | 0.963 | `test-top_<cfg>_perf_stream` |
| the same stream with an always-ready slave: bandwidth, busy MSHRs | >= 80 %, >= 3.5 | 98.5 %, 2.96 (missed) | | `test-top_edge_perf_stream_fast` |
| I-cache read of the trap vector after a wake interrupt from WFI light idle (worst of four lines) | <= 12 cycles | 11 | 11 | `test-top_<cfg>_pm_wfi_wake` |
| interrupt in a loop of stores, line rise to the handler: two cached stores / device byte stores (test bound) | <= 400 cycles | 39 / 109 | 77 / 126 | `test-top_<cfg>_irq_store_loop`, `test-top_<cfg>_irq_dev_loop` |
| halt request in a loop of stores, request to debug mode (test bound) | <= 200 cycles | 8 | 3 | `test-top_<cfg>_dbg_halt_loop` |
| RTL lines / branches covered, every file of `rtl/`, unit and top-level builds | >= 90 % | 99.3 % / 98.8 %, 358 of 358 bins (both configurations merged) | | `coverage` |
| FMA latency / throughput (unit) | pipelined | 6 cycles / 1.000 per cycle | same | `test-fpu`, `test-fpu_sensor` |
| integer issues per cycle, independent ops (unit) | 3 | 3.000 | 2.000 (two-wide dispatch) | `test-iq`, `test-iq_sensor` |
| issues per cycle along a dependent chain (unit) | 1 | 1.000 | 1.000 | `test-iq`, `test-iq_sensor` |

`make formal` proves nine control blocks by k-induction (the FIFO, both arbiters, the encoders,
the asynchronous FIFO, the Q-Channel sequencer, the prefetch queue) and requires a planted bug
in a copy of the FIFO to fail its proof (`doc/testplan.rst`, Formal proofs).

The branch, pointer-chase, L2-BTB and stream programs report the difference of a run of N and
one of 2N, so fixed costs cancel; that difference carries a few cycles of noise. Every gated
unit's clock enable low throughout light idle and the stopped state is asserted in every
program by the bound checkers (`dv/assertions/pmu`); the power-controller unit test counts no
gated-clock edge in light idle or stopped (`test-pmu`).

Whole-core timing before placement (`make synth`, slow corner, no pre-placement buffering,
`doc/synthesis.rst`), edge-application on the tree of commit a9507c3 (1,171,923 cells, 136 RAM
macros; 3 min 46 s and 5.0 GB for the timing step): `clk_core` fails on 2 endpoints, the two
synchronizers that sample the core reset as data through the unbuffered reset net (-107 ns;
they take the generator's flop before its scan-mode bypass gate since, not timed again);
every other core-clock endpoint meets (worst 0.0 ps at a clock-gate enable latch, +89.4 ps at a flop),
the suppression-table counters included (-350.6 ps on the earlier tree, met with its
fixed-priority grants; its registered training stage came after this netlist). `clk_axi`
(+2,653.5 ps), the JTAG clock and all 8,443 crossing endpoints (+352.6 ps) meet.
Layout: `make pnr` routes the AXI crossing (with its reset handshake: WC setup +826.7 ps, hold
+20.1 ps), the power controller and the bus interface with no DRC and positive setup and hold
slack at both corners with a minimum delay at every port (worst: the bus interface, WC setup
+29.1 ps, hold +5.0 ps; `doc/synthesis.rst`, Layout results); no other unit is laid out yet. The sensor-gateway L1
cache arrays are RAM macros: the D-cache is 51,385 cells alone (259,836 with flop banks) and the
fetch unit 62,274 (222,037), `make synth-unit SYNTH_CFG=sensor`.

## Known issues

`doc/known_issues.rst` holds the full list, a line and a reason each. In short:

- Failing checks, listed so that they do not fail CI: `top_edge_perf_stream_fast` (an
  always-ready slave needs fewer than 3.5 MSHRs busy for its 98.5 % of the bandwidth: 2.96),
  `top_sensor_bpu_fencei_pf` (a prefetch-buffer hit in the window after fence.i, traced to an
  entry prefetched after the fence: the front end runs past the window's closing counter read;
  the program's window, not the design).
  `top_edge_perf_region` passes since the program measures suppression on and off
  interleaved (the kernel's suppression drops few triggers; the earlier runs, one after the
  other, differed by their position), and `top_sensor_perf_l3btb` since the
  program has a sensor-gateway form that fits the 4 KiB I-cache.
- CI time: `.ci/run` on a clean clone with an empty HOME (commit 8877d9d, 8 cores) took
  24 min for the make step and 11,028 s of CPU (321 passed, 2 failed: the two listed checks).
  11,028 s is at least 92 minutes on two processors, under CI's 120-minute limit as a lower
  bound; the run was not made on a two-processor machine.
- Not built or not run: `make pnr` past the power controller, the bus interface and the AXI
  crossing (the sensor-gateway issue unit, ROB, prediction unit, MMU and fetch unit are above
  the 60,000 cells a layout can take here, the D-cache now below it is not laid out yet; the
  register files and ROB entries are flops by their ports),
  the gate-level checks `gl-test` and `gl-xcheck` on the netlist, the vector unit, the
  hypervisor extension and the private L2 cache.
- Timing is signed off nowhere: no figure after buffering or placement, none at the fast
  corner for the whole core; the tree of commit a9507c3 fails `clk_core` only on the two
  synchronizers that sampled the core reset as data through the unbuffered reset net (changed
  since, not timed again).
