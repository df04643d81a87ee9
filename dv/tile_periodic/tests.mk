# Periodic forced trigger tile tests on the 2 x 2 tile with 8 channels a chip (tile_2x2_8)

TESTS += tile_periodic_new_period
TEST_tile_periodic_new_period_BENCH := tile_2x2_8
TEST_tile_periodic_new_period_ARGS := +seed=93 +test=tile_periodic_new_period +timeout=400000
