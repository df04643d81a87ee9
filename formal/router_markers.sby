# Router port with loss markers: no marker goes into a full data FIFO, the
# FIFO is never written without room and a count is added only to a stored,
# unread marker, with every input free. Data FIFO of 4 packets.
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
faults: depth 12

[engines]
proof: smtbmc yices
cover: btor btormc
faults: smtbmc yices

[script]
proof: read_slang --std 1800-2017 --top router_markers_formal \
cover: read_slang --std 1800-2017 -D COVER --top router_markers_formal \
faults: read_slang --std 1800-2017 --top router_markers_formal \
  nbk_fifo.v nbk_crc8.v nbk_router_data_fifo.v nbk_router_port.v router_markers_formal.sv
prep -top router_markers_formal
cover: memory_map

[files]
nbk_defs.vh build/formal/include/nbk_defs_router.vh
rtl/common/nbk_fifo.v
rtl/common/nbk_crc8.v
rtl/router/nbk_router_data_fifo.v
rtl/router/nbk_router_port.v
formal/router_markers_formal.sv
