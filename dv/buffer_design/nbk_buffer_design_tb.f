-f rtl/common.f
-f rtl/hitpath_back.f
-f dv/common/checkers.f
rtl/hitpath/nbk_hit_buffer_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/buffer_design/nbk_buffer_design_tb.sv
