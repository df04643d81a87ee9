# Router: exactly-once, in-order delivery per source and progress of FIFO
# heads, under XOFF, route writes, hold and failover. Four ports, data FIFOs
# of 4 packets with XOFF at 2 and XON at 1, command queues as built,
# sequence numbers of 3 bits, weights of at most 2.
[tasks]
proof
cover
faults

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 16
faults: mode bmc
faults: depth 12

[engines]
proof: smtbmc yices
cover: btor btormc
faults: abc bmc3

[script]
proof: read_slang --std 1800-2017 --top router_once_formal \
faults: read_slang --std 1800-2017 -D NO_INVARIANTS --top router_once_formal \
cover: read_slang --std 1800-2017 -D COVER -D NO_INVARIANTS --top router_once_formal \
  nbk_fifo.v nbk_crc8.v nbk_router_data_fifo.v nbk_router_port.v nbk_router_wrr.v nbk_router_command.v \
  nbk_route_ctrl.v nbk_router.v router_once_formal.sv
prep -top router_once_formal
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
formal/router_once_formal.sv
