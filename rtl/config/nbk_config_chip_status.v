// Chip-wide trigger, buffer and sync counters with their read multiplexer.
// The clear and the read index are registered here first, so a clear given
// in cycle n acts in cycle n + 1, and a read index given in cycle n samples
// in cycle n + 1 and shows its value on read_data in cycle n + 2.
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
    output wire [31:0] read_data
);

  `include "nbk_defs.vh"

  // Register order from BUF_DROPS on
  localparam integer COUNTERS = 7;
  localparam integer SOURCES = 8;
  localparam integer INDEX_LAST_DELTA = 7;

  wire [COUNTERS-1:0] events = {
    stale_event,
    sync_count_event,
    trig_missed_event,
    trig_busy_event,
    trig_late_event,
    trig_accepted_event,
    buf_drop_event
  };
  wire [NBK_REG_W*SOURCES-1:0] sources;

  reg [SOURCES-1:0] pick_reg;
  reg [NBK_REG_W-1:0] picked;
  reg [NBK_REG_W-1:0] read_data_reg;
  integer source;

  // Read select
  always @(posedge clk) begin
    if (rst) begin
      pick_reg <= {SOURCES{1'b0}};
    end else begin
      pick_reg <= {{(SOURCES - 1) {1'b0}}, 1'b1} << read_index;
    end
  end

  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg clear_reg;

      // One clear flop for each counter. Synthesis would merge the equal
      // flops back into one, so each is kept.
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          clear_reg <= 1'b0;
        end else begin
          clear_reg <= clear;
        end
      end

      nbk_config_counter #(
          .WIDTH(NBK_REG_W)
      ) u_counter (
          .clk      (clk),
          .rst      (rst),
          .clear    (clear_reg),
          .increment(events[counter]),
          .value    (sources[NBK_REG_W*counter+:NBK_REG_W])
      );
    end
  endgenerate

  assign sources[NBK_REG_W*INDEX_LAST_DELTA+:NBK_REG_W] = last_delta;

  // Read multiplexer
  always @* begin
    picked = {NBK_REG_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (pick_reg[source]) begin
        picked = picked | sources[NBK_REG_W*source+:NBK_REG_W];
      end
    end
  end

  always @(posedge clk) begin
    read_data_reg <= picked;
  end

  assign read_data = read_data_reg;

endmodule
