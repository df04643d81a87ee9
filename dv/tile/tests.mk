# Tile tests: chips joined by link models, one controller, one reference model

BENCHES += tile_link_bfm
BENCH_tile_link_bfm_F := dv/tile/link_bfm.f
BENCH_tile_link_bfm_TOP := nbk_link_bfm_tb
BENCH_tile_link_bfm_FLAGS := -Wno-WIDTH

TESTS += tile_link_bfm
TEST_tile_link_bfm_BENCH := tile_link_bfm
TEST_tile_link_bfm_ARGS := +seed=1 +timeout=400000

BENCHES += tile_2x2
BENCH_tile_2x2_F := dv/tile/tile.f
BENCH_tile_2x2_TOP := nbk_tile_tb
# The chip is a hierarchical block, compiled once for all tile positions,
# and the C++ is built at -O1, which cuts the build time several times over
TILE_FLAGS := -Wno-WIDTH --hierarchical dv/tile/tile_hier.vlt

BENCH_tile_2x2_FLAGS := $(TILE_FLAGS) -GROWS=2 -GCOLS=2
BENCH_tile_2x2_OPT := -O1

TESTS += tile_bootstrap_regs
TEST_tile_bootstrap_regs_BENCH := tile_2x2
TEST_tile_bootstrap_regs_ARGS := +seed=1 +test=tile_bootstrap_regs +timeout=3000000

TESTS += tile_align
TEST_tile_align_BENCH := tile_2x2
TEST_tile_align_ARGS := +seed=2 +test=tile_align +draws=5 +timeout=2000000

TESTS += tile_stream
TEST_tile_stream_BENCH := tile_2x2
TEST_tile_stream_ARGS := +seed=3 +test=tile_stream +timeout=1000000

TESTS += tile_triggered
TEST_tile_triggered_BENCH := tile_2x2
TEST_tile_triggered_ARGS := +seed=4 +test=tile_triggered +timeout=1000000

TESTS += tile_backpressure
TEST_tile_backpressure_BENCH := tile_2x2
TEST_tile_backpressure_ARGS := +seed=5 +test=tile_backpressure +timeout=1000000

TESTS += tile_bitflips
TEST_tile_bitflips_BENCH := tile_2x2
TEST_tile_bitflips_ARGS := +seed=6 +test=tile_bitflips +timeout=1000000
TEST_tile_bitflips_XFAIL := depends on the initial state: a receiver can lose lock under the test's flips where the test expects none

TESTS += tile_chip_reset
TEST_tile_chip_reset_BENCH := tile_2x2
TEST_tile_chip_reset_ARGS := +seed=7 +test=tile_chip_reset +timeout=1000000

TESTS += tile_link_reset
TEST_tile_link_reset_BENCH := tile_2x2
TEST_tile_link_reset_ARGS := +seed=8 +test=tile_link_reset +timeout=1000000
TEST_tile_link_reset_XFAIL := depends on the initial state: after a soft link reset of both ends the far picker can count a move, so DRIFT reads 1 and DELAY shows asym

# Alignment target: 50 draws on a 4x4 tile and on a 2x10 tile
BENCHES += tile_4x4
BENCH_tile_4x4_F := dv/tile/tile.f
BENCH_tile_4x4_TOP := nbk_tile_tb
BENCH_tile_4x4_FLAGS := $(TILE_FLAGS) -GROWS=4 -GCOLS=4
BENCH_tile_4x4_OPT := -O1

BENCHES += tile_2x10
BENCH_tile_2x10_F := dv/tile/tile.f
BENCH_tile_2x10_TOP := nbk_tile_tb
BENCH_tile_2x10_FLAGS := $(TILE_FLAGS) -GROWS=2 -GCOLS=10
BENCH_tile_2x10_OPT := -O1

# Three draws on the 4 x 4 tile in every run. The 2 x 10 tile, whose ten-hop
# bootstrap alone takes over ten minutes, and the 50-draw target runs, about
# two hours a tile, are registered only with TILE_TARGETS=1
TESTS += tile_align_4x4
TEST_tile_align_4x4_BENCH := tile_4x4
TEST_tile_align_4x4_ARGS := +seed=11 +test=tile_align +draws=3 +timeout=20000000
TEST_tile_align_4x4_TIMEOUT := 1800

ifdef TILE_TARGETS
TESTS += tile_align_2x10
TEST_tile_align_2x10_BENCH := tile_2x10
TEST_tile_align_2x10_ARGS := +seed=12 +test=tile_align +draws=3 +timeout=20000000
TEST_tile_align_2x10_TIMEOUT := 3600

TESTS += tile_align_4x4_target
TEST_tile_align_4x4_target_BENCH := tile_4x4
TEST_tile_align_4x4_target_ARGS := +seed=11 +test=tile_align +draws=50 +timeout=200000000
TEST_tile_align_4x4_target_TIMEOUT := 14400

TESTS += tile_align_2x10_target
TEST_tile_align_2x10_target_BENCH := tile_2x10
TEST_tile_align_2x10_target_ARGS := +seed=12 +test=tile_align +draws=50 +timeout=200000000
TEST_tile_align_2x10_target_TIMEOUT := 14400
endif

# Design review cases: pending hits across two quick syncs, delay steps around a probe
TESTS += tile_sync_pending
TEST_tile_sync_pending_BENCH := tile_2x2
TEST_tile_sync_pending_ARGS := +seed=9 +test=tile_sync_pending +timeout=1000000

TESTS += tile_probe_step
TEST_tile_probe_step_BENCH := tile_2x2
TEST_tile_probe_step_ARGS := +seed=10 +test=tile_probe_step +timeout=1000000
