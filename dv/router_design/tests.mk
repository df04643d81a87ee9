# Router and packet builder directed tests

BENCHES += router_design
BENCH_router_design_F := dv/router_design/router_design_tb.f
BENCH_router_design_TOP := nbk_router_design_tb
BENCH_router_design_OPT := -O0

TESTS += router_design_smoke
TEST_router_design_smoke_BENCH := router_design
TEST_router_design_smoke_ARGS := +seed=1 +timeout=400000

BENCHES += router_link
BENCH_router_link_F := dv/router_design/router_link_tb.f
BENCH_router_link_TOP := nbk_router_link_tb
BENCH_router_link_OPT := -O0

TESTS += router_design_failover_link
TEST_router_design_failover_link_BENCH := router_link
TEST_router_design_failover_link_ARGS := +seed=2 +timeout=200000

BENCHES += builder_design
BENCH_builder_design_F := dv/router_design/builder_design_tb.f
BENCH_builder_design_TOP := nbk_builder_design_tb
BENCH_builder_design_OPT := -O0

TESTS += builder_design_smoke
TEST_builder_design_smoke_BENCH := builder_design
TEST_builder_design_smoke_ARGS := +seed=1 +timeout=200000

TESTS += builder_design_limit
TEST_builder_design_limit_BENCH := builder_design
TEST_builder_design_limit_ARGS := +seed=3 +limit +timeout=600000

TESTS += builder_design_pairs
TEST_builder_design_pairs_BENCH := builder_design
TEST_builder_design_pairs_ARGS := +seed=5 +pairs +timeout=600000
