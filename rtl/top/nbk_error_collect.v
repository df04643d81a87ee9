// Error events of every unit, gathered into one report request per class
// for the packet builder. Each class gives the source of its lowest event
// and the exact number of its events in the cycle, registered once. FAILOVER
// is left out because the router builds that report itself.
module nbk_error_collect #(
    parameter integer NUM_CHANNELS = 64
) (
    input wire clk,
    input wire rst,

    // Channels
    input wire [NUM_CHANNELS-1:0] ch_timeout_event,
    input wire [NUM_CHANNELS-1:0] ch_late_done_event,
    input wire [NUM_CHANNELS-1:0] ch_drop_event,
    input wire [NUM_CHANNELS-1:0] ch_run_saturated_event,

    // Hit buffer and matcher
    input wire buf_drop_event,
    input wire buf_run_saturated_event,
    input wire stale_event,
    input wire trig_late_event,
    input wire trig_busy_event,
    input wire trig_missed_event,

    // Ports
    input wire [3:0] crc_error_event,
    input wire [3:0] field_error_event,
    input wire [3:0] code_error_event,
    input wire [3:0] disp_error_event,
    input wire [3:0] hop_kill_event,
    input wire [3:0] lock_lost_event,
    input wire [3:0] fifo_overflow_event,
    input wire [3:0] prbs_error_event,
    input wire [3:0] abort_event,

    // To the packet builder
    output wire [ 15:0] err_valid,
    output wire [ 95:0] err_source,
    output wire [111:0] err_count
);

  `include "nbk_defs.vh"

  localparam integer CLASSES = NBK_NUM_ERR_CLASSES;
  localparam integer SOURCE_W = NBK_ERR_SOURCE_W;
  localparam integer COUNT_W = NBK_ERR_EVENT_W;
  localparam integer INDEX_W = 8;
  localparam [SOURCE_W-1:0] BUFFER_SOURCE = {SOURCE_W{1'b1}};
  localparam [SOURCE_W-1:0] NO_SOURCE = {SOURCE_W{1'b0}};

  wire [         CLASSES-1:0] class_any;
  wire [         INDEX_W-1:0] class_first [0:CLASSES-1];
  wire [         COUNT_W-1:0] class_count [0:CLASSES-1];
  wire [        SOURCE_W-1:0] class_source[0:CLASSES-1];
  reg  [         CLASSES-1:0] valid_reg;
  reg  [CLASSES*SOURCE_W-1:0] source_reg;
  reg  [ CLASSES*COUNT_W-1:0] count_reg;

  // Channel classes
  nbk_error_source #(
      .WIDTH  (NUM_CHANNELS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_conv_timeout (
      .events(ch_timeout_event),
      .any   (class_any[NBK_ERR_CONV_TIMEOUT]),
      .first (class_first[NBK_ERR_CONV_TIMEOUT]),
      .count (class_count[NBK_ERR_CONV_TIMEOUT])
  );

  nbk_error_source #(
      .WIDTH  (NUM_CHANNELS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_late_done (
      .events(ch_late_done_event),
      .any   (class_any[NBK_ERR_LATE_DONE]),
      .first (class_first[NBK_ERR_LATE_DONE]),
      .count (class_count[NBK_ERR_LATE_DONE])
  );

  nbk_error_source #(
      .WIDTH  (NUM_CHANNELS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_channel_drop (
      .events(ch_drop_event),
      .any   (class_any[NBK_ERR_CHANNEL_DROP]),
      .first (class_first[NBK_ERR_CHANNEL_DROP]),
      .count (class_count[NBK_ERR_CHANNEL_DROP])
  );

  // The hit buffer's run is the last event, so a channel run names itself
  nbk_error_source #(
      .WIDTH  (NUM_CHANNELS + 1),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_run_saturated (
      .events({buf_run_saturated_event, ch_run_saturated_event}),
      .any   (class_any[NBK_ERR_RUN_SATURATED]),
      .first (class_first[NBK_ERR_RUN_SATURATED]),
      .count (class_count[NBK_ERR_RUN_SATURATED])
  );

  // Classes without a source
  nbk_error_source #(
      .WIDTH  (1),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_buffer_drop (
      .events(buf_drop_event),
      .any   (class_any[NBK_ERR_BUFFER_DROP]),
      .first (class_first[NBK_ERR_BUFFER_DROP]),
      .count (class_count[NBK_ERR_BUFFER_DROP])
  );

  nbk_error_source #(
      .WIDTH  (1),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_stale_epoch (
      .events(stale_event),
      .any   (class_any[NBK_ERR_STALE_EPOCH]),
      .first (class_first[NBK_ERR_STALE_EPOCH]),
      .count (class_count[NBK_ERR_STALE_EPOCH])
  );

  nbk_error_source #(
      .WIDTH  (3),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_trigger (
      .events({trig_missed_event, trig_busy_event, trig_late_event}),
      .any   (class_any[NBK_ERR_TRIGGER]),
      .first (class_first[NBK_ERR_TRIGGER]),
      .count (class_count[NBK_ERR_TRIGGER])
  );

  // Port classes
  nbk_error_source #(
      .WIDTH  (NBK_NUM_PORTS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_packet_crc (
      .events(crc_error_event),
      .any   (class_any[NBK_ERR_PACKET_CRC]),
      .first (class_first[NBK_ERR_PACKET_CRC]),
      .count (class_count[NBK_ERR_PACKET_CRC])
  );

  nbk_error_source #(
      .WIDTH  (NBK_NUM_PORTS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_field_crc (
      .events(field_error_event),
      .any   (class_any[NBK_ERR_FIELD_CRC]),
      .first (class_first[NBK_ERR_FIELD_CRC]),
      .count (class_count[NBK_ERR_FIELD_CRC])
  );

  // Code and disparity errors share a class, the index keeps the port
  nbk_error_source #(
      .WIDTH  (2 * NBK_NUM_PORTS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_code (
      .events({disp_error_event, code_error_event}),
      .any   (class_any[NBK_ERR_CODE]),
      .first (class_first[NBK_ERR_CODE]),
      .count (class_count[NBK_ERR_CODE])
  );

  nbk_error_source #(
      .WIDTH  (NBK_NUM_PORTS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_hop_kill (
      .events(hop_kill_event),
      .any   (class_any[NBK_ERR_HOP_KILL]),
      .first (class_first[NBK_ERR_HOP_KILL]),
      .count (class_count[NBK_ERR_HOP_KILL])
  );

  nbk_error_source #(
      .WIDTH  (NBK_NUM_PORTS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_lock_lost (
      .events(lock_lost_event),
      .any   (class_any[NBK_ERR_LOCK_LOST]),
      .first (class_first[NBK_ERR_LOCK_LOST]),
      .count (class_count[NBK_ERR_LOCK_LOST])
  );

  nbk_error_source #(
      .WIDTH  (NBK_NUM_PORTS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_fifo_overflow (
      .events(fifo_overflow_event),
      .any   (class_any[NBK_ERR_FIFO_OVERFLOW]),
      .first (class_first[NBK_ERR_FIFO_OVERFLOW]),
      .count (class_count[NBK_ERR_FIFO_OVERFLOW])
  );

  nbk_error_source #(
      .WIDTH  (NBK_NUM_PORTS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_prbs (
      .events(prbs_error_event),
      .any   (class_any[NBK_ERR_PRBS]),
      .first (class_first[NBK_ERR_PRBS]),
      .count (class_count[NBK_ERR_PRBS])
  );

  nbk_error_source #(
      .WIDTH  (NBK_NUM_PORTS),
      .INDEX_W(INDEX_W),
      .COUNT_W(COUNT_W)
  ) u_packet_abort (
      .events(abort_event),
      .any   (class_any[NBK_ERR_PACKET_ABORT]),
      .first (class_first[NBK_ERR_PACKET_ABORT]),
      .count (class_count[NBK_ERR_PACKET_ABORT])
  );

  // FAILOVER comes from the router
  assign class_any[NBK_ERR_FAILOVER] = 1'b0;
  assign class_first[NBK_ERR_FAILOVER] = {INDEX_W{1'b0}};
  assign class_count[NBK_ERR_FAILOVER] = {COUNT_W{1'b0}};

  // Sources
  assign class_source[NBK_ERR_CONV_TIMEOUT] = class_first[NBK_ERR_CONV_TIMEOUT][SOURCE_W-1:0];
  assign class_source[NBK_ERR_LATE_DONE] = class_first[NBK_ERR_LATE_DONE][SOURCE_W-1:0];
  assign class_source[NBK_ERR_CHANNEL_DROP] = class_first[NBK_ERR_CHANNEL_DROP][SOURCE_W-1:0];
  assign class_source[NBK_ERR_BUFFER_DROP] = NO_SOURCE;
  assign class_source[NBK_ERR_PACKET_CRC] = {
    {(SOURCE_W - NBK_PORT_W) {1'b0}}, class_first[NBK_ERR_PACKET_CRC][NBK_PORT_W-1:0]
  };
  assign class_source[NBK_ERR_FIELD_CRC] = {
    {(SOURCE_W - NBK_PORT_W) {1'b0}}, class_first[NBK_ERR_FIELD_CRC][NBK_PORT_W-1:0]
  };
  assign class_source[NBK_ERR_CODE] = {
    {(SOURCE_W - NBK_PORT_W) {1'b0}}, class_first[NBK_ERR_CODE][NBK_PORT_W-1:0]
  };
  assign class_source[NBK_ERR_HOP_KILL] = {
    {(SOURCE_W - NBK_PORT_W) {1'b0}}, class_first[NBK_ERR_HOP_KILL][NBK_PORT_W-1:0]
  };
  assign class_source[NBK_ERR_LOCK_LOST] = {
    {(SOURCE_W - NBK_PORT_W) {1'b0}}, class_first[NBK_ERR_LOCK_LOST][NBK_PORT_W-1:0]
  };
  assign class_source[NBK_ERR_FAILOVER] = NO_SOURCE;
  assign class_source[NBK_ERR_FIFO_OVERFLOW] = {
    {(SOURCE_W - NBK_PORT_W) {1'b0}}, class_first[NBK_ERR_FIFO_OVERFLOW][NBK_PORT_W-1:0]
  };
  assign class_source[NBK_ERR_STALE_EPOCH] = NO_SOURCE;
  assign class_source[NBK_ERR_RUN_SATURATED] =
      (class_first[NBK_ERR_RUN_SATURATED] == NUM_CHANNELS[INDEX_W-1:0]) ? BUFFER_SOURCE :
      class_first[NBK_ERR_RUN_SATURATED][SOURCE_W-1:0];
  assign class_source[NBK_ERR_PRBS] = {
    {(SOURCE_W - NBK_PORT_W) {1'b0}}, class_first[NBK_ERR_PRBS][NBK_PORT_W-1:0]
  };
  assign class_source[NBK_ERR_PACKET_ABORT] = {
    {(SOURCE_W - NBK_PORT_W) {1'b0}}, class_first[NBK_ERR_PACKET_ABORT][NBK_PORT_W-1:0]
  };
  assign class_source[NBK_ERR_TRIGGER] = NO_SOURCE;

  // Registered requests
  integer class_index;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg  <= {CLASSES{1'b0}};
      source_reg <= {(CLASSES * SOURCE_W) {1'b0}};
      count_reg  <= {(CLASSES * COUNT_W) {1'b0}};
    end else begin
      valid_reg <= class_any;
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        source_reg[class_index*SOURCE_W+:SOURCE_W] <= class_source[class_index];
        count_reg[class_index*COUNT_W+:COUNT_W]    <= class_count[class_index];
      end
    end
  end

  assign err_valid  = valid_reg;
  assign err_source = source_reg;
  assign err_count  = count_reg;

endmodule
