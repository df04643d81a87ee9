# Port test modes and error counters under injected bit flips, on the 2 x 2 tile with 8 channels a chip

TESTS += tile_ports_prbs
TEST_tile_ports_prbs_BENCH := tile_2x2_8
TEST_tile_ports_prbs_ARGS := +seed=41 +test=tile_ports_prbs +timeout=3000000
TEST_tile_ports_prbs_TIMEOUT := 1800

TESTS += tile_ports_loopback
TEST_tile_ports_loopback_BENCH := tile_2x2_8
TEST_tile_ports_loopback_ARGS := +seed=42 +test=tile_ports_loopback +timeout=3000000
TEST_tile_ports_loopback_TIMEOUT := 1800

TESTS += tile_ports_counters
TEST_tile_ports_counters_BENCH := tile_2x2_8
TEST_tile_ports_counters_ARGS := +seed=43 +test=tile_ports_counters +timeout=3000000
TEST_tile_ports_counters_TIMEOUT := 1800
