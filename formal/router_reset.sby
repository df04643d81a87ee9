# Router at soft link resets: nothing goes upstream from the data FIFO of a
# port in reset or out on that port, with every input free
[tasks]
proof
cover
faults

[options]
proof: mode prove
proof: depth 2
cover: mode cover
cover: depth 12
faults: mode bmc
faults: depth 10

[engines]
proof: smtbmc yices
cover: btor btormc
faults: smtbmc yices

[script]
proof: read_slang --std 1800-2017 --top router_reset_formal \
faults: read_slang --std 1800-2017 --top router_reset_formal \
cover: read_slang --std 1800-2017 -D COVER --top router_reset_formal \
  nbk_fifo.v nbk_crc8.v nbk_router_data_fifo.v nbk_router_port.v nbk_router_wrr.v nbk_router_command.v \
  nbk_route_ctrl.v nbk_router.v router_reset_formal.sv
prep -top router_reset_formal
cover: memory_map

[files]
nbk_defs.vh build/formal/include/nbk_defs_router.vh
rtl/common/nbk_fifo.v
rtl/common/nbk_crc8.v
rtl/router/nbk_router_data_fifo.v
rtl/router/nbk_router_port.v
rtl/router/nbk_router_wrr.v
rtl/router/nbk_router_command.v
rtl/router/nbk_route_ctrl.v
rtl/router/nbk_router.v
formal/router_reset_formal.sv
