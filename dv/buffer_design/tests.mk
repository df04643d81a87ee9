# Hit buffer, the designer's directed test

BENCHES += buffer_design_tb
BENCH_buffer_design_tb_F := dv/buffer_design/nbk_buffer_design_tb.f
BENCH_buffer_design_tb_TOP := nbk_buffer_design_tb
BENCH_buffer_design_tb_OPT := -O0

TESTS += buffer_design_smoke
TEST_buffer_design_smoke_BENCH := buffer_design_tb
TEST_buffer_design_smoke_ARGS := +seed=1 +timeout=100000
