# Trigger matcher: every hit leaves at most once, in order, and exactly once
# in streaming and combined modes. Widths reduced to an 18-bit tile time.
[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang --std 1800-2017 --top matcher_once_formal \
  nbk_fifo.v nbk_matcher_epochs.v nbk_matcher_oldest.v nbk_matcher_summary.v \
  nbk_matcher_table.v nbk_matcher.v matcher_once_formal.sv
prep -top matcher_once_formal

[files]
nbk_defs.vh build/formal/include/nbk_defs_matcher.vh
rtl/common/nbk_fifo.v
rtl/hitpath/nbk_matcher_epochs.v
rtl/hitpath/nbk_matcher_oldest.v
rtl/hitpath/nbk_matcher_summary.v
rtl/hitpath/nbk_matcher_table.v
rtl/hitpath/nbk_matcher.v
formal/matcher_once_formal.sv
