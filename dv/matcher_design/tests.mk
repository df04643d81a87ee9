# Trigger matcher, the designer's directed tests, and the fine-time hit
# packets through the packet builder

BENCHES += matcher_design_tb
BENCH_matcher_design_tb_F := dv/matcher_design/nbk_matcher_design_tb.f
BENCH_matcher_design_tb_TOP := nbk_matcher_design_tb
BENCH_matcher_design_tb_OPT := -O0
BENCH_matcher_design_tb_FLAGS := -Wno-WIDTHEXPAND

TESTS += matcher_design_smoke
TEST_matcher_design_smoke_BENCH := matcher_design_tb
TEST_matcher_design_smoke_ARGS := +seed=1 +test=smoke +timeout=200000

TESTS += matcher_design_flood
TEST_matcher_design_flood_BENCH := matcher_design_tb
TEST_matcher_design_flood_ARGS := +seed=2 +test=flood +timeout=200000

TESTS += matcher_design_round
TEST_matcher_design_round_BENCH := matcher_design_tb
TEST_matcher_design_round_ARGS := +seed=3 +test=round +timeout=200000

TESTS += matcher_design_fine
TEST_matcher_design_fine_BENCH := matcher_design_tb
TEST_matcher_design_fine_ARGS := +seed=4 +test=fine +timeout=200000

TESTS += matcher_design_spread
TEST_matcher_design_spread_BENCH := matcher_design_tb
TEST_matcher_design_spread_ARGS := +seed=5 +test=spread +timeout=200000

TESTS += matcher_design_sync_held
TEST_matcher_design_sync_held_BENCH := matcher_design_tb
TEST_matcher_design_sync_held_ARGS := +seed=6 +test=sync_held +timeout=200000

TESTS += matcher_design_lost_sum
TEST_matcher_design_lost_sum_BENCH := matcher_design_tb
TEST_matcher_design_lost_sum_ARGS := +seed=7 +test=lost_sum +timeout=200000

# Until a record with a time has left stage 1, the buffer's oldest stamp is
# moved by the jumps its two epoch bits give, which miss four of them here
TESTS += matcher_design_startup_held
TEST_matcher_design_startup_held_BENCH := matcher_design_tb
TEST_matcher_design_startup_held_ARGS := +seed=8 +test=startup_held +timeout=200000
