// Functional cover points of the whole chip

// Packet types, error classes and sample indices of the packets a chip
// makes itself. They leave its transmitters with hop count 0, while every
// packet it forwards has been counted up. Commands are never made by a chip,
// so the command bin counts the commands it forwards.
module nbk_chip_packet_cover (
    input logic        clk,
    input logic        rst,
    input logic        valid,
    input logic        ready,
    input logic [63:0] data,
    input logic [ 1:0] kind
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  wire [2:0] subtype = data[51:49];
  wire own = data[63:59] == 5'd0;
  wire command = kind == 2'd0 && subtype == 3'd6;
  wire report = kind == 2'd0 && subtype == 3'd5;

  // Kind, control subtype, and for a drop run whether the hit buffer or a
  // channel made it
  logic [3:0] packet_type;
  always_comb begin
    case (kind)
      2'd1: packet_type = 4'd0;
      2'd2: packet_type = 4'd1;
      default: begin
        packet_type = {1'b0, subtype} + 4'd2;
        if (subtype == 3'd3 && data[14]) packet_type = 4'd10;
      end
    endcase
  end

  // Our simulator (5.052) evaluates coverpoints with the values after the
  // clock edge, so a packet sampled at the edge it is taken would be
  // counted as whatever follows it. We hold the packet's fields in
  // registers at the edge and sample them at the falling edge. The fields go
  // in as arguments of sample(), because a covergroup that reads its
  // module's variables reads those of one port of one chip for all of them.
  logic       type_taken;
  logic       class_taken;
  logic       index_taken;
  logic [3:0] packet_type_reg;
  logic [3:0] error_class;
  logic [1:0] sample_index;
  initial type_taken = 1'b0;
  initial class_taken = 1'b0;
  initial index_taken = 1'b0;

  always @(posedge clk) begin
    type_taken      <= active && valid && ready && (own || command);
    class_taken     <= active && valid && ready && own && report;
    index_taken     <= active && valid && ready && own && kind != 2'd0;
    packet_type_reg <= packet_type;
    error_class     <= data[48:45];
    sample_index    <= data[13:12];
  end

  covergroup cg_packet_type with function sample (logic [3:0] value);
    packet: coverpoint value {
      bins hit = {0};
      bins tagged_hit = {1};
      bins time_marker = {2};
      bins sync_marker = {3};
      bins trigger_summary = {4};
      bins channel_drop_run = {5};
      bins register_reply = {6};
      bins error_report = {7};
      bins command = {8};
      bins flush_marker = {9};
      bins buffer_drop_run = {10};
    }
  endgroup

  covergroup cg_error_class with function sample (logic [3:0] value);
    class_code: coverpoint value {
      bins conv_timeout = {0};
      bins late_done = {1};
      bins channel_drop = {2};
      bins buffer_drop = {3};
      bins packet_crc = {4};
      bins field_crc = {5};
      bins code = {6};
      bins hop_kill = {7};
      bins lock_lost = {8};
      bins failover = {9};
      bins fifo_overflow = {10};
      bins stale_epoch = {11};
      bins run_saturated = {12};
      bins prbs = {13};
      bins packet_abort = {14};
      bins trigger = {15};
    }
  endgroup

  covergroup cg_sample_index with function sample (logic [1:0] value);
    index: coverpoint value {
      bins first = {0}; bins second = {1}; bins third = {2}; bins fourth = {3};
    }
  endgroup

  cg_packet_type  packet_types = new;
  cg_error_class  error_classes = new;
  cg_sample_index sample_indices = new;

  always @(negedge clk) begin
    if (type_taken) packet_types.sample(packet_type_reg);
    if (class_taken) error_classes.sample(error_class);
    if (index_taken) sample_indices.sample(sample_index);
  end

endmodule

// Route changes and failovers with traffic in flight, syncs with hits still
// in the chip, and the packets the chip sends
module nbk_chip_cover #(
    parameter int NUM_CHANNELS = 64
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    upstream_change,
    input logic                    failover_event,
    input logic [             1:0] upstream_old,
    input logic [             3:0] tx_packet_open,
    input logic [            15:0] fifo_level,
    input logic                    local_valid,
    input logic                    local_held,
    input logic                    sync_load,
    input logic [NUM_CHANNELS-1:0] head_valid,
    input logic [            11:0] buffer_level,
    input logic [             3:0] tx_pkt_valid,
    input logic [             3:0] tx_pkt_ready,
    input logic [           255:0] tx_pkt_data,
    input logic [             7:0] tx_pkt_kind
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  wire route_change = upstream_change && !failover_event;
  wire old_line_busy = tx_packet_open[upstream_old];

  // Packets in the router that will leave on the new upstream port. The
  // packet builder offers a packet only in the cycle the router takes it, so
  // a waiting local packet is seen in the router's local register.
  wire backlog = local_valid || local_held || (fifo_level != 16'd0);

  c_route_change_old_line_busy :
  cover property (@(posedge clk) disable iff (!active) route_change && old_line_busy);

  c_route_change_with_backlog :
  cover property (@(posedge clk) disable iff (!active) route_change && backlog);

  c_route_change_in_flight :
  cover property (@(posedge clk) disable iff (!active) route_change && old_line_busy && backlog);

  c_failover_old_line_busy :
  cover property (@(posedge clk) disable iff (!active) failover_event && old_line_busy);

  c_failover_with_backlog :
  cover property (@(posedge clk) disable iff (!active) failover_event && backlog);

  c_failover_in_flight :
  cover property (@(posedge clk) disable iff (!active) failover_event && old_line_busy && backlog);

  c_sync_with_channel_hits :
  cover property (@(posedge clk) disable iff (!active) sync_load && (head_valid != '0));

  c_sync_with_buffered_hits :
  cover property (@(posedge clk) disable iff (!active) sync_load && buffer_level != 12'd0);

  for (genvar port = 0; port < 4; port++) begin : g_port
    nbk_chip_packet_cover u_packet_cover (
        .clk  (clk),
        .rst  (rst),
        .valid(tx_pkt_valid[port]),
        .ready(tx_pkt_ready[port]),
        .data (tx_pkt_data[port*64+:64]),
        .kind (tx_pkt_kind[port*2+:2])
    );
  end

endmodule

bind nbk_chip nbk_chip_cover #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_chip_cover (
    .clk            (clk),
    .rst            (rst),
    .upstream_change(upstream_change),
    .failover_event (failover_event),
    .upstream_old   (upstream_old),
    .tx_packet_open ({
      g_port[3].u_link_tx.packet_open_reg,
      g_port[2].u_link_tx.packet_open_reg,
      g_port[1].u_link_tx.packet_open_reg,
      g_port[0].u_link_tx.packet_open_reg
    }),
    .fifo_level     (fifo_level),
    .local_valid    (local_valid),
    .local_held     (u_router.local_valid_reg),
    .sync_load      (sync_load),
    .head_valid     (head_valid),
    .buffer_level   (buffer_level),
    .tx_pkt_valid   (tx_pkt_valid),
    .tx_pkt_ready   (tx_pkt_ready),
    .tx_pkt_data    (tx_pkt_data),
    .tx_pkt_kind    (tx_pkt_kind)
);
