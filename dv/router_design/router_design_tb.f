-f rtl/common.f
-f rtl/router.f
-f dv/common/checkers.f
rtl/router/nbk_router_checker.sv
rtl/router/nbk_router_port_checker.sv
rtl/router/nbk_packet_builder_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/router_design/router_design_tb.sv
