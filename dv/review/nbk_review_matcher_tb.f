+incdir+rtl/include
+incdir+dv/common
-f rtl/common.f
-f rtl/hitpath_back.f
-f dv/common/checkers.f
rtl/hitpath/nbk_matcher_checker.sv
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/review/nbk_review_matcher_tb.sv
