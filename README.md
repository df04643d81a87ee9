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
  correction and a programmable base (`SYNC_BASE`), trigger time,
  first-copy acceptance and forwarding.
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
make lint test elab mutants formal coverage
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build and wrapper |
| `make test` | every self-checking unit and tile test, assertions on, fixed seeds, random initial state; `T="a b"` runs chosen tests |
| `make elab` | Yosys reads the whole chip and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv`, a deliberate test bug, to a copy of the RTL and runs its test there, which must fail; `rtl/` itself is never changed |
| `make model` | Rumur on `model/*.m` (outside CI; installs the `rumur` package if missing) |
| `make formal` | SymbiYosys proofs of `formal/`, bounded at the depths their `.sby` files give (about 4 minutes) |
| `make coverage` | every test again with line and branch coverage of `rtl/`, which must reach 90% of each |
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
| setup slack at 64 MHz before layout, slow corner | not negative | +5.08 ns | `make synth` |
| hold slack before layout, fast corner | not negative | -0.25 ns unrepaired, +0.002 ns after the flow's hold repair | `make synth` |
| gate-level netlist at 8 channels, from X | outputs known after reset, clean idle links | passes | `make gl-sim` |
| route protocol model | no loss, duplication, reordering or deadlock | passes, 2,865,981 states | `make model` |
| mutants killed | 30 of 30, at most 2 waived | 30 of 30, none waived | `make mutants` |
| line and branch coverage of `rtl/`, whole suite | 90% each | 98.8% of lines (1,452 of 1,470), 98.8% of branches (743 of 752) | `make coverage` |
| router exactly once, merge order, matcher once | proved at small sizes | bounded to depths 11, 11 and 14, no counterexample | `make formal` |
| time-stamp alignment, 2 x 2 tile | 0 ticks | 0 ticks over 5 draws | `make test T=tile_align` |
| time-stamp alignment, 4 x 4 tile | 0 ticks over 50 draws | 0 ticks on all 16 chips in every one of 50 draws, deepest chip at 6 hops (8 channels a chip, unit checkers bound) | `make align-target` |
| time-stamp alignment, 2 x 10 tile, ten-hop route | 0 ticks over 50 draws | 0 ticks on all 20 chips in every one of 50 draws, deepest chip at 10 hops (8 channels a chip), on the design before its router, link and hold changes; on the current design 0 ticks in each of the first 21 draws, the rest not yet run | `make align-target` |
| root port, every chip of a 4 x 4 tile (8 channels a chip) overflowing | at least 97% of line capacity | 99.25% over 36,000 line bits (397 packets for 400), of which hits 9.50% | `make throughput-target` |
| 1,800-hit burst into one chip in triggered mode | nothing lost, summary counts exact | 1,800 of 1,800 hits tagged once, summary count 1,800, no drop | `make burst-target` |
| route change with packets in flight on the old and the new upstream port, all chips streaming, 4 x 4 tile | nothing lost, duplicated or reordered from any source | passes, counters unmoved | `tile_route_change_4x4` (`make route-target`) |
| failover by a cut upstream link in mid-traffic and with the subtree saturating, 4 x 4 tile | only packets on the cut line lost, and counted | passes | `tile_failover_4x4` (`make route-target`) |
| receive-phase re-pick between probe and sync, relock then probe then sync, 4 x 4 tile | 0 ticks on every chip | 0 ticks | `tile_repick_relock_4x4` (`make route-target`) |

## Known issues

Each entry is a missed target, an unmet or skipped check, a known-failing
test or a weakness, with its reason.

- The 50-draw alignment run on the 2 x 10 tile (`make align-target`) has
  been completed only on the design before this landing's router, link and
  hold changes (0 ticks in all 50 draws). On the current design it had
  finished 21 draws, all at 0 ticks on every chip, when it was stopped for
  time; a 2 x 10 draw takes about 1.5 minutes on a loaded machine.
- The alignment figures of the 4 x 4 and 2 x 10 tiles come from chips built
  with 8 channels (`NUM_CHANNELS`), because alignment does not depend on the
  channel count and a 64-channel chip simulated about 2.5 times slower. The
  2 x 2 tile keeps 64 channels. `make test` runs three draws on the 4 x 4
  tile (`tile_align_4x4`) and five on the 2 x 2 tile (`tile_align`). The
  2 x 10 tile is built only by `make align-target` and with
  `TILE_TARGETS=1`.
- The tile bench bootstraps without waiting for replies: the next chip's
  port is opened and its `CHIP_ID` written to ID 126 while the previous
  chip's `CHIP_ID` write may still be on its way in another branch. Only one
  chip with ID 126 is then reachable by any one command, because commands
  along one path stay in order, but for a moment two such chips are
  reachable, which the specification's bootstrap rule forbids when read
  literally.
- CI misses its half-hour aim. A clean `.ci/run` (lint, 114 tests, elab,
  30 of 30 mutants killed, three bounded proofs and coverage) took 51
  minutes on the 8-core development machine: about 21 for `make test`, 10
  for `make mutants` and `make formal`, and 27 for `make coverage`, which
  builds every bench again with coverage and runs every test a second time.
  The tile benches (2 x 2 at 64 channels and 4 x 4 at 8 channels) take
  about 5.5 minutes each to build, and the longest tile tests take 3 to 5
  minutes each.
- The tile benches compile the chip flat, with every unit's bound checker.
  The testbench module's own C++, about 20 MB because Verilator inlines the
  test tasks at every call, is compiled at -O0 (`dv/tile/tile_build.mk`),
  which took its compile from over twenty minutes to under one. A 2 x 2
  bench then builds in about 5 minutes on a lightly loaded 8-core machine.
- With every chip of the 4 x 4 tile overflowing its hit buffer, the root
  port is full but carries mostly error reports (`make throughput-target`).
  Each chip sends a BUFFER_DROP report every 4,096 cycles ahead of its data,
  while its share of the root link is one packet per 5,760 cycles, so hits
  took 9.50% of the line in the measured window. The specification allows
  this, and the 97% figure counts every packet. From 12 overflowing chips on,
  the reports alone exceed the root link.
- The throughput test checks every hit that reaches the controller against
  the model, in order and once, but only 24 to 54 hits a chip arrive and no
  drop run does. A run waits behind the 2,044 records ahead of it in its
  buffer, about 11.8 million cycles at a chip's share of the root link. The
  test therefore ends by switching every chip to triggered readout, which
  discards what the buffers hold. Overflow is checked through `BUF_DROPS`,
  which must equal the sum of the chip's BUFFER_DROP reports, and through a
  bound on the hits taken and not sent. The test's check of drop runs in the
  stream has never seen a run. The buffer runs saturate (RUN_SATURATED
  reports from every chip), which the test accepts without predicting how
  many.
- The burst target has been run with one seed, on the deepest chip of the
  2 x 2 tile, and only with the shape given under Burst capacity in the
  interface specification. The reference model decides a channel FIFO's
  state only when every head leaves within a band after it is releasable, so
  the burst test narrows that band to the 4 cycles the loss-free rate implies
  at its spacing.
- The tile's line monitors take a realigning comma as known from its
  seventh bit and still decode the character in progress at the old
  alignment. The specification does not say in which cycle a realignment
  happens, and `tile_bitflips` agrees with the chip on random initial
  states 1 to 8. Where decoding the whole code-group and decoding it sub-block
  by sub-block give different verdicts, the port tests compare only the sum
  of `CODE_ERR` and `DISP_ERR`.
- The first character after a chip reset or a soft link reset is always an
  IDLE, so a K-group or a XON or XOFF that is due at that boundary waits one
  character. Each soft link reset costs the far receiver 3 to 5 code or
  disparity errors while the line is low, so two soft resets of one link
  within one lock window (`LOCK_CFG.window` characters) can make the far
  receiver lose lock at the reset values of `LOCK_CFG`.
- A packet that a chip starts toward its parent after the parent's receiver
  has already lost lock is lost without a count on either chip, because
  neither can tell it from a delivered one. A packet cut on the line is
  counted in the parent's `ABORT`.
- The transmitter chooses a packet's start-of-packet from the router's offer
  in the same cycle, a path from the router's queues through the 8b10b
  encoder. `make synth` times it before layout only (+8.95 ns in the link
  transmitter at the slow corner).
- The link testbench cannot see `PORT_TEST_TIME` run out at the link
  unit's ports, so a test mode ending by itself is tested on the tile only
  (`tile_modes_port_test`). Where the specification leaves a PRBS detail
  open, the link testbench takes one reading: an IDLE carries no sequence
  bits, a character with 4 or more wrong bits is counted and reseeds the
  checker, K-characters do not advance the sequence, and PRBS is checked
  only while the receiver is locked. Port modes are changed only while the
  receiving side is quiet, so a mode change that cuts a packet is not
  tested there.
- After a relock or a soft link reset, one probe from the stale end
  (`DELAY.stale`) restores exact alignment only if the two directions of the
  link have equal delay at that probe, and a picker move between the PROBE's
  arrival and the reply's arrival spoils it (`DELAY.asym` may flag it). The
  rule is tested at unit level (`timing_design_stale`) and on the tile by
  `tile_route_stale_probe`, which covers a relock of the controller's link
  only, with equal delays both ways. A soft link reset, a picker move
  between PROBE and reply and a probe between two stale ends are not
  covered on the tile, and the controller model has no soft link reset of
  its own end.
- The tile reference model covers periodic forced triggers only for a
  power-of-two `PERIOD`. The specification does not give the `adc_start`
  cycle of a periodic sequence, and the model expects it in the cycle after
  the firing. It lets a channel FIFO head leave up to 100 cycles after it is
  releasable and reports a drop decision inside that band as undecidable, so
  the drop-run tests keep their hits clear of it. A cross trigger from an
  edge that its own channel ignored is also reported as undecidable, because
  the specification does not say whether such an edge fans out.
- Hit-buffer overflow and stale epochs are predicted by the model only when
  a test asks for it (`tile_buffer_full`, `tile_buffer_stale`). The model
  stops with "not modelled" at a saturating buffer run, a channel drop run
  reaching a full buffer, a marker while a buffer run is pending and a drop
  run in a stale epoch, which no test reaches. When a buffered record
  leaves is estimated (one record a cycle once decidable, 400 cycles a hop
  for every packet sent), and a state inside that band is reported as
  undecidable. It counts one `BUFFER_DROP` event per dropped hit and one
  `STALE_EPOCH` event per stale record, and the tests use single-sample hits
  only, where the readings agree. `tile_buffer_full` fills the root chip's
  buffer in triggered readout with `RUN_ROOM` at its reset value. The same
  test in combined readout (`+combined=1`) takes about 760,000 more cycles
  and is run only by hand.
- The counter checks of `tile_modes_counters` are exact for `PKT_IN` and
  `PKT_OUT` only on a quiet tile with one command at a time and check
  `KCHAR_OUT` only against a bound of one flow-control character per 128
  characters. `XOFF_TIME` is seen only at zero and `FIFO_OVERFLOW` is never
  moved on the tile, because every far end obeys XOFF and resends it, so
  the overflow event is tested at the router only (`router_fifo_threshold`).
  Back-to-back failovers are likewise tested at unit level only
  (`router_design_failover_link`), one failover at a time on the tile. The error counters
  (`CODE_ERR`, `DISP_ERR`, `CRC_ERR`, `FIELD_ERR`, `PRBS_ERR`, `ABORT`,
  `LOCK_LOSS`) are checked exactly against independent line watchers under
  injected flips and a cut line by `tile_ports_prbs`, `tile_ports_loopback`
  and `tile_ports_counters`. Flips on the controller's own link are made in
  the controller's transmitted code, in bits a to d only.
- The port tests take PRBS readings the specification leaves open: an IDLE
  does not advance the sequence and the wrong bits of a reseeding character
  are counted. A port's PRBS window is taken from its own transmitter, from
  the mode's first IDLE to the first character after it, so a data
  character arriving within one character of a mode change could be counted
  differently by the chip.
- A hit whose edge falls in the first cycle after a chip reset is checked
  through its `adc_start`, `CH_HITS` and the `TIME` register, not through its
  stamp. The chip has no upstream port until it is bootstrapped again, and
  its local packets are discarded until then, as the specification states.
- `tile_resets_link` finds the start of a soft link reset from the fall of
  `link_tx` into a low run longer than 8b10b allows, which is exact only
  when the fall is off the bit grid. The far end's character therefore
  reached the first cycle after the reset exactly in only some of the runs
  (east 1 of 4, south 2 of 4, north 3 of 4). To place it, the line into the
  port is lengthened during the reset to up to 39 cycles, beyond the
  specification's 13, and stepped back one cycle at a time before the next
  probe. K-groups dropped during a soft link reset and probe requests to a
  port in reset are not tested, and loss below a reset port is checked
  against a bound, not an exact count. Only chip 0's ports (soft reset) and
  chips 3 and 1 (chip reset) are exercised.
- `tile_time_marker` finds the root chip's sync load edge from the markers
  the chip produces, by a search over `SYNC_BASE`, because the
  specification places the load only relative to the field check. The model
  predicts markers next to a sync load only when every load edge in its
  range gives the same markers, or after that search, and a count from
  reset that reaches 2^24 without a sync is not modelled. The 32-bit stamp
  rebuild uses the last marker seen in a compared window, so a marker that
  arrives between two windows is missed. `tile_time_wrap` uses the reset
  `PRE` and `POST`, one window across the wrap in each of triggered and
  combined readout, and its exact-L trigger is accepted at the root only.
  Time markers at a full hit buffer are not tested.
- The route tests run in `make test` on the 2 x 2 tile (`tile_route_change`,
  `tile_failover`, `tile_trig_route`, `tile_repick_relock`). Their 4 x 4
  versions in `make route-target` pass, run from that bench.
  `tile_long_route`, the 19-hop route on the 2 x 10 tile with the hop limit
  raised, has no result, so a route longer than 15 hops is untested. On a
  loaded machine one C++ unit of the 2 x 10 bench alone compiled for over 40
  minutes, and the runs were stopped before the test itself started, so
  where its earlier run spent its time is not known. The
  failover loss check lets a packet be lost only when an independent
  receiver on the chip's own transmitter saw it still on the dead line at the
  cut or starting after it, and it expects the old parent's `ABORT` to count
  exactly the packets in progress at its receiver at the cut. A packet that
  the chip starts on the dead line before either receiver has lost lock is
  not covered by the specification's count rule, and the test allows it to be
  lost without a count.
- `tile_hop_loop` predicts `HOP_KILL` only for a command that has exactly
  one port to be forwarded on, which is all the 2 x 2 loop has. The
  specification does not say how a command over the hop limit with no port
  or several ports to be forwarded on is counted. Broadcasts executed at the
  limit are not tested on the tile.
- The ordered route change of the specification opens the new parent's
  `COMMAND_MASK` before the releasing write. A copy of that write through
  the new parent can then be executed a second time after `CMD_ENABLE` has
  moved. The tile bench's route change discards such a second reply, and
  `tile_route_hold_commands` opens the mask after the release instead.
- The channel controller's only unit test was written with its RTL, so it is
  not an independent check.
- An injection that fires while a channel still holds an earlier one
  replaces it, so the earlier injection writes no entry in that channel. This
  takes two crossings of `INJ_TIME` within the wait, which only a sync that
  jumps back over `INJ_TIME` can cause.
- A late, busy or missed summary still waiting when its trigger ID comes
  round again, 128 IDs later, is replaced by the newer one, as the
  specification states. The matcher testbench written from the specification
  forgives only that loss and checks that flagged summaries leave in ID
  order (`matcher_flood` has 51 waiting at once). Where an ID comes round
  with the same flag as its waiting summary, the bench takes the first one
  to leave as the older, so it would report a false missing summary if the
  older was the one lost. No matcher test reaches that case.
- `tile_route_hold_commands` sends eight commands to a held chip in
  mid-traffic and checks which are executed, the replies and
  `HOLD_REFUSED`, for one hold. Replies left from an earlier hold and a
  releasing reply replaced by a failover are tested at unit level only
  (`config_design_hold`). A releasing write whose predecessor's reply has
  not left (a failover right after a release) replaces that reply.
- Timing at 64 MHz is met before layout only, so it is not signed off.
  `make synth` times the 64-channel netlist on an ideal clock with the
  library's wire-load estimates, after `repair_design` has buffered it.
  The figures below come from the current RTL with `SYNC_BASE` and the
  transmitter's bit grid on the residence counter, but without the one-line
  change that counts test-mode characters toward the flow-control refresh.
  Setup has +5.08 ns at the slow corner (worst path from `adc_done` into the
  error collector's counters) and +9.35 ns at the fast corner. The worst
  slack per unit at the slow corner is +8.96 ns in the configuration unit,
  +8.95 ns in the link transmitter and +11.27 ns in the timing unit. Hold
  fails only into the SRAM macros' data and address inputs (-0.25 ns at the
  fast corner, -0.60 ns at the slow corner). These need the delay cells that
  the flow's hold repair inserts after clock tree synthesis. Run on the
  netlist, that repair closes both corners (+0.002 ns fast with 186 cells,
  +0.024 ns slow with 205 cells). Each corner is timed on its own copy of the netlist, buffered
  separately, so the two corners do not see exactly the same buffers.
- The chip is 395,760 cells (6.07 mm² with both SRAM macros), far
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
- `make coverage` has no cover points of a test plan, only line and branch
  coverage. It leaves out the bound checkers, and `nbk_chip` and
  `nbk_merge_group`, which hold only instances and continuous assignments
  and so have no coverage points.
- The SymbiYosys checks are bounded, not full proofs: `router_once` to depth
  11, `merge_order` to depth 11 (16 channels, 10-bit time), `matcher_once`
  to depth 14 (18-bit time, one epoch). k-induction and PDR did not close.
  At depth 11 the router check never fills a data FIFO, so a planted late
  XOFF is not caught by it (the SVA version in simulation does catch it).
