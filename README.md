# Nobeoka-ROC

Nobeoka-ROC is the digital half of a 64-channel self-triggering charge
readout chip for a liquid-argon TPC with pixelated anodes. It stamps
discriminator edges with a 32-bit tile time, sequences the SAR ADCs, merges
the 64 channels into one time-ordered stream, buffers 2,048 records, matches
them against up to eight triggers in flight, and routes 64-bit packets over
four 8b10b links, so that up to 100 chips on a tile reach one controller. It
is written in Verilog-2005 for IHP SG13G2 at 64 MHz.

```
 disc, adc ──> 64 x channel ──> merge ──> hit buffer ──> matcher ──> packet builder ──┐
                                  ^                         ^                          v
                            timing unit <── K-groups ── 4 x link rx <── link_rx     router ──> 4 x link tx ──> link_tx
                                  └──────── SYNC, TRIG, PROBE forwarding ──────────────────────────^
                            configuration <── commands ── router
```

The specification is `doc/interface.rst`, the design is explained in
`doc/design.rst`, the review of the plan is `doc/design_review.rst` and the
route protocol model is described in `doc/route_model.rst`. Software sees
the block through `include/nbk_regs.h`.

## Features

- Leading-edge stamps on the 32-bit tile time, exact across wrap and sync,
  one to four ADC samples per hit, hold-off, conversion deadline, drop runs,
  and cross, periodic forced and injected triggers.
- A wrap-aware, epoch-aware merge tree of two-input minimums delivering one
  record per cycle, with time and sync markers in order.
- A 2,048-record hit buffer in two single-port SRAM banks with overflow runs.
- An eight-slot trigger matcher with window matching across wrap, lowest ID
  in ring order, multi-match flag, late, busy and missed summaries, epochs,
  and streaming, triggered and combined readout.
- Link layer with four-times oversampling, phase picker with drift count,
  word alignment, 8b10b, K-groups inserted anywhere with field CRCs, exact
  arrival and commit edges, XON/XOFF with resend and refresh, lock, PRBS-7
  and loopback.
- Router with data FIFOs and command queues under flow control, sticky
  upstream choice, weighted round-robin, command flooding, hop count, hold,
  ordered route change and failover with a flush marker.
- Timing unit with probes that cancel both ends' drift, sync with
  correction, trigger time, first-copy acceptance and forwarding.
- Register file with counters, the default-ID bootstrap and the flat
  front-end configuration bus.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, bound checkers, `.f` file lists (`rtl/nbk_chip.f` is the shipped build) |
| `rtl/include/` | shared widths, fields, codes and register addresses |
| `dv/` | unit and tile testbenches, bus-functional models, the reference model, the mutant table |
| `doc/` | specification, design, design review, route model |
| `model/` | Murphi models of the route protocol |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration check, synthesis, layout and gate-level flow |
| `scripts/` | test runner helpers and the mutant tool |

## Build and test

The test command, run by CI:

```
make lint test elab mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build and wrapper |
| `make test` | every self-checking unit and tile test, assertions on, fixed seeds, random initial state; `T="a b"` runs chosen tests |
| `make elab` | Yosys reads the whole chip and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv`, a deliberate test bug, to a copy of the RTL and runs its test there, which must fail; `rtl/` itself is never changed |
| `make model` | Rumur on `model/*.m` (outside CI; installs the `rumur` package if missing) |
| `make formal` | SymbiYosys proofs of `formal/` (outside CI) |
| `make coverage` | line and branch coverage of `rtl/` (outside CI) |
| `make synth`, `make pnr`, `make gl-sim` | synthesis and timing, unit-by-unit layout, gate-level check (outside CI) |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and Icarus
Verilog 13 must be on `PATH`. `.ci/run` installs the Debian packages it uses
(`ccache` among them) when they are missing.

## Results

