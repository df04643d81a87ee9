# Flush marker of a failover by soft link reset, on the 2 x 2 tile with 8 channels a chip

TESTS += tile_flush_link_reset
TEST_tile_flush_link_reset_BENCH := tile_2x2_8
TEST_tile_flush_link_reset_ARGS := +seed=111 +test=tile_flush_link_reset +timeout=1000000
TEST_tile_flush_link_reset_TIMEOUT := 1200
