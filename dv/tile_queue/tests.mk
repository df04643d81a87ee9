# Queue overflow from a far end that ignores XOFF, on the 2 x 2 tile with 8 channels a chip

TESTS += tile_queue_overflow
TEST_tile_queue_overflow_BENCH := tile_2x2_8
TEST_tile_queue_overflow_ARGS := +seed=61 +test=tile_queue_overflow +timeout=1000000
