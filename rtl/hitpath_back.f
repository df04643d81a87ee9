+incdir+rtl/include
rtl/hitpath/nbk_hit_buffer.v
rtl/hitpath/nbk_matcher_oldest.v
rtl/hitpath/nbk_matcher_epochs.v
rtl/hitpath/nbk_matcher_table.v
rtl/hitpath/nbk_matcher_summary.v
rtl/hitpath/nbk_matcher.v
