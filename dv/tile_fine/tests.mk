# Fine-time tile tests on the 2 x 2 tile with 8 channels a chip (tile_2x2_8)

TESTS += tile_fine_stream
TEST_tile_fine_stream_BENCH := tile_2x2_8
TEST_tile_fine_stream_ARGS := +seed=61 +test=tile_fine_stream +timeout=1000000

TESTS += tile_fine_mode_switch
TEST_tile_fine_mode_switch_BENCH := tile_2x2_8
TEST_tile_fine_mode_switch_ARGS := +seed=62 +test=tile_fine_mode_switch +timeout=2000000
TEST_tile_fine_mode_switch_TIMEOUT := 1200

TESTS += tile_fine_stopped_phase
TEST_tile_fine_stopped_phase_BENCH := tile_2x2_8
TEST_tile_fine_stopped_phase_ARGS := +seed=63 +test=tile_fine_stopped_phase +timeout=1000000

TESTS += tile_fine_inject_order
TEST_tile_fine_inject_order_BENCH := tile_2x2_8
TEST_tile_fine_inject_order_ARGS := +seed=64 +test=tile_fine_inject_order +timeout=1000000

TESTS += tile_fine_code_density
TEST_tile_fine_code_density_BENCH := tile_2x2_8
TEST_tile_fine_code_density_ARGS := +seed=65 +test=tile_fine_code_density +timeout=2500000
TEST_tile_fine_code_density_TIMEOUT := 1500

TESTS += tile_fine_triggered
TEST_tile_fine_triggered_BENCH := tile_2x2_8
TEST_tile_fine_triggered_ARGS := +seed=66 +test=tile_fine_triggered +timeout=1500000

TESTS += tile_fine_sync_2x2
TEST_tile_fine_sync_2x2_BENCH := tile_2x2_8
TEST_tile_fine_sync_2x2_ARGS := +seed=67 +test=tile_fine_sync_2x2 +timeout=1000000

TESTS += tile_fine_wrap
TEST_tile_fine_wrap_BENCH := tile_2x2_8
TEST_tile_fine_wrap_ARGS := +seed=68 +test=tile_fine_wrap +timeout=1500000
