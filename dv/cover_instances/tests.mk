# Chip-level covergroups in two instances that see different values

BENCHES += cover_instances_tb
BENCH_cover_instances_tb_F := dv/cover_instances/nbk_cover_instances_tb.f
BENCH_cover_instances_tb_TOP := nbk_cover_instances_tb
BENCH_cover_instances_tb_OPT := -O0
BENCH_cover_instances_tb_MAIN := dv/cover_instances/nbk_cover_instances_main.cpp
# The check reads the covergroup counts, so they are built in every run
BENCH_cover_instances_tb_FLAGS := --coverage-user

# Its bins are those of the test plan, counted from a made-up stimulus, so
# they stay out of the coverage figure
TESTS += cover_instances
TEST_cover_instances_BENCH := cover_instances_tb
TEST_cover_instances_ARGS := +seed=91 +timeout=20000
TEST_cover_instances_NOCOVER := 1
