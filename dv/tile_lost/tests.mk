# Sync markers dropped by a full hit buffer, and the summaries after them

TESTS += tile_lost_summaries
TEST_tile_lost_summaries_BENCH := tile_2x2_8
TEST_tile_lost_summaries_ARGS := +seed=81 +test=tile_lost_summaries +timeout=1500000
TEST_tile_lost_summaries_TIMEOUT := 1200

TESTS += tile_lost_marker_pair
TEST_tile_lost_marker_pair_BENCH := tile_2x2_8
TEST_tile_lost_marker_pair_ARGS := +seed=82 +test=tile_lost_marker_pair +timeout=600000
TEST_tile_lost_marker_pair_TIMEOUT := 600

TESTS += tile_lost_discard
TEST_tile_lost_discard_BENCH := tile_2x2_8
TEST_tile_lost_discard_ARGS := +seed=83 +test=tile_lost_discard +timeout=600000
TEST_tile_lost_discard_TIMEOUT := 600
