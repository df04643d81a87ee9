-f rtl/common.f
rtl/hitpath/nbk_fine_sampler.v
rtl/hitpath/nbk_fine_sampler_checker.sv
+incdir+dv/common
dv/common/nbk_tb_pkg.sv
dv/common/nbk_tb_watchdog.sv
dv/common/nbk_dll_model.sv
dv/fine_sampler/nbk_fine_sampler_tb.sv
