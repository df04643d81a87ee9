# Merge smoke test: random heads with equal stamps, a wrap and a sync, and the
# same with fine time on most hits and drop runs behind hits of their stamp

BENCHES += merge_design
BENCH_merge_design_F := dv/merge_design/merge_design_tb.f
BENCH_merge_design_TOP := nbk_merge_design_tb
BENCH_merge_design_OPT := -O0

TESTS += merge_design_smoke
TEST_merge_design_smoke_BENCH := merge_design
TEST_merge_design_smoke_ARGS := +seed=6 +cycles=20000 +timeout=200000

TESTS += merge_design_fine
TEST_merge_design_fine_BENCH := merge_design
TEST_merge_design_fine_ARGS := +seed=7 +cycles=20000 +fine=60 +behind=20 +timeout=200000
