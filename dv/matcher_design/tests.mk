# Trigger matcher, the designer's directed test

BENCHES += matcher_design_tb
BENCH_matcher_design_tb_F := dv/matcher_design/nbk_matcher_design_tb.f
BENCH_matcher_design_tb_TOP := nbk_matcher_design_tb
BENCH_matcher_design_tb_FLAGS := -Wno-WIDTHEXPAND

TESTS += matcher_design_smoke
TEST_matcher_design_smoke_BENCH := matcher_design_tb
TEST_matcher_design_smoke_ARGS := +seed=1 +timeout=200000
