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
- A two-level, wrap-aware, epoch-aware merge delivering one record per
  cycle, with time and sync markers in order.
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
| `make mutants` | runs every mutant of `dv/mutants/mutants.tsv` against its test |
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
| route protocol model | no loss, duplication, reordering or deadlock | passes, 2,865,981 states | `make model` |
| mutants killed | 30 of 30, at most 2 waived | 30 of 30, none waived | `make mutants` |

## Known issues

