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

## Release 1.0

Release 1.0 of the digital half is tagged `v1.0`. It has every feature of the
first release in RTL, each tested on the tile against the reference model:
all readout modes and trigger sources, the hit path from the channels to
the packet builder, the four-port link layer with its test modes, the
router with ordered route change and failover, the timing unit's sync,
trigger and probe handling, and the register file with its counters. The
later work (fine time, delta-coded stamps, two upstream links, waveform
sampling and triplicated configuration) is not in it. This tree adds fine
time to it (see below).

Release 1.0 contains the RTL, the interface specification, the design
notes, the design review, the testbench with its reference model and
bus-functional models, the proofs, the route protocol models and the flow
scripts. It was signed off on these results, each in the table below with
the make target that measured it:

* `make ci` passes with 135 tests, every proof, 34 of 34 mutants killed,
  99.1% of lines and 98.7% of branches covered and all 71 cover points of
  the test plan reached.
* Every unit passes `make pnr-unit` at both corners with every net routed
  and no DRC violation: the hit buffer, the channel array at 8 channels,
  the merge at 16 channels, the matcher, the packet builder, the router,
  the link receiver and transmitter, the timing unit, the error collector
  and the configuration unit at 8 channels. `make synth` times the whole
  chip at 64 channels.
* The target runs (50 alignment draws on the 4 x 4 and 2 x 10 tiles, the
  route change, failover, re-pick, long route and 20 burst runs) pass on
  the release RTL.
* A chip whose line to its parent is cut in one direction is no longer
  stranded: the far-end flow-control state returns to XON without lock.

The open points that remain are in the known issues below. None of them is
a missing feature, a known data corruption or a hang.

The specification is `doc/interface.rst`, the design is explained in
`doc/design.rst`, the review of the plan is `doc/design_review.rst` and the
route protocol model is described in `doc/route_model.rst`. Software sees
the block through `include/nbk_regs.h`. The test plan with its cover
points is `doc/test_plan.rst`.

## Fine time

Fine time gives each hit's time to a quarter tick (3.906 ns). The analog
half's DLL delivers three more phases of `clk` on `clk_phase[2:0]`, a
quarter, a half and three quarters of a period late. Each channel samples
its discriminator on all four phases in `nbk_fine_sampler`, and the
position of the first high sample of the four gives the fine time *q*
(0 to 3). The edge and its coarse stamp still come from phase 0 alone, so
a stopped, stuck or missing phase can spoil *q* but never makes or loses a
hit. Fine time is off after reset, and then every packet, register and
cycle is that of release 1.0.

`MODE.fine` (bit 6) is written like any other field but takes effect at the
next sync load, with the new epoch, so every hit of an epoch has one format
and the sync marker shows the change. `MODE.fine_active` (bit 7) reads the
value in force. The merge orders by epoch, stamp, *q* and channel. A hit
packet stamped with fine time carries *q* in bits that its layout frees.
Only sample 0 of a tagged hit is tagged, and its later samples leave as
untagged packets with their index. A cross-triggered hit takes the *q* of
the edge that fanned out, a forced hit has *q* = 0 and an injected hit the
value in `INJ_CODE.fine`. Four 32-bit code-density counters
(`FINE_COUNT0` to `FINE_COUNT3`, selected by `FINE_SELECT`) count own-edge
hits by *q*, for one channel or all, so that software can measure each bin.
The interface specification (Fine time, Fine-time mode, Hit packet with fine
time, Code-density counters) gives the rules, and the design review's rows
F1 to F4 the faults found in the plan.

After CTS the flow adds a buffer chain at each phase pin, because CTS
balances each clock tree on its own and the phase trees of a few dozen
sinks would otherwise reach the sampling flops about 0.85 ns before the tree
of `clk`.

