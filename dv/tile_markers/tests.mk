# Markers at a full hit buffer, stale drop runs and the count from reset, on the 2 x 2 tile with 8 channels

TESTS += tile_markers_full
TEST_tile_markers_full_BENCH := tile_2x2_8
TEST_tile_markers_full_ARGS := +seed=61 +test=tile_markers_full +timeout=1000000
TEST_tile_markers_full_TIMEOUT := 900

TESTS += tile_markers_stale
TEST_tile_markers_stale_BENCH := tile_2x2_8
TEST_tile_markers_stale_ARGS := +seed=62 +test=tile_markers_stale +timeout=1000000
TEST_tile_markers_stale_TIMEOUT := 900

# About 16.8 million cycles, so it is registered only with TILE_TARGETS=1
ifdef TILE_TARGETS
TESTS += tile_markers_reset
TEST_tile_markers_reset_BENCH := tile_2x2_8
TEST_tile_markers_reset_ARGS := +seed=63 +test=tile_markers_reset +timeout=17500000 +progress=1000000
TEST_tile_markers_reset_TIMEOUT := 14400
endif
