-f rtl/common.f
-f rtl/router.f
-f dv/common/checkers.f
rtl/router/nbk_packet_builder_checker.sv
+incdir+dv/common
+incdir+dv/builder
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/builder/nbk_builder_tb.sv