Fine time passes `make ci` with every release 1.0 test passing and
30 new tests: the sampler benches, the fine-time tests of the
channel, merge, matcher and configuration benches, and eight tile tests on
the 2 x 2 tile of 8-channel chips. `make synth` and `make gl-sim` pass with
one fine-time hit at gate level. The merge's layout passes again, and the
channel array's meets the phase spread budget but misses hold by 0.006 ns
(see the known issues).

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
- Fine time to a quarter tick from four-phase sampling of each
  discriminator, with code-density counters for calibration.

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
make ci
```

`make ci` runs lint, elab, the proofs and the mutants beside one run of
every test on benches built with coverage, which gives both the verdicts
and the coverage.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build and wrapper |
| `make ci` | `lint`, `elab`, `formal` and `mutants` beside `coverage`, which is the one run of every test |
| `make test` | every self-checking unit and tile test, assertions on, fixed seeds, random initial state; `T="a b"` runs chosen tests |
| `make elab` | Yosys reads the whole chip and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv`, a deliberate test bug, to a copy of the RTL and runs its test there, which must fail; `rtl/` itself is never changed |
| `make model` | Rumur on `model/*.m` (outside CI; installs the `rumur` package if missing) |
| `make formal` | SymbiYosys proofs and cover tasks of `formal/`, each reported as a full proof or bounded with its depth |
| `make formal-faults` | each planted fault of `formal/faults.txt`, a deliberate test bug, must be caught by its proof (outside CI) |
| `make coverage` | every test once on benches built with line, branch and user coverage, with its verdict; fails on a failed test, below 90% of the lines or branches of `rtl/`, or on a cover point of the test plan that is neither reached nor excluded with a reason |
| `make align-target`, `make throughput-target`, `make burst-target`, `make route-target` | the target runs on the 4 x 4 and 2 x 10 tiles (outside CI) |
| `make synth`, `make unit-ports` | synthesis and timing of the chip at 64 channels, and the check of the constraints' port table against the RTL (outside CI) |
| `make pnr`, `make pnr-unit PNR_UNIT=<unit>` | unit-by-unit layout (outside CI) |
| `make gl-sim`, `make gl-sim-rtl` | the gate-level test on the synthesized 8-channel netlist, and the same test on the RTL (outside CI) |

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
| cells of the chip at 64 channels | reported | 423,451 (6.36 mm² with both SRAM macros); per unit: channel array 188,703, configuration 77,985 (register file 75,449, command pipeline 2,536), merge 55,087, matcher 34,464, router 21,668, link receivers 13,258 and transmitters 8,440 (four each), timing 10,143, packet builder 6,867, hit buffer 4,051, error collector 2,765, top-level glue 20. Release 1.0 had 412,360 | `make synth` |
| setup slack at 64 MHz before layout, slow / fast corner | not negative | +3.225 ns slow, +3.480 ns fast (worst path the phase-3 crossing into `clk` in every channel, a quarter period less the uncertainty); the hit buffer's worst path is +7.576 ns as in release 1.0 | `make synth` |
| hold slack before layout, fast / slow corner | not negative | -0.235 ns fast, -0.574 ns slow before repair, only into the SRAM data inputs; +0.002 ns and +0.006 ns after the flow's hold repair (186 and 212 cells) | `make synth` |
| gate-level netlist at 8 channels, from X | outputs known from the first reset edge, default-ID bootstrap, register write and read-back, one streaming hit with the stamp, code and CRC-8 of the specification, then fine time on at a sync and one fine-time hit with its stamp and *q* from the testbench's own phase edges | passes: hit packet 3C 02A14005866740FD 304 cycles after the edge, sync marker 02A2013FC5DC0535, fine-time hit 3C 02A1680193D68896 (stamp A0064F, *q* = 2) 304 cycles after its edge, simulation 338 s; the netlist's log equals that of `make gl-sim-rtl` | `make gl-sim` |
| layout of the hit buffer (both SRAM macros, 6,309 cells) | every net routed, 0 DRC, slack not negative at both corners | passes: setup +1.040 / +1.993 ns, hold +0.049 / +0.080 ns (slow / fast and fast / slow) | `make pnr-unit PNR_UNIT=nbk_hit_buffer` |
| layout of the link transmitter (3,083 cells), with `rst` budgeted at depth 1 | the same | passes: setup +0.260 / +1.438 ns, hold +0.167 / +0.339 ns | `make pnr-unit PNR_UNIT=nbk_link_tx` |
| layout of the link receiver (4,851 cells), with `rst` budgeted at depth 1, on the RTL with the far-end state's return to XON | the same | passes: setup +0.513 / +1.794 ns, hold +0.131 / +0.339 ns | `make pnr-unit PNR_UNIT=nbk_link_rx` |
| layout of the error collector at 64 channels (3,443 cells) | the same | passes: setup +0.566 / +1.818 ns, hold +0.272 / +0.383 ns | `make pnr-unit PNR_UNIT=nbk_error_collect` |
| layout of the timing unit (13,816 cells), with `port_up` at depth 1 and the transmitters' ready outputs at depth 2 | the same | passes: setup +0.733 / +1.862 ns, hold +0.024 / +0.372 ns | `make pnr-unit PNR_UNIT=nbk_timing` |
| layout of the packet builder (8,719 cells) | the same | passes: setup +0.261 / +1.420 ns, hold +0.060 / +0.259 ns | `make pnr-unit PNR_UNIT=nbk_packet_builder` |
| layout of the router (33,005 cells placed) | the same | passes: setup +0.160 / +0.486 ns, hold +0.036 / +0.368 ns, every net routed, 0 DRC, at 25% core utilization, a placement density of 0.38 and pins on both layer pairs; the five earlier layouts at 35% and 0.48 missed setup or were stopped in detailed routing | `make pnr-unit PNR_UNIT=nbk_router` |
| layout of the merge at 16 channels with fine time (25,405 cells) | every net routed, 0 DRC, slack not negative at both corners | passes: setup +0.825 / +1.913 ns, hold +0.181 / +0.682 ns, with a hold repair margin of 0.35 ns for this unit. Its detailed routing was interrupted by a full disk and run again from the global routing result. Release 1.0's layout passed at +0.474 / +1.757 and +0.190 / +0.655 ns | `make pnr-unit PNR_UNIT=nbk_merge` |
| layout of the matcher (42,061 cells placed) | the same | passes: setup +0.902 / +2.133 ns, hold +0.013 / +0.485 ns, every net routed, 0 DRC, at 25% core utilization, a density of 0.38 and pins on both layer pairs; the three earlier layouts were stopped in the first pass of detailed routing | `make pnr-unit PNR_UNIT=nbk_matcher` |
| layout of the channel array at 8 channels with the phase clocks (35,414 cells) | the same | misses hold by 0.006 ns at the fast corner on flop outputs that drive the unit's ports (`fine_event`, `run_saturated_event`, `m_head_data`); every net routed, 0 DRC, setup +1.285 / +2.082 ns, hold +0.519 ns at the slow corner. Its global routing was interrupted by a full disk and run again from the CTS result. Release 1.0's layout passed at +1.355 / +2.064 and +0.012 / +0.476 ns | `make pnr-unit PNR_UNIT=nbk_channel_array` |
| spread of the four phases' clock arrival at each channel's sampling flops, less the ideal p x T/4, channel array at 8 channels | within 390 ps at both corners | 307.0 ps slow (channel 0), 93.1 ps fast (channel 7), with the buffer chains of 6 cells on each phase pin; without them, 0.84 to 0.99 ns at the slow corner after CTS | `make pnr-phase-spread PNR_UNIT=nbk_channel_array` |
| layout of the configuration at 8 channels (46,102 cells placed) | the same | passes: setup +1.088 / +1.958 ns, hold +0.075 / +0.517 ns, every net routed, 0 DRC, with the matcher's settings; the two earlier layouts were stopped in the first pass of detailed routing | `make pnr-unit PNR_UNIT=nbk_config` |
| route protocol models | no loss, duplication, reordering or deadlock | pass: `route.m` 1,755,513 states (112 s), `route_cmd.m` 5,387, `route_cut.m` 9,581, `route_pipe.m` 741; 3 min 21 s in all on a loaded machine | `make model` |
| mutants killed | 30 of 30, at most 2 waived | 40 of 40 rows killed by their tests' own checks, none waived, six of them on fine-time lines | `make mutants` (in `.ci/run`) |
| line and branch coverage of `rtl/`, whole suite | 90% each | 99.2% of lines (1,556 of 1,569), 98.8% of branches (804 of 814) | `make coverage` (in `.ci/run`) |
| test-plan cover points, whole suite | every point reached or excluded with a reason | 85 of 85 reached, none excluded | `make coverage` (in `.ci/run`) |
| router exactly once and in order per source, FIFO-head progress, under XOFF and XON, route change and failover | proved at small sizes | full proof by k-induction (4-packet FIFOs, XOFF at 2, XON at 1); covers reach a full FIFO, XOFF, XON, a route change and a failover | `make formal` |
| router at a soft link reset: nothing leaves a port's data FIFO or goes out on that port while it is in reset | proved | full proof with every input free; covers reach a grant to that FIFO in the first cycle of its port's reset | `make formal` |
| merge output order and release rule | proved at small sizes | bounded to depth 11 (16 channels, 4 live, 8-bit time); covers reach a tile-time wrap | `make formal` |
| matcher emits each hit once, lowest matching ID | proved at small sizes | at most once and in order: full proof by k-induction (8-bit tile time, 3-bit `LATENCY` and `PRE`, 4-bit `POST`, G of 2, 6-bit trigger IDs, eight slots, no sync); covers reach a full trigger table and a tile-time wrap; lowest ID checked by concurrent assertions in simulation only | `make formal`, `make test T=formal_props_matcher_random` |
| planted formal faults caught | every one | 7 of 7 | `make formal-faults` |
| CI on an 8-core machine | under 30 minutes | 2,472 s (41.2 minutes) and 10,595 s of processor time on a fresh clone with an empty HOME, beside two layout runs of three and four threads; 165 passed, 0 failed. Release 1.0 took 1,698 s and 8,389 s beside layout runs, and 741 s and 5,725 s on an idle machine | `.ci/run` |
| CI on two cores (`taskset -c 0,1`, `JOBS=2` from `nproc`) | well under 120 minutes, under 10,000 s of processor time | not measured with fine time. Release 1.0 took 2,602 s (43.4 minutes) and 5,178 s of processor time with 133 tests | `.ci/run` |
| time-stamp alignment, 2 x 2 tile (8 channels a chip) | 0 ticks | 0 ticks over 5 draws | `make test T=tile_align` |
| time-stamp alignment, 4 x 4 tile | 0 ticks over 50 draws | 0 ticks on all 16 chips in every one of 50 draws (five runs of ten, seeds 11 and 41 to 44), deepest chip at 6 hops, 8 channels a chip, on the release RTL | `make align-target` |
| time-stamp alignment, 2 x 10 tile, ten-hop route | 0 ticks over 50 draws | 0 ticks on all 20 chips in every one of 50 draws (five runs of ten, seeds 12 to 16), deepest chip at 10 hops, 8 channels a chip, on the release RTL | `make align-target` |
| root port, every chip of a 4 x 4 tile (8 channels a chip) overflowing | at least 97% of line capacity, at least 90% of its packets hits | 99.25% of line capacity (397 packets in 36,000 line bits), hits 96.98% of its packets (385 hits, 12 error reports), on the release RTL; the drained root and deepest chips delivered 3 buffer runs each (over 1,576 and 1,562 hits), matching the model, `BUF_DROPS` and their reports | `make throughput-target` |
| 1,800-hit burst into the root chip and into the deepest chip in triggered mode, seeds 22 to 31 | nothing lost, summary counts exact | 20 of 20 runs on the release RTL lose nothing: 1,800 of 1,800 hits tagged and a summary count of 1,800 in each, 440 to 510 s of processor time a run | `make burst-target` |
| route change with packets in flight on the old and the new upstream port, all chips streaming, 4 x 4 tile | nothing lost, duplicated or reordered from any source, no command executed twice | passes on the release RTL, 447 replies for 447 commands, counters unmoved | `tile_route_change_4x4` (`make route-target`) |
| failover by a cut upstream link in mid-traffic and with the subtree saturating, 4 x 4 tile | only packets on the cut line lost, and counted | passes on the release RTL; the chip held the parent's XOFF at the cut, and the flush marker was its only packet on the old line after it | `tile_failover_4x4` (`make route-target`) |
| receive-phase re-pick between probe and sync, relock then probe then sync, 4 x 4 tile | 0 ticks on every chip | passes on the release RTL, every chip's records matched at the model's stamps | `tile_repick_relock_4x4` (`make route-target`) |
| 19-hop route on the 2 x 10 tile at the reset hop limit (31) | every packet delivered, a looping route killed and counted | passes on the release RTL: every chip's records matched, 5 hop kills predicted and counted, 441 s of processor time | `tile_long_route` (`make route-target`) |

