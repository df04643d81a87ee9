+incdir+rtl/include
rtl/hitpath/nbk_fine_sampler.v
rtl/hitpath/nbk_channel.v
rtl/hitpath/nbk_merge_select.v
rtl/hitpath/nbk_merge_min.v
rtl/hitpath/nbk_merge_group.v
rtl/hitpath/nbk_merge.v
