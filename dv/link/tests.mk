# Link unit: transmitter and receiver pairs joined by line models

BENCHES += link_tb
BENCH_link_tb_F := dv/link/link.f
BENCH_link_tb_TOP := nbk_link_tb
BENCH_link_tb_OPT := -O0
# the line model waits a run-time fraction of a cycle
BENCH_link_tb_FLAGS := -Wno-WIDTH -Wno-ZERODLY


define LINK_TEST
TESTS += link_$(1)
TEST_link_$(1)_BENCH := link_tb
TEST_link_$(1)_ARGS := +seed=$(2) +test=$(1) +timeout=600000
endef

$(eval $(call LINK_TEST,packets,11))
$(eval $(call LINK_TEST,arrival,12))
$(eval $(call LINK_TEST,drift,13))
$(eval $(call LINK_TEST,xoff,14))
$(eval $(call LINK_TEST,errors,15))
$(eval $(call LINK_TEST,lock,16))
$(eval $(call LINK_TEST,reset,17))
$(eval $(call LINK_TEST,throughput,18))
$(eval $(call LINK_TEST,prbs,19))
$(eval $(call LINK_TEST,loopback,20))
$(eval $(call LINK_TEST,grid,21))
$(eval $(call LINK_TEST,unlock_xon,22))

