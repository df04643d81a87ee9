# One-way link cut and its recovery, on the 2 x 2 tile with 8 channels a chip

TESTS += tile_cut_one_way
TEST_tile_cut_one_way_BENCH := tile_2x2_8
TEST_tile_cut_one_way_ARGS := +seed=91 +test=tile_cut_one_way +timeout=1500000
TEST_tile_cut_one_way_TIMEOUT := 1800

TESTS += tile_cut_queue
TEST_tile_cut_queue_BENCH := tile_2x2_8
TEST_tile_cut_queue_ARGS := +seed=92 +test=tile_cut_queue +timeout=1000000
TEST_tile_cut_queue_TIMEOUT := 1200
