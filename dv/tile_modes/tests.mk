# Tile tests of readout modes, trigger sources, channel FIFOs and counters, on tile_1x1 and tile_2x2_8

TESTS += tile_modes_stream
TEST_tile_modes_stream_BENCH := tile_1x1
TEST_tile_modes_stream_ARGS := +seed=21 +test=tile_modes_stream +timeout=3000000
TEST_tile_modes_stream_TIMEOUT := 1800

TESTS += tile_modes_triggered
TEST_tile_modes_triggered_BENCH := tile_1x1
TEST_tile_modes_triggered_ARGS := +seed=22 +test=tile_modes_triggered +timeout=3000000
TEST_tile_modes_triggered_TIMEOUT := 1800

TESTS += tile_modes_combined
TEST_tile_modes_combined_BENCH := tile_1x1
TEST_tile_modes_combined_ARGS := +seed=23 +test=tile_modes_combined +timeout=3000000
TEST_tile_modes_combined_TIMEOUT := 1800

TESTS += tile_modes_drops
TEST_tile_modes_drops_BENCH := tile_1x1
TEST_tile_modes_drops_ARGS := +seed=24 +test=tile_modes_drops +timeout=3000000
TEST_tile_modes_drops_TIMEOUT := 1800

TESTS += tile_modes_counters
TEST_tile_modes_counters_BENCH := tile_2x2_8
TEST_tile_modes_counters_ARGS := +seed=25 +test=tile_modes_counters +timeout=3000000
TEST_tile_modes_counters_TIMEOUT := 1800

TESTS += tile_modes_exact_latency
TEST_tile_modes_exact_latency_BENCH := tile_2x2_8
TEST_tile_modes_exact_latency_ARGS := +seed=26 +test=tile_modes_exact_latency +timeout=3000000
TEST_tile_modes_exact_latency_TIMEOUT := 1800

TESTS += tile_modes_cross_only
TEST_tile_modes_cross_only_BENCH := tile_1x1
TEST_tile_modes_cross_only_ARGS := +seed=27 +test=tile_modes_cross_only +timeout=3000000
TEST_tile_modes_cross_only_TIMEOUT := 1800

TESTS += tile_modes_port_test
TEST_tile_modes_port_test_BENCH := tile_2x2_8
TEST_tile_modes_port_test_ARGS := +seed=28 +test=tile_modes_port_test +timeout=3000000
TEST_tile_modes_port_test_TIMEOUT := 1800

TESTS += tile_modes_periodic
TEST_tile_modes_periodic_BENCH := tile_2x2_8
TEST_tile_modes_periodic_ARGS := +seed=29 +test=tile_modes_periodic +timeout=3000000
TEST_tile_modes_periodic_TIMEOUT := 1800
