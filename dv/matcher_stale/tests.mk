# Matcher records waiting across six syncs, and sync markers counted ahead of their place

BENCHES += matcher_stale_tb
BENCH_matcher_stale_tb_F := dv/matcher_stale/nbk_matcher_stale_tb.f
BENCH_matcher_stale_tb_TOP := nbk_matcher_stale_tb
BENCH_matcher_stale_tb_OPT := -O0

TESTS += matcher_stale
TEST_matcher_stale_BENCH := matcher_stale_tb
TEST_matcher_stale_ARGS := +seed=31 +timeout=20000
