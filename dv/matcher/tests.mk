# Trigger matcher against its window-matching model

# The tests run on the formal tests' bench, which is this testbench with the
# proofs' exactly-once and lowest-ID properties bound in, so it is built once
MATCHER_BENCH := formal_props_matcher_tb

TESTS += matcher_wrap
TEST_matcher_wrap_BENCH := $(MATCHER_BENCH)
TEST_matcher_wrap_ARGS := +seed=11 +test=wrap +timeout=200000

TESTS += matcher_exact_L
TEST_matcher_exact_L_BENCH := $(MATCHER_BENCH)
TEST_matcher_exact_L_ARGS := +seed=12 +test=exact_L +timeout=100000

TESTS += matcher_quiet
TEST_matcher_quiet_BENCH := $(MATCHER_BENCH)
TEST_matcher_quiet_ARGS := +seed=13 +test=quiet +timeout=100000

TESTS += matcher_held
TEST_matcher_held_BENCH := $(MATCHER_BENCH)
TEST_matcher_held_ARGS := +seed=14 +test=held +timeout=200000

TESTS += matcher_dropruns
TEST_matcher_dropruns_BENCH := $(MATCHER_BENCH)
TEST_matcher_dropruns_ARGS := +seed=15 +test=dropruns +timeout=300000

TESTS += matcher_random
TEST_matcher_random_BENCH := $(MATCHER_BENCH)
TEST_matcher_random_ARGS := +seed=16 +test=random +timeout=600000

TESTS += matcher_sync
TEST_matcher_sync_BENCH := $(MATCHER_BENCH)
TEST_matcher_sync_ARGS := +seed=17 +test=sync +timeout=200000

TESTS += matcher_flood
TEST_matcher_flood_BENCH := $(MATCHER_BENCH)
TEST_matcher_flood_ARGS := +seed=18 +test=flood +timeout=200000

TESTS += matcher_fine
TEST_matcher_fine_BENCH := $(MATCHER_BENCH)
TEST_matcher_fine_ARGS := +seed=19 +test=fine +timeout=200000

TESTS += matcher_lowest_id
TEST_matcher_lowest_id_BENCH := $(MATCHER_BENCH)
TEST_matcher_lowest_id_ARGS := +seed=20 +test=lowest +timeout=100000

TESTS += matcher_spread
TEST_matcher_spread_BENCH := $(MATCHER_BENCH)
TEST_matcher_spread_ARGS := +seed=21 +test=spread +timeout=200000

TESTS += matcher_lost_marker
TEST_matcher_lost_marker_BENCH := $(MATCHER_BENCH)
TEST_matcher_lost_marker_ARGS := +seed=22 +test=lost_marker +timeout=200000

TESTS += matcher_lost_many
TEST_matcher_lost_many_BENCH := $(MATCHER_BENCH)
TEST_matcher_lost_many_ARGS := +seed=23 +test=lost_many +timeout=300000

TESTS += matcher_lost_random
TEST_matcher_lost_random_BENCH := $(MATCHER_BENCH)
TEST_matcher_lost_random_ARGS := +seed=24 +test=lost_random +timeout=600000

TESTS += matcher_lost_delta
TEST_matcher_lost_delta_BENCH := $(MATCHER_BENCH)
TEST_matcher_lost_delta_ARGS := +seed=25 +test=lost_delta +timeout=300000

TESTS += matcher_lost_held
TEST_matcher_lost_held_BENCH := $(MATCHER_BENCH)
TEST_matcher_lost_held_ARGS := +seed=26 +test=lost_held +timeout=600000

# The 1,800-hit burst, drained at one event per 360 cycles while syncs load
# behind it
TESTS += matcher_burst
TEST_matcher_burst_BENCH := $(MATCHER_BENCH)
TEST_matcher_burst_ARGS := +seed=27 +test=burst +sync_spacing=20000 +timeout=1500000

TESTS += matcher_burst_combined
TEST_matcher_burst_combined_BENCH := $(MATCHER_BENCH)
TEST_matcher_burst_combined_ARGS := +seed=28 +test=burst +combined +sync_spacing=150000 +timeout=1500000

# As lost_random, with the loads of a sync group on consecutive cycles
TESTS += matcher_sync_consecutive
TEST_matcher_sync_consecutive_BENCH := $(MATCHER_BENCH)
TEST_matcher_sync_consecutive_ARGS := +seed=24 +test=lost_random +sync_gap=1 +timeout=600000
