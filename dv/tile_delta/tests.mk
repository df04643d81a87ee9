# Delta-coded stamp tile tests on the 2 x 2 tile with 8 channels a chip (tile_2x2_8)

TESTS += tile_delta_stream
TEST_tile_delta_stream_BENCH := tile_2x2_8
TEST_tile_delta_stream_ARGS := +seed=81 +test=tile_delta_stream +timeout=1500000

TESTS += tile_delta_combined
TEST_tile_delta_combined_BENCH := tile_2x2_8
TEST_tile_delta_combined_ARGS := +seed=82 +test=tile_delta_combined +timeout=1500000

TESTS += tile_delta_fine
TEST_tile_delta_fine_BENCH := tile_2x2_8
TEST_tile_delta_fine_ARGS := +seed=83 +test=tile_delta_fine +timeout=2000000

TESTS += tile_delta_loss
TEST_tile_delta_loss_BENCH := tile_2x2_8
TEST_tile_delta_loss_ARGS := +seed=84 +test=tile_delta_loss +timeout=2000000

TESTS += tile_delta_port_reset
TEST_tile_delta_port_reset_BENCH := tile_2x2_8
TEST_tile_delta_port_reset_ARGS := +seed=85 +test=tile_delta_port_reset +timeout=1500000

TESTS += tile_delta_failover
TEST_tile_delta_failover_BENCH := tile_2x2_8
TEST_tile_delta_failover_ARGS := +seed=86 +test=tile_delta_failover +timeout=1500000

TESTS += tile_delta_wrap
TEST_tile_delta_wrap_BENCH := tile_2x2_8
TEST_tile_delta_wrap_ARGS := +seed=87 +test=tile_delta_wrap +timeout=2000000
