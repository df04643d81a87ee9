# Nobeoka-ROC

Nobeoka-ROC is the digital half of a 64-channel self-triggering charge
readout chip for a liquid-argon TPC with pixelated anodes. It stamps
discriminator edges with a 32-bit tile time, to a quarter tick when fine time
is on, sequences the SAR ADCs, merges the 64 channels into one time-ordered
stream, buffers 2,048 records, matches them against up to eight triggers in
flight, and routes 64-bit packets over four 8b10b links, so that up to 100
chips on a tile reach one controller. It is written in Verilog-2005 for IHP
SG13G2 at 64 MHz.

```
 disc, adc ──> 64 x channel ──> merge ──> hit buffer ──> matcher ──> packet builder ──┐
                                  ^                         ^                          v
                            timing unit <── K-groups ── 4 x link rx <── link_rx     router ──> 4 x link tx ──> link_tx
                                  └──────── SYNC, TRIG, PROBE forwarding ──────────────────────────^
                            configuration <── commands ── router
```

## Features

- Leading-edge stamps on the 32-bit tile time, exact across wrap and sync,
  one to four ADC samples per hit, hold-off, conversion deadline, drop runs,
  and cross, periodic forced and injected triggers.
- A wrap-aware, epoch-aware merge tree of two-input minimums delivering one
  record per cycle, with time and sync markers in order.
- A 2,048-record hit buffer in two single-port SRAM banks with overflow runs.
- An eight-slot trigger matcher with window matching across wrap, the
  lowest matching ID counted from the oldest live trigger, multi-match flag, late, busy and missed summaries, epochs,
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
- Fine time to a quarter tick (3.906 ns) from four-phase sampling of each
  discriminator, put in force by `MODE.fine` at the next sync load, with
  code-density counters for calibration. With fine time off, every packet,
  register and cycle is that of release 1.0.
- Delta-coded stamps: with `MODE.delta` on, two untagged hit records share
  one hit packet with 7-bit time differences, so a chip whose output is
  backed up sends up to 31 records in 16 hit packets, and each router port
  writes an in-stream loss marker wherever it drops a packet bound upstream.
  With delta coding off, every packet, register and cycle is as before.

Release 1.0 is tagged `v1.0`. It holds the RTL with every feature above
except fine time and delta-coded stamps, the documents, the testbench with its reference model and
bus-functional models, the proofs, the route protocol models and the flow
scripts. It was signed off with `make ci` passing, every unit's layout
passing `make pnr-unit` at both corners and the target runs passing on the
4 x 4 and 2 x 10 tiles.

## Build and test

The test command, which CI runs through `.ci/run`:

```
make ci
```

`.ci/run` checks the tools listed below, installs the missing Debian
packages and runs `make ci`.

| target | what it does |
|---|---|
| `make ci` | `lint`, `elab`, `formal` and `mutants` beside `coverage`, which is the one run of every test |
| `make lint` | Verilator `-Wall` and slang on every shipped build and wrapper, and Verible formatting of the RTL and checkers |
| `make test` | every self-checking unit and tile test, assertions on, fixed seeds, random initial state; `T="a b"` runs chosen tests |
| `make elab` | Yosys reads the whole chip and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | every test once on benches built with line, branch and user coverage, with its verdict; fails on a failed test, below 90% of the lines or branches of `rtl/`, or on a cover point of the test plan that is neither reached nor excluded with a reason |
| `make formal` | SymbiYosys proofs and cover tasks of `formal/`, each reported as a full proof or bounded with its depth |
| `make mutants` | each row of `dv/mutants/mutants.tsv`, a deliberate test bug, applied to a copy of the RTL, where its test must fail |
| `make formal-faults` | each planted fault of `formal/faults.txt` must be caught by its proof (outside CI) |
| `make model` | Rumur on `model/*.m` (outside CI) |
| `make align-target`, `make throughput-target`, `make burst-target`, `make route-target` | the target runs on the 4 x 4 and 2 x 10 tiles (outside CI) |
| `make synth`, `make unit-ports` | synthesis and timing of the chip at 64 channels, and the check of the constraints' port table against the RTL (outside CI) |
| `make pnr`, `make pnr-unit PNR_UNIT=<unit>`, `make pnr-phase-spread PNR_UNIT=nbk_channel_array` | unit-by-unit layout with a verdict per unit (`make -jN pnr` lays out N units side by side), one unit, and the phase spread of a finished layout (outside CI) |
| `make gl-sim`, `make gl-sim-rtl` | the gate-level test on the synthesized 8-channel netlist, and the same test on the RTL (outside CI) |

The shipped build is `rtl/nbk_chip.f`. Software sees the block through
`include/nbk_regs.h`.

