BENCHES += timing_design
BENCH_timing_design_F := dv/timing_design/timing_design.f
BENCH_timing_design_TOP := nbk_timing_design_tb
BENCH_timing_design_OPT := -O1

TESTS += timing_design_smoke
TEST_timing_design_smoke_BENCH := timing_design
TEST_timing_design_smoke_ARGS := +seed=1 +test=basic +timeout=200000

TESTS += timing_design_marker
TEST_timing_design_marker_BENCH := timing_design
TEST_timing_design_marker_ARGS := +seed=2 +test=marker +timeout=17000000

TESTS += timing_design_stale
TEST_timing_design_stale_BENCH := timing_design
TEST_timing_design_stale_ARGS := +seed=3 +test=stale +timeout=200000

TESTS += timing_design_base
TEST_timing_design_base_BENCH := timing_design
TEST_timing_design_base_ARGS := +seed=4 +test=base +timeout=200000

TESTS += timing_design_fine
TEST_timing_design_fine_BENCH := timing_design
TEST_timing_design_fine_ARGS := +seed=5 +test=fine +timeout=200000
