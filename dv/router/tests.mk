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

TESTS += router_loss_example
TEST_router_loss_example_BENCH := router_tb
TEST_router_loss_example_ARGS := +seed=31 +test=loss_example +timeout=400000

TESTS += router_loss_crc
TEST_router_loss_crc_BENCH := router_tb
TEST_router_loss_crc_ARGS := +seed=32 +test=loss_kind +kind=crc +timeout=400000

TESTS += router_loss_abort
TEST_router_loss_abort_BENCH := router_tb
TEST_router_loss_abort_ARGS := +seed=33 +test=loss_kind +kind=abort +timeout=400000

TESTS += router_loss_hop_kill
TEST_router_loss_hop_kill_BENCH := router_tb
TEST_router_loss_hop_kill_ARGS := +seed=34 +test=loss_kind +kind=hop_kill +timeout=400000

TESTS += router_loss_overflow
TEST_router_loss_overflow_BENCH := router_tb
TEST_router_loss_overflow_ARGS := +seed=35 +test=loss_kind +kind=overflow +timeout=400000

TESTS += router_loss_sop_lost
TEST_router_loss_sop_lost_BENCH := router_tb
TEST_router_loss_sop_lost_ARGS := +seed=36 +test=loss_kind +kind=sop_lost +timeout=400000

TESTS += router_loss_lock
TEST_router_loss_lock_BENCH := router_tb
TEST_router_loss_lock_ARGS := +seed=37 +test=loss_kind +kind=lock +timeout=400000

TESTS += router_loss_link_reset
TEST_router_loss_link_reset_BENCH := router_tb
TEST_router_loss_link_reset_ARGS := +seed=38 +test=loss_kind +kind=link_reset +timeout=400000

TESTS += router_loss_burst
TEST_router_loss_burst_BENCH := router_tb
TEST_router_loss_burst_ARGS := +seed=39 +test=loss_burst +timeout=400000

TESTS += router_loss_full_fifo
TEST_router_loss_full_fifo_BENCH := router_tb
TEST_router_loss_full_fifo_ARGS := +seed=40 +test=loss_full_fifo +timeout=600000

TESTS += router_loss_order
TEST_router_loss_order_BENCH := router_tb
TEST_router_loss_order_ARGS := +seed=41 +test=loss_order +timeout=1000000

TESTS += router_loss_random
TEST_router_loss_random_BENCH := router_tb
TEST_router_loss_random_ARGS := +seed=42 +test=loss_random +timeout=1500000

TESTS += router_loss_delta_off
TEST_router_loss_delta_off_BENCH := router_tb
TEST_router_loss_delta_off_ARGS := +seed=43 +test=loss_delta_off +timeout=600000

TESTS += router_loss_saturate
TEST_router_loss_saturate_BENCH := router_tb
TEST_router_loss_saturate_ARGS := +seed=44 +test=loss_saturate +timeout=600000

TESTS += router_loss_route_change
TEST_router_loss_route_change_BENCH := router_tb
TEST_router_loss_route_change_ARGS := +seed=45 +test=loss_kind +kind=route_change +timeout=400000
