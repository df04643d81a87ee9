# Four or more pending syncs while the full hit buffer drops sync markers, on the
# 2 x 2 tile with 8 channels

TESTS += tile_stale_six_syncs
TEST_tile_stale_six_syncs_BENCH := tile_2x2_8
TEST_tile_stale_six_syncs_ARGS := +seed=181 +test=tile_stale_six_syncs +timeout=1000000
TEST_tile_stale_six_syncs_TIMEOUT := 900

TESTS += tile_stale_fourth_sync
TEST_tile_stale_fourth_sync_BENCH := tile_2x2_8
TEST_tile_stale_fourth_sync_ARGS := +seed=182 +test=tile_stale_fourth_sync +timeout=1000000
TEST_tile_stale_fourth_sync_TIMEOUT := 900

TESTS += tile_stale_two_places
TEST_tile_stale_two_places_BENCH := tile_2x2_8
TEST_tile_stale_two_places_ARGS := +seed=183 +test=tile_stale_two_places +timeout=1000000
TEST_tile_stale_two_places_TIMEOUT := 900
