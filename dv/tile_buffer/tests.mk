# Full hit buffer, buffer runs and stale epochs, on a single 64-channel chip (tile_1x1)

TESTS += tile_buffer_full
TEST_tile_buffer_full_BENCH := tile_1x1
TEST_tile_buffer_full_ARGS := +seed=51 +test=tile_buffer_full +timeout=1000000
TEST_tile_buffer_full_TIMEOUT := 1200

TESTS += tile_buffer_stale
TEST_tile_buffer_stale_BENCH := tile_1x1
TEST_tile_buffer_stale_ARGS := +seed=52 +test=tile_buffer_stale +timeout=1000000
TEST_tile_buffer_stale_TIMEOUT := 1200
