# Tile time tests: counter wrap, time markers and SYNC_BASE, on a single 64-channel chip (tile_1x1)

TESTS += tile_time_wrap
TEST_tile_time_wrap_BENCH := tile_1x1
TEST_tile_time_wrap_ARGS := +seed=41 +test=tile_time_wrap +timeout=3000000
TEST_tile_time_wrap_TIMEOUT := 1800

TESTS += tile_time_marker
TEST_tile_time_marker_BENCH := tile_1x1
TEST_tile_time_marker_ARGS := +seed=42 +test=tile_time_marker +timeout=3000000
TEST_tile_time_marker_TIMEOUT := 1800
