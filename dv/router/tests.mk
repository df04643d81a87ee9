# Router unit tests

BENCHES += router_tb
BENCH_router_tb_F := dv/router/router.f
BENCH_router_tb_TOP := nbk_router_tb
BENCH_router_tb_OPT := -O0

TESTS += router_random
TEST_router_random_BENCH := router_tb
TEST_router_random_ARGS := +seed=11 +test=random +timeout=1500000

TESTS += router_fifo_threshold
TEST_router_fifo_threshold_BENCH := router_tb
TEST_router_fifo_threshold_ARGS := +seed=12 +test=fifo_threshold +timeout=400000

TESTS += router_commands
TEST_router_commands_BENCH := router_tb
TEST_router_commands_ARGS := +seed=13 +test=commands +timeout=400000

TESTS += router_hop_kill
TEST_router_hop_kill_BENCH := router_tb
TEST_router_hop_kill_ARGS := +seed=14 +test=hop_kill +timeout=400000

TESTS += router_hold_route_change
TEST_router_hold_route_change_BENCH := router_tb
TEST_router_hold_route_change_ARGS := +seed=15 +test=hold_route_change +timeout=600000

TESTS += router_failover
TEST_router_failover_BENCH := router_tb
TEST_router_failover_ARGS := +seed=16 +test=failover +timeout=600000

TESTS += router_link_reset
TEST_router_link_reset_BENCH := router_tb
TEST_router_link_reset_ARGS := +seed=17 +test=link_reset +timeout=600000

TESTS += router_model_cex_1
TEST_router_model_cex_1_BENCH := router_tb
TEST_router_model_cex_1_ARGS := +seed=21 +test=model_cex_1 +timeout=400000

TESTS += router_model_cex_2
TEST_router_model_cex_2_BENCH := router_tb
TEST_router_model_cex_2_ARGS := +seed=22 +test=model_cex_2 +timeout=400000

TESTS += router_model_cex_3
TEST_router_model_cex_3_BENCH := router_tb
TEST_router_model_cex_3_ARGS := +seed=23 +test=model_cex_3 +timeout=400000

TESTS += router_model_cex_4
TEST_router_model_cex_4_BENCH := router_tb
TEST_router_model_cex_4_ARGS := +seed=24 +test=model_cex_4 +timeout=400000

TESTS += router_model_cex_5
TEST_router_model_cex_5_BENCH := router_tb
TEST_router_model_cex_5_ARGS := +seed=25 +test=model_cex_5 +timeout=400000

TESTS += router_model_cex_6
TEST_router_model_cex_6_BENCH := router_tb
TEST_router_model_cex_6_ARGS := +seed=26 +test=model_cex_6 +timeout=400000
