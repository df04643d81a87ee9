// Per-channel hit, drop, timeout and late-done counters, read one channel
// at a time through the channel select. These counters are 16 bits wide and
// saturate at FFFF to save area, the read value is zero-extended.
module nbk_config_channel_status (
    input  wire        clk,
    input  wire        rst,
    input  wire        clear,
    input  wire [63:0] ch_hit_event,
    input  wire [63:0] ch_drop_event,
    input  wire [63:0] ch_timeout_event,
    input  wire [63:0] ch_late_done_event,
    input  wire [ 5:0] channel_select,
    input  wire [ 1:0] read_index,
    output reg  [31:0] read_data
);

  `include "nbk_defs.vh"

  localparam integer COUNT_W = 16;
  localparam [1:0] INDEX_HITS = 2'd0;
  localparam [1:0] INDEX_DROPS = 2'd1;
  localparam [1:0] INDEX_TIMEOUTS = 2'd2;
  localparam [1:0] INDEX_LATE_DONE = 2'd3;

  wire [COUNT_W-1:0] hit_count      [0:NBK_NUM_CHANNELS-1];
  wire [COUNT_W-1:0] drop_count     [0:NBK_NUM_CHANNELS-1];
  wire [COUNT_W-1:0] timeout_count  [0:NBK_NUM_CHANNELS-1];
  wire [COUNT_W-1:0] late_done_count[0:NBK_NUM_CHANNELS-1];

  genvar channel;
  generate
    for (channel = 0; channel < NBK_NUM_CHANNELS; channel = channel + 1) begin : g_channel
      nbk_config_counter #(
          .WIDTH(COUNT_W)
      ) u_hits (
          .clk      (clk),
          .rst      (rst),
          .clear    (clear),
          .increment(ch_hit_event[channel]),
          .value    (hit_count[channel])
      );

      nbk_config_counter #(
          .WIDTH(COUNT_W)
      ) u_drops (
          .clk      (clk),
          .rst      (rst),
          .clear    (clear),
          .increment(ch_drop_event[channel]),
          .value    (drop_count[channel])
      );

      nbk_config_counter #(
          .WIDTH(COUNT_W)
      ) u_timeouts (
          .clk      (clk),
          .rst      (rst),
          .clear    (clear),
          .increment(ch_timeout_event[channel]),
          .value    (timeout_count[channel])
      );

      nbk_config_counter #(
          .WIDTH(COUNT_W)
      ) u_late_done (
          .clk      (clk),
          .rst      (rst),
          .clear    (clear),
          .increment(ch_late_done_event[channel]),
          .value    (late_done_count[channel])
      );
    end
  endgenerate

  // Read multiplexer
  always @* begin
    read_data = {NBK_REG_W{1'b0}};
    case (read_index)
      INDEX_HITS:      read_data[COUNT_W-1:0] = hit_count[channel_select];
      INDEX_DROPS:     read_data[COUNT_W-1:0] = drop_count[channel_select];
      INDEX_TIMEOUTS:  read_data[COUNT_W-1:0] = timeout_count[channel_select];
      INDEX_LATE_DONE: read_data[COUNT_W-1:0] = late_done_count[channel_select];
      default:         read_data = {NBK_REG_W{1'b0}};
    endcase
  end

endmodule
