-f rtl/common.f
-f rtl/hitpath_front.f
-f dv/common/checkers.f
rtl/hitpath/nbk_merge_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/merge_design/merge_design_tb.sv
