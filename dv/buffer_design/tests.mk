# Hit buffer, the designer's directed test

BENCHES += buffer_design_tb
BENCH_buffer_design_tb_F := dv/buffer_design/nbk_buffer_design_tb.f
BENCH_buffer_design_tb_TOP := nbk_buffer_design_tb
BENCH_buffer_design_tb_OPT := -O0

TESTS += buffer_design_smoke
TEST_buffer_design_smoke_BENCH := buffer_design_tb
TEST_buffer_design_smoke_ARGS := +seed=1 +timeout=100000

TESTS += buffer_design_delta
TEST_buffer_design_delta_BENCH := buffer_design_tb
TEST_buffer_design_delta_ARGS := +seed=2 +test=delta +timeout=100000

TESTS += buffer_design_bump
TEST_buffer_design_bump_BENCH := buffer_design_tb
TEST_buffer_design_bump_ARGS := +seed=3 +test=bump +timeout=100000

TESTS += buffer_design_discard
TEST_buffer_design_discard_BENCH := buffer_design_tb
TEST_buffer_design_discard_ARGS := +seed=4 +test=discard +timeout=100000

TESTS += buffer_design_crossed
TEST_buffer_design_crossed_BENCH := buffer_design_tb
TEST_buffer_design_crossed_ARGS := +seed=5 +test=crossed +timeout=100000

TESTS += buffer_design_overload
TEST_buffer_design_overload_BENCH := buffer_design_tb
TEST_buffer_design_overload_ARGS := +seed=6 +test=overload +timeout=300000
