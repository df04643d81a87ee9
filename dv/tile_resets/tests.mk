# Chip reset and soft link reset of one port in mid-traffic, on the 2 x 2 tile with 8 channels a chip

TESTS += tile_resets_chip
TEST_tile_resets_chip_BENCH := tile_2x2_8
TEST_tile_resets_chip_ARGS := +seed=41 +test=tile_resets_chip +timeout=3000000
TEST_tile_resets_chip_TIMEOUT := 1800

TESTS += tile_resets_link
TEST_tile_resets_link_BENCH := tile_2x2_8
TEST_tile_resets_link_ARGS := +seed=42 +test=tile_resets_link +timeout=3000000
TEST_tile_resets_link_TIMEOUT := 1800
