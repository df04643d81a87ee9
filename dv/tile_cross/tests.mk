# Hit-buffer runs pending across dropped sync markers, on the 2 x 2 tile with 8 channels

TESTS += tile_cross_four_syncs
TEST_tile_cross_four_syncs_BENCH := tile_2x2_8
TEST_tile_cross_four_syncs_ARGS := +seed=191 +test=tile_cross_four_syncs +timeout=1300000
TEST_tile_cross_four_syncs_TIMEOUT := 1500

TESTS += tile_cross_one_sync
TEST_tile_cross_one_sync_BENCH := tile_2x2_8
TEST_tile_cross_one_sync_ARGS := +seed=192 +test=tile_cross_one_sync +timeout=1300000
TEST_tile_cross_one_sync_TIMEOUT := 1500

TESTS += tile_cross_channel_run
TEST_tile_cross_channel_run_BENCH := tile_2x2_8
TEST_tile_cross_channel_run_ARGS := +seed=193 +test=tile_cross_channel_run +timeout=1700000
TEST_tile_cross_channel_run_TIMEOUT := 1800

TESTS += tile_cross_channel_first
TEST_tile_cross_channel_first_BENCH := tile_2x2_8
TEST_tile_cross_channel_first_ARGS := +seed=194 +test=tile_cross_channel_first +timeout=1700000
TEST_tile_cross_channel_first_TIMEOUT := 1800
TEST_tile_cross_channel_first_XFAIL := the merge takes a head of an epoch that ended three syncs earlier before it is releasable
