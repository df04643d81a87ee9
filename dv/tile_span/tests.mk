# Hit-buffer runs across epochs, on the 2 x 2 tile with 8 channels

TESTS += tile_span_epochs
TEST_tile_span_epochs_BENCH := tile_2x2_8
TEST_tile_span_epochs_ARGS := +seed=71 +test=tile_span_epochs +timeout=1000000
TEST_tile_span_epochs_TIMEOUT := 900

TESTS += tile_span_window
TEST_tile_span_window_BENCH := tile_2x2_8
TEST_tile_span_window_ARGS := +seed=72 +test=tile_span_window +timeout=1000000
TEST_tile_span_window_TIMEOUT := 900

TESTS += tile_span_resync
TEST_tile_span_resync_BENCH := tile_2x2_8
TEST_tile_span_resync_ARGS := +seed=73 +test=tile_span_resync +timeout=1000000
TEST_tile_span_resync_TIMEOUT := 900