| figure | target | measured | make target |
|---|---|---|---|
| packets per port, nothing else queued | one per 360 cycles | 360.0 cycles per packet | `make test T=link_throughput` |
| flow-control characters on a saturated link | under 1% | 0.77% | `make test T=link_throughput` |
| link delay seen by the receiver | k + 1 for k = 0 to 12, every phase | exact for 156 K-groups | `make test T=link_arrival` |
| merge throughput under backlog | one record per cycle | 1.000 | `make test T=merge_backlog` |
| setup slack at 64 MHz before layout, slow corner | not negative | +5.41 ns | `make synth` |
| hold slack before layout, fast corner | not negative | -0.25 ns unrepaired, +0.002 ns after the flow's hold repair | `make synth` |
| gate-level netlist at 8 channels, from X | outputs known after reset, clean idle links | passes | `make gl-sim` |
| route protocol model | no loss, duplication, reordering or deadlock | passes, 2,865,981 states | `make model` |
| mutants killed | 30 of 30, at most 2 waived | 30 of 30, none waived | `make mutants` |
| router exactly once, merge order, matcher once | proved at small sizes | bounded to depths 11, 11 and 14, no counterexample | `make formal` |
| time-stamp alignment, 2 x 2 tile | 0 ticks | 0 ticks over 5 draws | `make test T=tile_align` |
| time-stamp alignment, 4 x 4 tile | 0 ticks over 50 draws | not measured over 50 draws; 0 ticks on every chip over the 3 draws of `tile_align_4x4` | `make test TILE_TARGETS=1 T=tile_align_4x4_target` |
| time-stamp alignment, 2 x 10 tile | 0 ticks over 50 draws | not measured | `make test TILE_TARGETS=1 T=tile_align_2x10_target` |

## Known issues

Each entry is a missed target, an unmet or skipped check, a known-failing
test or a weakness, with its reason.

- The time-stamp alignment target (0 ticks over 50 draws on a 4 x 4 and a
  2 x 10 tile) has not been measured: a draw of a 4 x 4 tile takes about
  2.5 minutes of simulation, so 50 draws take about two hours a tile. Those
  runs are `make test TILE_TARGETS=1 T="tile_align_4x4_target
  tile_align_2x10_target"`. `make test` runs three draws on the 4 x 4
  tile (`tile_align_4x4`) and five on the 2 x 2 tile (`tile_align`). The
  2 x 10 tile has not been run to completion: its bootstrap alone took over
  ten minutes, and `tile_align_2x10` (three draws) is registered only with
  `TILE_TARGETS=1`.
- The root-port throughput target (97% of line capacity with 16 chips
  saturating) and the 1,800-hit burst target have no test yet.
- `tile_link_reset` and `tile_bitflips` are registered as known failures.
  Each passed in one build and failed in another with the same seed, so the
  outcome depends on the random initial state, which is not yet analysed.
  In the failing runs, `tile_link_reset` found that after a soft link reset
  of both ends the far receiver counted a picker move (`DRIFT` 1, `DELAY`
  with asym), and `tile_bitflips` found a receiver that lost lock under the
  test's flips where the test expects none. Stamps after the next sync were
  still exact.
- A packet that a chip starts toward its parent after the parent's receiver
  has already lost lock is lost without a count on either chip, because
  neither can tell it from a delivered one. A packet cut on the line is
  counted in the parent's `ABORT`.
- The transmitter now chooses a packet's start-of-packet from the router's
  offer in the same cycle, a combinational path from the router's queues
  through the 8b10b encoder that has not been timed.
- `link_reset` fails since that transmitter change (it passes with the
  previous transmitter). After a soft link reset of port A, the link
  testbench's line model expects the far receiver to lose lock at cycle 2528
  and the receiver loses it at 2559, one character later. The model and the
  receiver disagree on the code errors counted in the characters cut by the
  reset. This has not been analysed further.
- After a relock or a soft link reset, one probe from the stale end
  (`DELAY.stale`) restores exact alignment only if the two directions of the
  link have equal delay at that probe, and a picker move between the PROBE's
  arrival and the reply's arrival spoils it (`DELAY.asym` may flag it). The
  rule is tested at unit level only (`timing_design_stale`). The tile
  controller model still computes delays with the reset-only rule and does
  not read the stale flag in the turnaround, and no tile test covers the
  stale rule yet.
- The tile benches run with assertions on but without the units' bound
  checkers. Bound into the chip, which the tile benches compile as a
  hierarchical block, several checkers fired at the first clock edge, before
  the reset synchronizer had asserted, so every checker needs a guard for the
  cycles before the first reset (most have one now). The unit benches run
  with their checkers.
- The tile reference model has no cross, periodic or injection sources and
  no drop runs, and it counts a summary's hits as sample packets (the tile
  tests use single-sample hits, where both readings agree).
- Tile tests not yet written: 2^24 marker and full-buffer cases, conversions
  ending at the deadline.