## Known issues

Each entry is a missed target, an unmet or skipped check, a known-failing
test or a weakness, with its reason.

Fine time:

- The channel array laid out at 8 channels with the phase clocks misses
  hold by 0.006 ns at the fast corner, on flops that drive the unit's ports
  straight, as the merge's layout once did. The merge passed after its hold
  repair margin was raised to 0.35 ns. The channel array has not been laid
  out again with that margin.
- The processor time of `.ci/run` with fine time was measured only beside
  two layout runs, at 10,595 s, above the 10,000 s budget. Release 1.0 took
  8,389 s under such load and 5,725 s on an idle machine, and the fine-time
  tests add about 1,300 s of tile simulation. The run on two cores has not
  been repeated, so the budget is not shown to be met.

- The phase spread is measured on the channel array laid out alone at 8
  channels, where the tree of `clk` is that unit's. In the whole chip the
  tree of `clk` spans every unit and its insertion delay grows, while the
  buffer chains are sized after CTS of the unit. The whole chip has not
  been laid out, so the spread there is not known. The DLL's own phase
  error is not in the figure either, because the constraints give the
  phases no source latency.
- The first layout of the channel array with the phase clocks, without the
  buffer chains, reached the sampling flops about 0.28 ns after the ideal
  edge on every phase tree and 1.12 to 1.27 ns after it on `clk`, a spread
  of 0.84 to 0.99 ns at the slow corner after CTS. It was stopped there and
  laid out again with the chains.
