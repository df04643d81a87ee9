# Syncs loaded while a triggered burst leaves the root chip, on the 2 x 2 tile
# with 8 channels

TESTS += tile_burst_syncs
TEST_tile_burst_syncs_BENCH := tile_2x2_8
TEST_tile_burst_syncs_ARGS := +seed=191 +test=tile_burst_syncs +timeout=1000000
TEST_tile_burst_syncs_TIMEOUT := 900

TESTS += tile_burst_combined
TEST_tile_burst_combined_BENCH := tile_2x2_8
TEST_tile_burst_combined_ARGS := +seed=192 +test=tile_burst_combined +timeout=600000
TEST_tile_burst_combined_TIMEOUT := 600

TESTS += tile_burst_syncs_sparse
TEST_tile_burst_syncs_sparse_BENCH := tile_2x2_8
TEST_tile_burst_syncs_sparse_ARGS := +seed=193 +test=tile_burst_syncs_sparse +sync_spacing=150000 +timeout=1000000
TEST_tile_burst_syncs_sparse_TIMEOUT := 900
