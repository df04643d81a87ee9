# Drop runs that leave the chip: buffer runs in streaming and combined
# readout, a channel run folded into a buffer run, saturating runs

TESTS += tile_overflow_stream
TEST_tile_overflow_stream_BENCH := tile_2x2_8
TEST_tile_overflow_stream_ARGS := +seed=61 +test=tile_overflow_stream +timeout=2500000
TEST_tile_overflow_stream_TIMEOUT := 1200

TESTS += tile_overflow_combined
TEST_tile_overflow_combined_BENCH := tile_2x2_8
TEST_tile_overflow_combined_ARGS := +seed=62 +test=tile_overflow_combined +timeout=2000000
TEST_tile_overflow_combined_TIMEOUT := 1200

TESTS += tile_overflow_saturate
TEST_tile_overflow_saturate_BENCH := tile_2x2_8
TEST_tile_overflow_saturate_ARGS := +seed=63 +test=tile_overflow_saturate +timeout=1000000
