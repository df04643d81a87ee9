+incdir+rtl/include
-f rtl/common.f
-f rtl/link.f
-f rtl/router.f
-f rtl/hitpath_front.f
-f rtl/hitpath_back.f
-f rtl/timing.f
-f rtl/config.f
rtl/top/nbk_error_source.v
rtl/top/nbk_error_collect.v
rtl/top/nbk_channel_array.v
rtl/top/nbk_chip.v