The chip at 64 channels is 433,255 cells, so `make pnr` lays out each of
the twelve units of `nbk_chip` alone, from one `syn/config.mk` and one
`syn/constraint.sdc`, in which a unit sees its neighbours through port
budgets. The channel array, the merge and the configuration unit are laid
out at 8, 16 and 8 channels, every other unit at full size. The 22 cells of
top-level glue between the units are in no layout. A unit passes when every
net is routed and annotated, the detailed router leaves no DRC violation,
every port has its own minimum and maximum delay, no register is unclocked
and no endpoint unconstrained, and setup and hold slack are not negative at
the slow and fast corners. The channel array must also keep each channel's
sampling spread within 390 ps.

## Tools

Verilator 5.052 with `verilator_coverage`, slang, Yosys with `read_slang`,
SymbiYosys and Verible must be on `PATH` for `make ci`. Icarus Verilog 13 is
needed for `make gl-sim`, and OpenROAD-flow-scripts (`FLOW_HOME`) with the
IHP SG13G2 PDK (`PDK_ROOT`) for synthesis and layout. `make model` installs
the Debian package `rumur` when it is missing, and `.ci/run` installs the
Debian packages of the build (`ccache` among them).

## Results

Layout slack is given as setup at the slow / fast corner and hold at the
fast / slow corner. A commit in a row is the tree that the figure was
measured on, or for a layout made before this release the commit that
recorded it. No unit's RTL has changed since its row's commit, apart from
constants added to the include file. The layouts are new runs of the flow,
so no ECO or metal-change script is kept. The open items are in Known issues.

