# Fine sampler smoke test: edges swept over the period with ideal, misplaced and stopped phases

BENCHES += fine_sampler_design
BENCH_fine_sampler_design_F := dv/fine_sampler_design/fine_sampler_design_tb.f
BENCH_fine_sampler_design_TOP := nbk_fine_sampler_design_tb
BENCH_fine_sampler_design_OPT := -O0
BENCH_fine_sampler_design_FLAGS := -Wno-ZERODLY

TESTS += fine_sampler_design_ideal
TEST_fine_sampler_design_ideal_BENCH := fine_sampler_design
TEST_fine_sampler_design_ideal_ARGS := +seed=3 +timeout=20000

TESTS += fine_sampler_design_misplaced
TEST_fine_sampler_design_misplaced_BENCH := fine_sampler_design
TEST_fine_sampler_design_misplaced_ARGS := +seed=4 +timeout=20000 +offset1=700 +offset2=-900 +offset3=1500

TESTS += fine_sampler_design_stopped
TEST_fine_sampler_design_stopped_BENCH := fine_sampler_design
TEST_fine_sampler_design_stopped_ARGS := +seed=5 +timeout=20000 +mode1=high +mode2=low +mode3=never

TESTS += fine_sampler_design_stopped_rotated
TEST_fine_sampler_design_stopped_rotated_BENCH := fine_sampler_design
TEST_fine_sampler_design_stopped_rotated_ARGS := +seed=6 +timeout=20000 +mode1=never +mode2=high +mode3=low
