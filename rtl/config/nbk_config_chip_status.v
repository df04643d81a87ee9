// Chip-wide trigger, buffer and sync counters with their read multiplexer
module nbk_config_chip_status (
    input  wire        clk,
    input  wire        rst,
    input  wire        clear,
    input  wire        buf_drop_event,
    input  wire        trig_accepted_event,
    input  wire        trig_late_event,
    input  wire        trig_busy_event,
    input  wire        trig_missed_event,
    input  wire        sync_count_event,
    input  wire        stale_event,
    input  wire [31:0] last_delta,
    input  wire [ 2:0] read_index,
    output reg  [31:0] read_data
);

  `include "nbk_defs.vh"

  // Register order from BUF_DROPS on
  localparam integer COUNTERS = 7;
  localparam [2:0] INDEX_LAST_DELTA = 3'd7;

  wire [COUNTERS-1:0] events = {
    stale_event,
    sync_count_event,
    trig_missed_event,
    trig_busy_event,
    trig_late_event,
    trig_accepted_event,
    buf_drop_event
  };
  wire [NBK_REG_W-1:0] count[0:COUNTERS-1];

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      nbk_config_counter #(
          .WIDTH(NBK_REG_W)
      ) u_counter (
          .clk      (clk),
          .rst      (rst),
          .clear    (clear),
          .increment(events[counter]),
          .value    (count[counter])
      );
    end
  endgenerate

  // Read multiplexer
  always @* begin
    if (read_index == INDEX_LAST_DELTA) begin
      read_data = last_delta;
    end else begin
      read_data = count[read_index];
    end
  end

endmodule