- The matcher, the packet builder, the configuration unit and the timing
  unit changed with fine time and keep their release 1.0 layouts. `make
  synth` times them in the whole chip at 64 channels.
- The worst setup path of `make synth` is now the phase-3 crossing in every
  channel, from the phase-3 sampling flop into `clk` a quarter period
  later (+3.225 ns with ideal clocks). The phase trees' skew against `clk`
  comes out of that margin in layout.
- Code-density counters: saturation at 2^32 - 1 is not reached in any test,
  and a `FINE_SELECT` write within two cycles of a hit is not modelled on
  the tile. `tile_fine_code_density` closes its `MODE` writes with a `TIME`
  read to bound the cycle of the write. The other tile tests treat the
  whole span up to a `MODE` write's reply as its window, which on a busy
  tile can leave the model unable to place a periodic firing.
- `tile_fine_wrap` assumes that its old-epoch hits still wait in the channel
  FIFOs at the sync load, from `HORIZON` 2000 against a load at most about
  1,300 cycles after the deepest chip's edges. That was not measured.
- The mutant rows on fine-time lines cover the sampler, the channel's entry
  fine time, the merge compare, the code-density sum and the packet
  builder's tagged layout. The merge row breaks the epoch test beside the
  fine-time compare rather than the fine time alone, and the timing unit's
  and the matcher's fine-time lines have no row.
- In Verilator 5.052 a covergroup that reads its module's variables reads
  those of one instance for every instance of the module. The chip-level
  covergroups `cg_hit_samples` and `cg_readout_source` therefore read
  channel 0's cover module, and `cg_packet_type`, `cg_error_class`,
  `cg_sample_index` and `cg_port_mode` one port's, in every chip bench. The
  bins of these covergroups counted in the release figure of 71 of 71 cover
  points were not measured as intended. A two-instance case counts 20 and 0
  where passing the values as arguments of `sample()` gives 10 and 10. The
  fine-time covergroups pass their values that way. The older ones have not
  been changed, because that needs a full coverage run to check.
- The front-end model reports an error in every cycle for a pulse asked for
  in the past, which can make a log of gigabytes from one faulty stimulus.

- The 4 x 4 tile's 50 alignment draws run as five runs of ten with their
  own seeds, like the 2 x 10 tile's, so they can take five cores. The
  earlier single run of 50 draws used one seed.
- Most tile tests run on the 2 x 2 tile with 8 channels a chip
  (`tile_2x2_8`), because their subject does not depend on the channel count
  and such a chip simulates several times faster. The channel-side tests at
  full width (`tile_bootstrap_regs`, the readout, `cross_only` and `drops`
  tests of `tile_modes`, `tile_buffer_*` and `tile_time_*`) run on a single
  64-channel chip under the controller (`tile_1x1`), where every check is on
  the root and nothing is forwarded. `tile_bootstrap_regs` reads only the
  root's register map, and `tile_modes_counters` reads the counters of
  channels 0 to 7 only. `tile_route_change` stays on the 2 x 2 tile of
  64-channel chips (`tile_2x2`), because at 8 channels its phase without
  hold did not reach `c_route_change_old_line_busy` or
  `c_route_change_in_flight`, and so does `tile_failover`, which failed at
  8 channels under the earlier route change order. The alignment figures of
  the 4 x 4 and 2 x 10 tiles and `tile_align` come from chips built with 8
  channels, because alignment does not depend on the channel count. The
  2 x 10 tile is built only by the target runs, with `TILE_TARGETS=1`.
- CI was timed on this development machine with an empty HOME and a fresh
  clone (see the results). The run on two cores was pinned to two cores
  while layout runs used the other six, so it shared the memory system with
  them. Unit benches are built at -O0 (the channel and timing benches at
  -O1), the levels that gave the least build plus test processor time in a
  coverage run measured on a loaded machine. The near-ties (`link_tb`,
  `builder_design`, `link_design`) may go the other way on an idle one, and
  -O1 or -Os was not measured for some benches whose tests take under 10 s.
  A mutant copy is built like a coverage bench and starts once its test has
  passed in the coverage run beside it, so the compiler cache serves every
  file the mutation leaves unchanged. The processor time that `make ci`
  prints counts only processes its recipe waited for, so a simulator killed
  at a mutant copy's time limit is not counted. Wall-clock limits are
  stretched fourfold in coverage and mutant runs.
- The tile benches build the chip once per channel count as a Verilator
  hierarchical block, with every unit checker bound inside, and every tile
  position instantiates it, in the coverage build too. The testbench cannot
  reach into a chip by a hierarchical reference, and a random initial state
  of a given seed differs from the one the earlier flat build gave. A tile
  bench takes about 500 s of processor time to build (about 700 s built for
  coverage), and the chip library also compiles the tile model's classes,
  which it does not use. The test tasks are kept out of line, so Verilator's
  `IMPURE` warning, which such a task raises when it uses the bench's
  variables, is waived for the tile benches, whose tasks run only from
  initial processes. Five tile tests gave the same logs and the same
  coverage counts with and without the change. The other tile tests pass on
  the changed benches, but their logs were not compared. The tile benches
  have their own C++ main, which writes the coverage before the final
  processes run, because the final step of a Verilator 5.052 hierarchical
  block deletes the block's model, whose counters the coverage write still
  reads. Coverage points inside a chip carry the library's name in their
  hierarchy (`u_chip.nbk_chip_9.u_router`).
