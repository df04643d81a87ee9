# Trigger matcher: two hits of the solver's choice leave at most once each
# and in order, and in streaming and combined modes the second never leaves
# before the first. Tile time of 8 bits, LATENCY of 3 bits, PRE of 3 bits,
# POST of 4 bits, G of 2 cycles, trigger IDs of 6 bits (new within 31),
# drop-run spans of 6 bits, eight trigger slots, an output queue of four
# events and no sync, while the count and the jump sum of dropped sync
# markers on each record are left free. The proof closes by k-induction with
# the harness's invariants, and the faults task checks the same properties
# without them.
[tasks]
proof
cover
faults

[options]
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 16
faults: mode bmc
faults: depth 14

[engines]
proof: smtbmc yices
cover: btor btormc
faults: abc bmc3

[script]
proof: read_slang --std 1800-2017 --top matcher_once_formal \
faults: read_slang --std 1800-2017 -D NO_INVARIANTS --top matcher_once_formal \
cover: read_slang --std 1800-2017 -D COVER -D NO_INVARIANTS --top matcher_once_formal \
  nbk_fifo.v nbk_matcher_epochs.v nbk_matcher_oldest.v nbk_matcher_summary.v \
  nbk_matcher_table.v nbk_matcher.v matcher_once_formal.sv
prep -top matcher_once_formal
cover: memory_map

[files]
nbk_defs.vh build/formal/include/nbk_defs_matcher.vh
rtl/common/nbk_fifo.v
rtl/hitpath/nbk_matcher_epochs.v
rtl/hitpath/nbk_matcher_oldest.v
rtl/hitpath/nbk_matcher_summary.v
rtl/hitpath/nbk_matcher_table.v
rtl/hitpath/nbk_matcher.v
formal/matcher_once_formal.sv
