BENCHES += config_design
BENCH_config_design_F := dv/config_design/config_design.f
BENCH_config_design_TOP := nbk_config_design_tb
BENCH_config_design_OPT := -O0

TESTS += config_design_smoke
TEST_config_design_smoke_BENCH := config_design
TEST_config_design_smoke_ARGS := +seed=1 +test=smoke +timeout=400000

TESTS += config_design_hold
TEST_config_design_hold_BENCH := config_design
TEST_config_design_hold_ARGS := +seed=3 +test=hold +timeout=200000

TESTS += config_design_sync_base
TEST_config_design_sync_base_BENCH := config_design
TEST_config_design_sync_base_ARGS := +seed=4 +test=sync_base +timeout=20000

TESTS += config_design_fine
TEST_config_design_fine_BENCH := config_design
TEST_config_design_fine_ARGS := +seed=5 +test=fine +timeout=200000