- The route tests (`tile_route_change`, `tile_failover`, `tile_trig_route`,
  `tile_repick_relock`, `tile_hop_loop`, and with `TILE_TARGETS=1` the
  4 x 4 and 2 x 10 runs of `make route-target`) have not yet been run to a
  result, so none of them is known to pass. Verilator accepts them in the
  2 x 2 bench. Their failover loss check lets a packet be lost only when an
  independent receiver on the chip's own transmitter saw it still on the
  dead line at the cut or starting after it, and it expects the old
  parent's `ABORT` to count exactly the packets in progress at its receiver
  at the cut. A packet that the chip starts on the dead line before either
  receiver has lost lock is not covered by the specification's count rule,
  and the test allows it to be lost without a count.
- `tile_hop_loop` predicts `HOP_KILL` only for a command that has at least
  one port to be forwarded on. The specification does not say whether a
  command over the hop limit with no forwarding port is counted.
- Loopback and PRBS modes are tested only by the link designer's smoke test,
  not by the link testbench.
- The channel controller's only unit test was written with its RTL, so it is
  not an independent check.
- An injection that fires while a channel still holds an earlier one
  replaces it, so the earlier injection writes no entry in that channel. This
  takes two crossings of `INJ_TIME` within the wait, which only a sync that
  jumps back over `INJ_TIME` can cause.
- The channel array's bound checker (cross trigger and held injection) is
  compiled by no testbench, because the tile benches run without the unit
  checkers, so it has only been linted.
- A late, busy or missed summary still waiting when its trigger ID comes
  round again, 128 IDs later, is replaced by the newer one, as the
  specification states. The matcher testbench written from the specification
  forgives only that loss and checks that flagged summaries leave in ID
  order (`matcher_flood` has 51 waiting at once). Where an ID comes round
  with the same flag as its waiting summary, the bench takes the first one
  to leave as the older, so it would report a false missing summary if the
  older was the one lost. No matcher test reaches that case.
- Commands during hold are tested at unit level only
  (`config_design_hold`, with a model of the router's hold). No tile test
  sends commands to a held chip yet. A releasing write whose predecessor's
  reply has not left (a failover right after a release) replaces that reply.
- Timing at 64 MHz is met before layout only, so it is not signed off.
  `make synth` times the 64-channel netlist on an ideal clock with the
  library's wire-load estimates, after `repair_design` has buffered it.
  Setup has +5.41 ns at the slow corner and +9.48 ns at the fast corner (the
  configuration unit, which missed by 15.2 ns in an earlier 8-channel run,
  now has +8.87 ns). Hold fails only into the SRAM macros' data and address
  inputs (-0.25 ns at the fast corner, -0.60 ns at the slow corner). These
  need the delay cells that the flow's hold repair inserts after clock tree
  synthesis. Run on the netlist, that repair closes both corners with about
  200 cells. Each corner is timed on its own copy of the netlist, buffered
  separately, so the two corners do not see exactly the same buffers.
- The chip is about 397,000 cells (6.06 mm² with both SRAM macros), far
  past 40,000 and far more than the 1,760 by 900 µm die set for the whole
  chip in the flow configuration, so `make pnr` lays it out unit by unit.
  Only the hit buffer has been routed (0 router DRC violations), and its
  final checks did not complete. `make pnr` has not been run since
  synthesis stopped letting ABC insert buffers.
- `make gl-sim` checks only that the 8-channel netlist, started from X,
  drives known reset values during and after reset and sends a clean idle
  stream on every link it hears back. No hit, command or packet passes
  through the netlist.
- The merge's low-water mark trails `now - HORIZON` by up to five cycles on
  a quiet chip, because the bound at the top of the merge tree is the release
  key of the cycle its pair registers were loaded. It is never newer than
  the true mark.
- Nothing leaves the merge tree before step 7 of `merge_order`, so depth 11
  sees only four records, and the planted `merge_early_release` fault of
  `make formal-faults` is not caught at that depth (nor at depth 10). Depth
  12 did not finish within the ten minutes allowed for it. The merge harness
  also assumes that a new head is less than a quarter of the 10-bit time
  range old, because a stamp half the range away compares older both ways.
- `make coverage` and `make formal` are not yet part of CI, and coverage has
  not been measured on the whole suite.
- The SymbiYosys checks are bounded, not full proofs: `router_once` to depth
  11, `merge_order` to depth 11 (16 channels, 10-bit time), `matcher_once`
  to depth 14 (18-bit time, one epoch). k-induction and PDR did not close.
  At depth 11 the router check never fills a data FIFO, so a planted late
  XOFF is not caught by it (the SVA version in simulation does catch it).
- Verible cannot parse the `` `pragma diagnostic `` lines used for slang
  waivers, so files that carry them are not checked by the formatter.
