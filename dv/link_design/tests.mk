# Link layer smoke test: one transmitter and receiver joined by a delayed line

BENCHES += link_design
BENCH_link_design_F := dv/link_design/link_design.f
BENCH_link_design_TOP := nbk_link_design_tb
BENCH_link_design_OPT := -O0

TESTS += link_design_smoke
TEST_link_design_smoke_BENCH := link_design
TEST_link_design_smoke_ARGS := +seed=1 +timeout=1500000

TESTS += link_design_reset_grid
TEST_link_design_reset_grid_BENCH := link_design
TEST_link_design_reset_grid_ARGS := +seed=2 +test=reset_grid +timeout=1000000

TESTS += link_design_sop_lost
TEST_link_design_sop_lost_BENCH := link_design
TEST_link_design_sop_lost_ARGS := +seed=3 +test=sop_lost +timeout=400000