| check | required | measured | make target |
|---|---|---|---|
| packets per port, nothing else queued, at 8a6e2a5 | one per 360 cycles | 360.0 cycles per packet | `make test T=link_throughput` |
| flow-control characters on a saturated link, at 8a6e2a5 | under 1% | 0.77% | `make test T=link_throughput` |
| link delay seen by the receiver, at 8a6e2a5 | k + 1 for k = 0 to 12, every phase | exact for 156 K-groups | `make test T=link_arrival` |
| merge throughput under backlog, at 8a6e2a5 | one record per cycle | 1.000 | `make test T=merge_backlog` |
| cells of the chip at 64 channels, at 967652f | reported | 433,255 (6.47 mm² with both SRAM macros); channel array 189,303, configuration 78,651 (register file 76,113, command pipeline 2,538), merge 55,124, matcher 34,277, router 25,721, link receivers 13,458 and transmitters 8,439 (four each), timing 10,197, packet builder 8,570, hit buffer 6,168, error collector 3,325, top-level glue 22 | `make synth` |
| setup slack at 64 MHz before layout, slow / fast corner, at 967652f | not negative | +0.386 ns slow, +0.517 ns fast, on the bound of `disc` to the phase sampling flops in every channel; the hit buffer's worst path +7.576 ns, the matcher's +10.048 ns | `make synth` |
| hold slack before layout, fast / slow corner, at 967652f | not negative | -0.248 ns fast, -0.601 ns slow before repair, the worst paths into the SRAM data inputs; +0.002 ns and +0.025 ns after the flow's hold repair (183 and 206 cells) | `make synth` |
| gate-level netlist at 8 channels, from X, at e6ee097 | outputs known from the first reset edge; default-ID bootstrap, register write and read-back, one streaming hit with the stamp, code and CRC-8 of the specification, then fine time on at a sync and one fine-time hit with its stamp and *q*, then delta coding on and a burst of eight close hits decoded to their true times | passes: hit packet 3C 02A14005866740FD 304 cycles after the edge, sync marker 02A2013FC5DC0535, fine-time hit 3C 02A1680193D68896 (stamp A0064F, *q* = 2) 304 cycles after its edge, the burst as 8 records in 5 hit packets (3 pairs in quarter ticks), simulation 302 s; the netlist's log equals that of `make gl-sim-rtl` | `make gl-sim` |
| layout of all twelve units, each alone, at 5af48fe (channel array at f8cf016, reset synchronizer at 505930d), checked again with the check of 967652f | every net routed with parasitics, 0 DRC, min and max delays on every port, no unclocked register or unconstrained endpoint, slack not negative at both corners | twelve of twelve pass, rows below. The units ran as `make pnr-unit`, three at a time; `make pnr` as one command was not run to its end on this tree | `make pnr` |
| layout of the hit buffer (both SRAM macros, 9,079 cells) | the same | passes: setup +0.974 / +1.959 ns, hold +0.026 / +0.254 ns | `make pnr-unit PNR_UNIT=nbk_hit_buffer` |
| layout of the link transmitter (3,083 cells), `rst` at depth 1 | the same | passes: setup +0.260 / +1.438 ns, hold +0.167 / +0.339 ns | `make pnr-unit PNR_UNIT=nbk_link_tx` |
| layout of the link receiver (4,850 cells), `rst` at depth 1 | the same | passes: setup +0.491 / +1.784 ns, hold +0.130 / +0.338 ns | `make pnr-unit PNR_UNIT=nbk_link_rx` |
| layout of the error collector at 64 channels (3,464 cells) | the same | passes: setup +0.594 / +1.795 ns, hold +0.293 / +0.362 ns | `make pnr-unit PNR_UNIT=nbk_error_collect` |
| layout of the timing unit (14,415 cells) | the same | passes: setup +0.403 / +1.711 ns, hold +0.186 / +0.599 ns | `make pnr-unit PNR_UNIT=nbk_timing` |
| layout of the packet builder (11,013 cells) | the same | passes: setup +0.323 / +1.463 ns, hold +0.052 / +0.284 ns | `make pnr-unit PNR_UNIT=nbk_packet_builder` |
| layout of the router (38,777 cells) | the same | passes: setup +0.159 / +0.507 ns, hold +0.044 / +0.440 ns | `make pnr-unit PNR_UNIT=nbk_router` |
| layout of the merge at 16 channels (25,405 cells) | the same | passes: setup +0.825 / +1.913 ns, hold +0.181 / +0.682 ns | `make pnr-unit PNR_UNIT=nbk_merge` |
| layout of the matcher (41,332 cells) | the same | passes: setup +1.448 / +2.115 ns, hold +0.021 / +0.470 ns | `make pnr-unit PNR_UNIT=nbk_matcher` |
| layout of the configuration unit at 8 channels (48,731 cells) | the same | passes: setup +1.034 / +1.964 ns, hold +0.070 / +0.519 ns | `make pnr-unit PNR_UNIT=nbk_config` |
| layout of the reset synchronizer (12 cells, fixed 140 um die), at 505930d | the same | passes: setup +0.846 / +1.940 ns, hold +0.255 / +0.849 ns | `make pnr-unit PNR_UNIT=nbk_reset_sync` |
| layout of the channel array at 8 channels with the phase clocks (37,421 cells) | the same, and sampling-instant spread within its budget | passes: setup +0.191 / +0.435 ns (the bound on `disc`), hold +0.040 / +0.613 ns | `make pnr-unit PNR_UNIT=nbk_channel_array` |
| spread of the four sampling instants (clock arrival less p x T/4 less the delay of `disc`) at each channel's sampling flops, channel array at 8 channels, at f8cf016 | within 390 ps at both corners | passes: 38.5 ps slow (channel 7), 85.4 ps fast (channel 3); before the phase balance took the extraction rules' wire resistance, 437.1 ps slow | `make pnr-phase-spread PNR_UNIT=nbk_channel_array` |
| route protocol models, recorded at 8acea90 (the models are unchanged since) | no loss, duplication, reordering or deadlock | pass: `route.m` 1,755,513 states (112 s), `route_cmd.m` 5,387, `route_cut.m` 9,581, `route_pipe.m` 741; 3 min 21 s in all on a loaded machine | `make model` |
| mutants killed, at 8a6e2a5 | 30 of 30, at most 2 waived | 71 of 72 rows killed by their tests' own checks, one waived as equivalent (M059, see Known issues); 28 of them on fine-time and delta-coding lines, 10 on the places of dropped sync markers, the running sum of sync jumps and the read floor | `make mutants` |
| line and branch coverage of `rtl/`, whole suite, at 8a6e2a5 | 90% each | 99.5% of lines (1,633 of 1,642), 99.1% of branches (884 of 892) | `make coverage` |
| test-plan cover points, whole suite, each covergroup instance counting its own values, at 8a6e2a5 | every point reached or excluded with a reason | 118 of 119 reached, one excluded with its reason (the STALE_EPOCH error class, see Known issues) | `make coverage` |
| router exactly once and in order per source, FIFO-head progress, under XOFF and XON, route change and failover, at 8a6e2a5 | proved at small sizes | full proof by k-induction (4-packet FIFOs, XOFF at 2, XON at 1); covers reach a full FIFO, XOFF, XON, a route change and a failover | `make formal` |
| router at a soft link reset: nothing leaves a port's data FIFO or goes out on that port while it is in reset, at 8a6e2a5 | proved | full proof with every input free; covers reach a grant to that FIFO in the first cycle of its port's reset | `make formal` |
| router port with loss markers: no marker into a full data FIFO, no write without room, counts added only to a stored unread marker, at 8a6e2a5 | proved | full proof by k-induction with every input free (4-packet FIFO) | `make formal` |
| router exactly once and in order with `MODE.delta` free, at 8a6e2a5 | proved at small sizes | bounded to depth 12, with one late start after XOFF and no relock (see Known issues) | `make formal` |
| merge output order and release rule, at 8a6e2a5 | proved at small sizes | bounded to depth 11 (16 channels, 4 live, 8-bit time); covers reach a tile-time wrap | `make formal` |
| matcher emits each hit once, lowest matching ID, at 8a6e2a5 | proved at small sizes | at most once and in order: full proof by k-induction (8-bit tile time, 3-bit `LATENCY` and `PRE`, 4-bit `POST`, G of 2, 6-bit trigger IDs, eight slots, no sync, the count and jump sum of dropped sync markers on each record free); covers reach a full trigger table and a tile-time wrap; lowest ID checked by concurrent assertions in simulation only | `make formal`, `make test T=formal_props_matcher_random` |
| planted formal faults caught, at 9bebd5e | every one | 8 of 8 | `make formal-faults` |
| CI on an 8-core machine, at 324aaf3 | under 30 minutes, under 10,000 s of processor time | 2,211 s (36.9 minutes) and 16,116 s of processor time on a fresh clone with an empty HOME, alone on the machine; 275 passed, 0 failed, 1 known failure (XFAIL). Misses both budgets (see Known issues). Later commits change only the time limit of each proof task and the documents | `.ci/run` (`make ci`) |
| CI on two cores (`taskset -c 0,1`, `JOBS=2` from `nproc`), recorded at 5335744 on the tests and RTL of that time | well under 120 minutes, under 10,000 s of processor time | tests and coverage 4,036 s (67 minutes) and 6,479 s of processor time, 215 passed, 0 failed; the mutant step stopped when the machine's disk filled (see Known issues) | `.ci/run` (`make ci`) |
| time-stamp alignment, 2 x 2 tile (8 channels a chip), at 8a6e2a5 | 0 ticks | 0 ticks over 5 draws | `make test T=tile_align` |
| time-stamp alignment, 4 x 4 tile, at c619e06 | 0 ticks over 50 draws | 0 ticks on all 16 chips in every one of 50 draws (five runs of ten, seeds 11 and 41 to 44), deepest chip at 6 hops, 8 channels a chip, 355 to 388 s of processor time a run | `make align-target` |
| time-stamp alignment, 2 x 10 tile, ten-hop route, at c619e06 | 0 ticks over 50 draws | 0 ticks on all 20 chips in every one of 50 draws (five runs of ten, seeds 12 to 16), deepest chip at 10 hops, 8 channels a chip, 620 to 669 s of processor time a run | `make align-target` |
| root port, every chip of a 4 x 4 tile (8 channels a chip) overflowing, at c619e06 | at least 97% of line capacity, at least 90% of its packets hits | 99.25% of line capacity (397 packets in 36,000 line bits), hits 96.98% of its packets (385 hits, 12 error reports), 1,281 s of processor time; the drained root and deepest chips delivered 3 buffer runs each (over 1,576 and 1,562 hits), matching the model, `BUF_DROPS` and their reports | `make throughput-target` |
| records per hit packet on the root port, the same run with `MODE.delta` on, at c619e06 | reported, packet rate as above | 1.958 (754 hit records in 385 hit packets), root port at 99.25% of line capacity, hits 96.98% of its packets | `make throughput-target` (`tile_throughput_delta_target`) |
| 1,800-hit burst into the root chip and into the deepest chip in triggered mode, seeds 22 to 31, at c619e06 | nothing lost, summary counts exact | 20 of 20 runs lose nothing, 1,800 of 1,800 hits tagged and a summary count of 1,800 in each, 466 to 505 s of processor time a run | `make burst-target` |
| route change with packets in flight on the old and the new upstream port, all chips streaming, 4 x 4 tile, at c619e06 | nothing lost, duplicated or reordered from any source, no command executed twice | passes, 447 replies for 447 commands, counters unmoved | `make route-target` (`tile_route_change_4x4`) |
| failover by a cut upstream link in mid-traffic and with the subtree saturating, 4 x 4 tile, at c619e06 | only packets on the cut line lost, and counted | passes, 305 replies for 305 commands; the chip held the parent's XOFF at the cut, 3 packets started on the dead line, the only losses the test allowed | `make route-target` (`tile_failover_4x4`) |
| receive-phase re-pick between probe and sync, relock then probe then sync, 4 x 4 tile, at c619e06 | 0 ticks on every chip | passes, every chip's records matched at the model's stamps | `make route-target` (`tile_repick_relock_4x4`) |
| 19-hop route on the 2 x 10 tile at the reset hop limit (31), at c619e06 | every packet delivered, a looping route killed and counted | passes: every chip's records matched, 5 hop kills predicted and counted, 437 s of processor time | `make route-target` (`tile_long_route`) |

## Documents

The documents in `doc/` are the Nobeoka-ROC interface specification (what
is seen at the ports and registers), Nobeoka-ROC design, Design review, Test
plan, Route protocol model and Known issues.
