-f rtl/common.f
-f rtl/config.f
-f dv/common/checkers.f
rtl/config/nbk_config_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/config_design/nbk_config_design_tb.sv