- The tile bench holds `rst_n` high at time 0 and lowers it half a cycle
  before the first edge, because the chip resets only when `rst_n` falls,
  and the front-end model reads `adc_start` only from the first edge after
  that fall. This changed every tile test's random stimulus for a given
  seed. Every target run of the results table was repeated on the release
  RTL, with the far-end state's return to XON, in one `make test
  TILE_TARGETS=1` beside the layout runs, with `TIMEOUT_SCALE=3` for the
  loaded machine. `tile_failover_4x4` was run again on its own after its
  test was changed for the flush marker that now starts at the loss of
  lock. The throughput run in the same batch gave the same figures as
  before (99.25% of line capacity, hits 96.98% of the root's packets).
- The throughput test drains only the root chip and the deepest chip,
  whose buffer runs are checked by position and count against the model
  and add up exactly to `BUF_DROPS` and the BUFFER_DROP reports. The other
  14 chips go to triggered readout, which discards their buffers. No run
  falls in the measured window, because runs sit behind the 2,044 records
  already in the buffer, so the window's hit share reflects the report rule
  alone. The report-rule check assumes fewer than 8 of a chip's own packets
  are held between the packet builder and the line, takes every record in
  the hit buffer in streaming readout as a waiting event packet, and runs
  only in `make throughput-target`.
- `make burst-target` registers ten seeds, each with its own edge offsets
  and conversion times, at two places (20 runs of about 440 to 510 s of
  processor time each).
- Where decoding the whole code-group and decoding it sub-block by
  sub-block give different verdicts, the port tests compare only the sum of
  `CODE_ERR` and `DISP_ERR`. The realignment order that the specification
  states (characters in the order their last bits arrive) is reached on
  the tile only by `tile_bitflips`, on its own seed.
- The first character after a chip reset or a soft link reset is always an
  IDLE, so a K-group or a XON or XOFF that is due at that boundary waits one
  character. Each soft link reset costs the far receiver 3 to 5 code or
  disparity errors while the line is low, so two soft resets of one link
  within one lock window (`LOCK_CFG.window` characters) can make the far
  receiver lose lock at the reset values of `LOCK_CFG`.
- A packet that a chip starts toward its parent after the parent's receiver
  has already lost lock never reaches the parent and is not in its `ABORT`.
  The loss on that line is `PKT_OUT` of the chip's old upstream port minus
  `PKT_IN` of the parent's port, from a common start such as the chip reset
  (interface specification, Router, One-way link cut). `tile_cut_one_way`
  checks this for cuts of the child-to-parent line only, on one seed and for
  a leaf chip, whose lost packets all have one source. After a failover with
  both lines cut the rule is stated but not tested.
- The far-end flow-control state returns to XON when a receiver loses lock,
  so a parent keeps sending commands to a child whose line to it has been
  cut (interface specification, Flow control and One-way link cut). The
  child's command queue is then not protected by flow control, and a command
  that finds it full is dropped and counted in `FIFO_OVERFLOW`.
  `tile_cut_queue` covers one case: two commands waiting behind a port in
  PRBS mode at the cut, the third command and the hold write filling the
  queue, the first releasing write dropped and sent again. A dropped hold
  write and more than one dropped command are not tested. The test orders
  queue events by taking each start-of-packet as decoded 52 cycles after its
  arrival, the upper bound, and fails rather than guess when two events
  come within 100 cycles.
- After a relock the far-end state stays XON until the far end's next
  flow-control state, so a chip can start up to two packets into a far end
  whose queue filled while the line was down, where they are dropped and
  counted. A chip that fails over onto its only upstream port after a
  relock can lose its FAILOVER report this way, and the controller then
  clears hold on the flush marker alone (interface specification,
  Failover). No test fails a chip over onto its only port with the parent's
  FIFO at 7 (design review row 38). Holding the transmitter at XOFF after a
  relock until the far end's state arrives was built and dropped, because
  it paused a port for up to 128 characters after every soft link reset of
  the far end and broke the link reset tests' delivery bounds.
- `link_unlock_xon` resets receiver B alone, while a soft link reset of a
  chip resets both its transmitter and its receiver.
- In `tile_cut_one_way` the old parent's `FIFO_LEVEL` reads 0 at the first
  read of the recovery in both cuts, because the `LOCK_LOST` report reaches
  the controller behind the child's packets, so the ordering reason for that
  step is not exercised. A copy of the test without the step failed only
  because the hold reply then left on the new port.
- The transmitter chooses a packet's start-of-packet from the router's offer
  in the same cycle, a path from the router's queues through the 8b10b
  encoder. The link transmitter's layout meets the depth-based port budget
  with +0.43 ns at the slow corner (`make pnr-unit PNR_UNIT=nbk_link_tx`).
- The link testbench cannot see `PORT_TEST_TIME` run out at the link
  unit's ports, so a test mode ending by itself is tested on the tile only
  (`tile_modes_port_test`). Port modes are changed only while the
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
- The tile reference model lets a channel FIFO head leave up to 100 cycles
  after it is releasable and reports a drop decision inside that band as
  undecidable, so the drop-run tests keep their hits clear of it. The
  specification gives the merge only an order and a rate ("The merge takes
  the oldest head of the 64 channel FIFOs", one record per cycle), not the
  cycle a head leaves, so the band stays. The same holds for the band in
  which a buffered record leaves (the router's order between sources is
  free), the sync load edge (the cycles from arrival to the end of the field
  check are not given), the trigger age below the root (a started group or
  character always finishes) and the trigger slot, which follows from the
  first two. A marker's free-entry count is exact while no record can leave
  the banks, and the count from reset starts at the specification's first
  cycle out of reset. `tile_overflow_combined` lets a head wait at most 30
  cycles (`fifo_slack`), so that 8 channels can fill the buffer within the
  12,544 ticks in which nothing is decidable. For a
  `PERIOD` that is not a power of two the model takes each sync load cycle
  from the first firing after it, which needs `PERIOD` wider than the load
  range (about 1,740 cycles on the 2 x 2 tile). `tile_modes_periodic` runs
  one seed, streaming readout and one channel a chip. The reset branch with
  such a `PERIOD`, a `PERIOD` write between firings and a power-of-two
  firing in the load cycle are modelled but not reached by a tile test.
- Hit-buffer overflow and stale epochs are predicted by the model only when
  a test asks for it (`tile_buffer_full`, `tile_buffer_stale`, the
  `tile_overflow_*` and `tile_markers_*` tests), and markers go through the
  model's hit buffer only where a test sets `buffer_checked`. The model no
  longer stops at any overflow case. Saturation by span is modelled but not
  tested: a channel run is written within about `HORIZON` ticks of its first
  hit, so its span cannot reach 2^17 - 1. A buffer run saturating by span, a
  channel run taking a buffer run past 1023 and a run of exactly 1023 hits
  are modelled but reached by no test. When a buffered record leaves is
  estimated (one record a cycle once decidable, 400 cycles a hop for every
  packet sent), and a state inside that band is reported as undecidable.
  `tile_buffer_full` fills the root chip's buffer in triggered readout with
  `RUN_ROOM` at its reset value. The same test in combined readout
  (`+combined=1`) takes about 760,000 more cycles and is run only by hand.
- `tile_overflow_stream` holds the root chip's output with XOFF from the
  controller. The specification does not give how many decided records then
  wait between the banks and the line, so the model cannot place the first
  drop. The test checks the runs against the model's records by a walk:
  each run starts at the first missing record and covers exactly its count,
  and a saturated run covers everything up to the next record sent. It
  requires at least 2,044 hits before the first run and takes the expected
  `BUF_DROPS`, BUFFER_DROP and RUN_SATURATED counts from the runs it sees.
  `tile_overflow_combined` predicts its run exactly. Mutant M014 (the sign
  of the buffer run offset) survives `tile_overflow_combined` and is killed
  only by its own unit test.
- The overflow readings of the interface specification (when a run
  saturates, one `RUN_SATURATED` event per run, a dropped channel run
  counting one in `BUF_DROPS`, a dropped marker leaving a pending run
  pending) were decided while the model was extended to them, and the
  first two were settled after the design's behaviour was seen. The channel
  raised one `RUN_SATURATED` event for every hit past 1023, against one per
  run in the hit buffer and the specification, and was changed to one per
  run.
- `tile_markers_full` reaches each outcome of a marker next to a pending
  buffer run once, on one seed, in triggered readout only, where a run shows
  only as a summary's drop count. The model predicts a dropped sync marker
  as dropped and counted, but the specification does not say what the
  matcher does with the Δ of a sync whose marker it never reads, and no
  test drops a sync marker. `tile_markers_stale` covers a channel drop run
  in a stale epoch, not a buffer run.
- The counter checks of `tile_modes_counters` are exact for `PKT_IN` and
  `PKT_OUT` only on a quiet tile with one command at a time and check
  `KCHAR_OUT` only against a bound of one flow-control character per 128
  characters. `XOFF_TIME` is seen only at zero. `FIFO_OVERFLOW` moves on
  the tile only in `tile_queue_overflow`, whose far end ignores XOFF.
  Back-to-back failovers are likewise tested at unit level only
  (`router_design_failover_link`), one failover at a time on the tile. The
  error counters (`CODE_ERR`, `DISP_ERR`, `CRC_ERR`, `FIELD_ERR`,
  `PRBS_ERR`, `ABORT`, `LOCK_LOSS`) are checked exactly against independent
  line watchers under injected flips and a cut line by `tile_ports_prbs`,
  `tile_ports_loopback` and `tile_ports_counters`. Flips on the controller's
  own link are made in the controller's transmitted code, in bits a to d
  only.
- A port's PRBS window is taken from its own transmitter, from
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
  probe. The test does not check that the port decodes that character,
  because the specification gives no exact offset from the release to the
  first commit, and the link monitor's character that a realigning comma
  leaves on the old alignment is kept out of the placement. K-groups
  dropped during a soft link reset and probe requests to a
  port in reset are not tested, and loss below a reset port is checked
  against a bound, not an exact count. Only chip 0's ports (soft reset) and
  chips 3 and 1 (chip reset) are exercised.
- `tile_time_marker` finds the root chip's sync load edge from the markers
  the chip produces, by a search over `SYNC_BASE`, because the
  specification places the load only relative to the field check. The model
  predicts markers next to a sync load only when every load edge in its
  range gives the same markers, or after that search. A count from reset
  that reaches 2^24 without a sync is checked by `tile_markers_reset`, which
  runs about 16.8 million cycles (2,196 s of processor time), so it is
  registered only with `TILE_TARGETS=1` and CI does not run it. The 32-bit stamp
  rebuild uses the last marker seen in a compared window, so a marker that
  arrives between two windows is missed. `tile_time_wrap` uses the reset
  `PRE` and `POST`, one window across the wrap in each of triggered and
  combined readout, and its exact-L trigger is accepted at the root only.
  Time markers at a full hit buffer are not tested.
- The route tests run in `make test` on the 2 x 2 tile (`tile_route_change`,
  `tile_failover`, `tile_trig_route`, `tile_repick_relock`). Their 4 x 4
  versions in `make route-target` pass, run from that bench.
  `tile_long_route` runs the 19-hop route on the 2 x 10 tile at the reset
  hop limit (31). Its earlier runs hung in zero simulated time, out of the
  cycle watchdog's reach, because Verilator 5.052 miscompiled the
  testbench's snake builder and left the root with a loop in its parents.
  The builder now keeps no state between passes and the parent walks of
  the route tests are bounded and report an ERROR, except `in_subtree` in
  the tile tests, which still walks without a bound. The failover loss check lets
  a packet be lost only when an independent receiver on the chip's own
  transmitter saw it still on the dead line at the cut or starting after it,
  and it expects the old parent's `ABORT` to count exactly the packets in
  progress at its receiver at the cut, except a packet whose bits lost to
  the cut were zeros anyway and which arrived whole. A packet whose
  start-of-packet itself is cut is never decoded by the old parent, so it
  would get no `ABORT`, which the specification's rule does not foresee. No
  test has produced this case. `tile_cut_one_way` counts a packet as in
  progress when its first bit arrived before the cut, so a packet that
  arrives whole despite the cut would fail there. This has not been seen.
- At a failover by loss of lock the flush marker starts as soon as the old
  line is free, because the far-end state is XON without lock.
  `tile_failover` and `tile_failover_4x4` work out which flow state the chip
  held at the cut and, when it was XOFF, require the marker to be the only
  packet on the old line after the cut. The monitor fails the test when the
  state changed within two characters of the cut instead of guessing.
- A trigger summary, a reply or an error report can leave between two
  packets of one multi-sample hit. `tile_fine_triggered` showed summaries of
  empty triggers there. The specification of release 1.0 said that the
  packets of a hit leave consecutively, which the matcher and the packet
  builder never ensured, so the specification (Hit packet) now allows these
  three and the tile model checks only that no other hit, drop run or
  marker comes between. The RTL is unchanged, so release 1.0 behaves as
  the amended specification says.
- `tile_hop_loop` predicts `HOP_KILL` only for a command that has exactly
  one port to be forwarded on, which is all the 2 x 2 loop has. The
  specification does not say how a command over the hop limit with no port
  or several ports to be forwarded on is counted. Broadcasts executed at the
  limit are not tested on the tile.
- The ordered route change sends the releasing write over the old path. It
  then removes the chip from the old parent's `COMMAND_MASK` and only after
  that reply adds it to the new parent's, so at most one neighbour forwards
  any command to a chip (interface specification, Hold and ordered route
  change). The tile route tests count every reply of a route change and the
  PROBEs of one held `ACTION` write, and the command model (`make model`)
  checks the order with failovers at any moment. Not run on the tile: a
  failover of the moved chip between the two `COMMAND_MASK` writes, and a
  TRIG or SYNC during the change. An old parent that cannot be reached when
  its mask is to be closed is covered neither by the specification nor by
  the model. The PROBE count of the held write has not been seen to fail:
  in the two runs with the old order only the releasing write ran twice,
  because the held write's copy through the new parent arrived before
  `CMD_ENABLE` moved and was dropped.
- Every command task of the tile bench accounts for every reply: a reply
  that matches no open command fails, a missing one fails at the task's
  bound, and one that arrives after its batch fails at the next batch or at
  the end of the test (test plan, Replies at the controller). Replies are
  matched by chip and register address, so a stray reply that arrives while
  a command for the same chip and register is open is taken as its reply and
  the failure names the other one. A reply that arrives after the end of
  the test's final wait (3,000 cycles plus 600 a hop) is not seen. A reply
  that reaches a parent port still in PRBS mode is lost, as the
  specification states (Port modes), so `tile_modes_port_test` and
  `tile_ports_loopback` send those writes as unanswered and check on the
  line that the reply left the chip.
- `tile_queue_overflow` checks the dropping rule only while the upstream
  path is held, where the drops form one run, and only with the chip's own
  hits out of the way before the block. No tile test stores a packet that
  found a full data FIFO at its start-of-packet because room appeared before
  its end, and no tile test overflows a command queue. The 4,096-cycle
  spacing of FIFO_OVERFLOW reports is not checked, and `PKT_IN` of the
  overflowing port is not checked, because the specification does not say
  whether a packet dropped at a full queue counts as received.
- The channel controller has an independent unit bench (`dv/channel`), whose
  reference model was written from the specification alone. It keeps
  injections at least five cycles apart, changes `HOLDOFF`, `SAMPLES` and the
  source bits only while the channel is quiet and keeps discriminator edges
  away from clock edges, and it checks counter events within two cycles of
  the model. The specification gives no lower limit for `HORIZON`, below
  which an injection cannot meet its deadline, so the bench uses `HORIZON`
  under 8 only without injections. The span of a drop run that crosses a
  sync is not checked. A reset during a hit sequence is not tested there.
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
- `make synth` times the 64-channel netlist on an ideal clock with the
  library's wire-load estimates, after `repair_design` has buffered it:
  +7.58 ns of setup slack at the slow corner and +10.62 ns at the fast
  corner. Hold fails before layout only into the SRAM macros' data inputs,
  which the flow's hold repair closes (+0.002 ns fast with 193 cells,
  +0.013 ns slow with 214 cells). Each corner is timed on its own copy of
  the netlist, buffered separately. The synthesis took 3,864 s beside other
  runs.
- The chip at 64 channels is far past 40,000 cells, so `make pnr` lays it
  out unit by unit. The channel array, the merge and the configuration unit
  take `NUM_CHANNELS` and are laid out at 8, 16 and 8 channels (183,822,
  53,543 and 73,692 cells at 64), the size at which each stays near or under
  40,000 cells while keeping its per-channel structure and a merge tree of
  four levels. The matcher (34,515 cells) and every other unit are laid out
  at full size. The hit buffer, the link transmitter, the link receiver, the
  error collector, the timing unit and the packet builder have passed. The
  link units and the timing unit were laid out on the release RTL. The hit
  buffer and the error collector were timed against the final constraints
  after a layout made with earlier settle times. The six large
  units without macros place their pins on all four edges, at a placement
  density of 0.48, with half of each routing layer held back in global
  routing, because the timing unit's first layout ended in 9,107 local
  Metal2 violations with the upper layers almost empty.
- The router, the matcher and the configuration unit place their cells at
  25% core utilization and a density of 0.38, with pins on Metal2 and
  Metal4 as well as Metal3 and Metal5. With these settings global routing
  had no overflow, but the first pass of detailed routing still left
  13,608 violations in the router and about 20,000 in the matcher and the
  configuration unit, almost all Metal2 spacing and shorts at cell pins,
  as the earlier layouts had. Run at two threads each beside the test runs,
  detailed routing converged to none in all three (6,089 s for the router,
  about 9,400 s for the other two), so the earlier layouts were stopped for
  time rather than blocked by congestion. All three then passed after
  three rounds of antenna repair (4.6 hours for the configuration unit). A second router layout with a free site
  beside every cell and less global routing on Metal2 was started and
  stopped once the first one had converged.
- The merge's hold repair aims at 0.35 ns instead of the common 0.2 ns,
  because its flops drive `m_rec_data` and `low_water_epoch` straight to
  the ports and the routed layout fell 0.015 ns short of the hold budget
  with the common margin. It inserted 2,672 hold buffers at clock-tree
  synthesis, and the routed merge meets hold with +0.190 ns at the fast
  corner.
- The channel array was laid out again after its `RUN_SATURATED` change
  (one flop a channel) and passes at 8 channels. Its worst hold slack at the
  fast corner is +0.012 ns, on paths from flops straight to its outputs.
- A unit laid out alone sees its neighbours only through its port budget.
  Each signal between units settles at a time set by how many units it has
  passed through logic since it left a flop (3.0, 8.5, 11.0 and 12.0 ns for
  0 to 3), so every crossing path adds up to one period. 39 unit outputs are
  not driven from a flop (`make unit-ports`, which checks the constraints'
  table against the RTL). The channel FIFO heads and the channel counter
  events now leave through flops. The merge's `s_head_ready` is budgeted at
  depth 2 although its logic gives depth 1, which the check allows because
  the channel's pop logic behind it ends in flops. The longest chain crosses
  three units (the timing unit's `m_probe_valid` through the link
  transmitter and the router back into the transmitter). A gate of
  top-level glue counts as one more unit, so the port resets into the link
  units and `port_up` into the timing unit are budgeted at depth 1, and the
  transmitters' `s_reply_ready`, `s_sync_ready` and `s_trig_ready`, which
  read the port reset, at depth 2. The link units and the timing unit were
  laid out again against these budgets and pass. The hit buffer, the error
  collector and the packet builder keep their earlier layouts, whose
  budgets did not change.
- `make gl-sim` sends one single-sample hit on one channel through the
  synthesis netlist with zero delays (`-gno-specify`), then one sync that
  turns fine time on and one fine-time hit with *q* = 2 on channel 5.
  Triggers, probes, failover, forwarding, multi-sample hits, the other
  values of *q* and the code-density counters are not run at gate level,
  and no timing is checked there. The rule that a `MODE.fine` write takes
  effect at the first sync load four or more cycles later is checked there
  only as off in the write's reply and on after the sync marker.
- The merge's low-water mark trails `now - HORIZON` by up to five cycles on
  a quiet chip, because the bound at the top of the merge tree is the release
  key of the cycle its pair registers were loaded. It is never newer than
  the true mark.
- The merge proof stays bounded at depth 11. Two PDR attempts at 8-bit time
  (4 and 2 live channels) were undecided after about 6 and 10 minutes. The
  merge harness assumes that a new head is less than a quarter of the time
  range old, because a stamp half the range away compares older both ways.
- The matcher proof is unbounded only at reduced sizes and without sync,
  with eight slots because the slot index is fixed at 3 bits. It marks two
  hits of the solver's choice and proves that each leaves at most once and
  never ahead of an earlier one, so a hit lost with no later hit leaving is
  not caught. A PDR attempt without the added invariants was undecided
  after 329 s of engine time. The lowest-matching-ID rule is checked only
  by concurrent assertions in simulation, up to the first sync, over the
  last two triggers per slot. At the reduced size a bounded check of it did
  not finish frame 7, the first frame in which a judged hit can leave, in 2
  to 10 minutes with abc bmc3, btormc or smtbmc.
- The router proof excludes commands and soft link resets, uses weights of
  at most 2 and lets the far end start at most 2 packets after XOFF. Its
  progress bound restarts after each release of hold: the local reply that
  leads after a release moves the round-robin to the local input, so hold
  releases faster than one round can postpone a FIFO head without limit.
- A channel whose self source is off takes the cross fan-out of its own
  edge when that edge came while it was busy and it is idle again in cycle
  *n + 3*. The tile tests reach that case rarely (once in
  `tile_modes_cross_only` on its seed).
- Every point of the test plan is reached, and none is excluded. The route
  change and failover in
  flight are reached once or twice each (`tile_route_change`,
  `tile_failover`) and the sync with hits in the channel FIFOs four times
  (`tile_time_wrap`). Packet types and error classes are counted only for
  packets a chip makes. The covergroups sample at the falling edge from
  values held at the rising edge, because Verilator 5.052 evaluates a
  coverpoint with the values after the edge at which it is sampled.
- The controller-side line monitor of the tile bench models lock as the
  specification states, with `LOCK_CFG` as the test last wrote it.
  `tile_bitflips` loses lock on its own seed (6) only, where two
  realignments put eight errors in one window, so loss of lock under flips is
  exercised by one seed. No test writes a `LOCK_CFG` value other than the
  reset value, so a written value and a field of 0 acting as 1 are not
  exercised. Where the specification is silent, the monitor does not pass on
  the comma that completes lock or the character that loses it, drops a
  character still pending at the old alignment at a loss of lock, and counts
  every decoded character in the lock window. The line watchers of the port
  tests follow `LOCK_CFG` the same way. The controller's own receiver model
  and the other line monitors lock after two commas and lose lock only on a
  dead line.
- The bound of k reports in every 32 + k packets holds only while a chip's
  event stream stays backed up. A pause in the matcher's offer lets a
  report out early, and FAILOVER is not limited. The report is built in the
  cycle it leaves, a path from the limiter's counters through the class
  pick and the CRC to the router. The packet builder's layout meets timing
  with it (worst setup slack +0.261 ns at the slow corner, on a path from
  the reply input to the packet output).
- The split of the configuration unit into its command pipeline and its
  register file was shown equivalent with Yosys `equiv_induct` on the
  flattened 64-channel unit. eqy's partition step did not finish within 25
  minutes.
