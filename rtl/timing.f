+incdir+rtl/include
rtl/timing/nbk_timing_filter.v
rtl/timing/nbk_timing_port.v
rtl/timing/nbk_timing.v
