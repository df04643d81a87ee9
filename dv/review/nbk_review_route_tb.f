+incdir+rtl/include
+incdir+dv/common
+incdir+dv/review
-f rtl/common.f
-f rtl/router.f
-f rtl/config.f
-f dv/common/checkers.f
rtl/router/nbk_router_checker.sv
rtl/router/nbk_router_port_checker.sv
rtl/router/nbk_packet_builder_checker.sv
rtl/config/nbk_config_checker.sv
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/review/nbk_review_route_tb.sv
