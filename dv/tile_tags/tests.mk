# Lowest matching trigger ID on one 64-channel chip (tile_1x1)

TESTS += tile_tags_lowest_id
TEST_tile_tags_lowest_id_BENCH := tile_1x1
TEST_tile_tags_lowest_id_ARGS := +seed=71 +test=tile_tags_lowest_id +timeout=1000000
