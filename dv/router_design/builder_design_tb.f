-f rtl/common.f
-f rtl/router.f
rtl/top/nbk_error_source.v
rtl/top/nbk_error_collect.v
-f dv/common/checkers.f
rtl/router/nbk_router_checker.sv
rtl/router/nbk_router_port_checker.sv
rtl/router/nbk_packet_builder_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/router_design/builder_design_tb.sv
