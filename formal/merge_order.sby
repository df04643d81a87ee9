# Time-order merge, 16 channels in two groups with two live channels each:
# output order. Tile time reduced to 10 bits and HORIZON to 4 bits. Nothing
# leaves the merge before step 7, so depth 11 sees four records.
[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang --std 1800-2017 -G NUM_CHANNELS=16 -G LIVE=16'h0303 --top merge_order_formal \
  nbk_fifo.v nbk_merge_select.v nbk_merge_min.v nbk_merge_group.v nbk_merge.v merge_order_formal.sv
prep -top merge_order_formal

[files]
nbk_defs.vh build/formal/include/nbk_defs_merge.vh
rtl/common/nbk_fifo.v
rtl/hitpath/nbk_merge_select.v
rtl/hitpath/nbk_merge_min.v
rtl/hitpath/nbk_merge_group.v
rtl/hitpath/nbk_merge.v
formal/merge_order_formal.sv
