# Error events of every channel in one cycle: late answers, aborted
# conversions and channel drops, on tile_1x1 and tile_2x2_8

TESTS += tile_errors_late_done
TEST_tile_errors_late_done_BENCH := tile_1x1
TEST_tile_errors_late_done_ARGS := +seed=131 +test=tile_errors_late_done +timeout=600000
TEST_tile_errors_late_done_TIMEOUT := 900

TESTS += tile_errors_channel_drop
TEST_tile_errors_channel_drop_BENCH := tile_1x1
TEST_tile_errors_channel_drop_ARGS := +seed=132 +test=tile_errors_channel_drop +timeout=600000
TEST_tile_errors_channel_drop_TIMEOUT := 900

TESTS += tile_errors_late_done_8
TEST_tile_errors_late_done_8_BENCH := tile_2x2_8
TEST_tile_errors_late_done_8_ARGS := +seed=133 +test=tile_errors_late_done_8 +timeout=600000
TEST_tile_errors_late_done_8_TIMEOUT := 900

TESTS += tile_errors_channel_drop_8
TEST_tile_errors_channel_drop_8_BENCH := tile_2x2_8
TEST_tile_errors_channel_drop_8_ARGS := +seed=134 +test=tile_errors_channel_drop_8 +timeout=600000
TEST_tile_errors_channel_drop_8_TIMEOUT := 900
