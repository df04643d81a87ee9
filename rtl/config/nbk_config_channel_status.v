// Per-channel hit, drop, timeout and late-done counters, read one channel
// at a time through the channel select. Only the first NUM_CHANNELS channels
// are built, and the others read 0. These counters are 16 bits wide and
// saturate at FFFF to save area, the read value is zero-extended.
//
// The channels sit in groups of eight, and each group registers its own copy
// of the clear and of the read select, so that the strobes from the
// configuration unit only reach a few flops. A clear given in cycle n acts in
// cycle n + 1. A read select given in cycle n samples the counters in cycle
// n + 1, into one register per group, and the groups are merged on read_data
// in cycle n + 2.
module nbk_config_channel_status #(
    parameter integer NUM_CHANNELS = 64
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        clear,
    // Channels from NUM_CHANNELS on are not built
    // verilator lint_off UNUSEDSIGNAL
    input  wire [63:0] ch_hit_event,
    input  wire [63:0] ch_drop_event,
    input  wire [63:0] ch_timeout_event,
    input  wire [63:0] ch_late_done_event,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [ 5:0] channel_select,
    input  wire [ 1:0] read_index,
    output wire [31:0] read_data
);

  `include "nbk_defs.vh"

  localparam integer COUNT_W = 16;
  localparam integer COUNTERS = 4;
  localparam integer GROUP_SIZE = 8;
  localparam integer GROUP_W = 3;
  localparam integer GROUPS = (NUM_CHANNELS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam integer GROUP_NUMBER_W = NBK_CHANNEL_W - GROUP_W;

  // Counter order in read_index
  localparam integer INDEX_HITS = 0;
  localparam integer INDEX_DROPS = 1;
  localparam integer INDEX_TIMEOUTS = 2;
  localparam integer INDEX_LATE_DONE = 3;

  wire    [COUNT_W*GROUPS-1:0] group_values;
  reg     [       COUNT_W-1:0] merged;
  integer                      group_index;

  genvar group;
  genvar channel;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam [GROUP_NUMBER_W-1:0] GROUP_NUMBER = group;

      // Counter values, counter k of channel c at COUNT_W * (GROUP_SIZE * k + c)
      wire    [COUNT_W*GROUP_SIZE*COUNTERS-1:0] counts;

      reg     [                 GROUP_SIZE-1:0] channel_pick_reg;
      reg     [                   COUNTERS-1:0] counter_pick_reg;
      reg     [                    COUNT_W-1:0] value_reg;
      reg     [                    COUNT_W-1:0] counter_value    [0:COUNTERS-1];
      reg     [                    COUNT_W-1:0] value;
      integer                                   counter;
      integer                                   slot;

      // Group strobes. Every copy is kept, because synthesis would otherwise
      // merge the equal flops of all groups back into one.
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          channel_pick_reg <= {GROUP_SIZE{1'b0}};
          counter_pick_reg <= {COUNTERS{1'b0}};
        end else begin
          channel_pick_reg <= {GROUP_SIZE{1'b0}};
          if (channel_select[NBK_CHANNEL_W-1:GROUP_W] == GROUP_NUMBER) begin
            channel_pick_reg <= {{(GROUP_SIZE - 1) {1'b0}}, 1'b1} << channel_select[GROUP_W-1:0];
          end
          counter_pick_reg <= {{(COUNTERS - 1) {1'b0}}, 1'b1} << read_index;
        end
      end

      for (channel = 0; channel < GROUP_SIZE; channel = channel + 1) begin : g_channel
        localparam integer NUMBER = GROUP_SIZE * group + channel;

        if (NUMBER < NUM_CHANNELS) begin : g_built
          reg clear_reg;

          (* keep *)
          always @(posedge clk) begin
            if (rst) begin
              clear_reg <= 1'b0;
            end else begin
              clear_reg <= clear;
            end
          end

          nbk_config_counter #(
              .WIDTH(COUNT_W)
          ) u_hits (
              .clk      (clk),
              .rst      (rst),
              .clear    (clear_reg),
              .increment(ch_hit_event[NUMBER]),
              .value    (counts[COUNT_W*(GROUP_SIZE*INDEX_HITS+channel)+:COUNT_W])
          );

          nbk_config_counter #(
              .WIDTH(COUNT_W)
          ) u_drops (
              .clk      (clk),
              .rst      (rst),
              .clear    (clear_reg),
              .increment(ch_drop_event[NUMBER]),
              .value    (counts[COUNT_W*(GROUP_SIZE*INDEX_DROPS+channel)+:COUNT_W])
          );

          nbk_config_counter #(
              .WIDTH(COUNT_W)
          ) u_timeouts (
              .clk      (clk),
              .rst      (rst),
              .clear    (clear_reg),
              .increment(ch_timeout_event[NUMBER]),
              .value    (counts[COUNT_W*(GROUP_SIZE*INDEX_TIMEOUTS+channel)+:COUNT_W])
          );

          nbk_config_counter #(
              .WIDTH(COUNT_W)
          ) u_late_done (
              .clk      (clk),
              .rst      (rst),
              .clear    (clear_reg),
              .increment(ch_late_done_event[NUMBER]),
              .value    (counts[COUNT_W*(GROUP_SIZE*INDEX_LATE_DONE+channel)+:COUNT_W])
          );
        end else begin : g_absent
          assign counts[COUNT_W*(GROUP_SIZE*INDEX_HITS+channel)+:COUNT_W]      = {COUNT_W{1'b0}};
          assign counts[COUNT_W*(GROUP_SIZE*INDEX_DROPS+channel)+:COUNT_W]     = {COUNT_W{1'b0}};
          assign counts[COUNT_W*(GROUP_SIZE*INDEX_TIMEOUTS+channel)+:COUNT_W]  = {COUNT_W{1'b0}};
          assign counts[COUNT_W*(GROUP_SIZE*INDEX_LATE_DONE+channel)+:COUNT_W] = {COUNT_W{1'b0}};
        end
      end

      // Channel first, then counter, both one-hot
      always @* begin
        for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
          counter_value[counter] = {COUNT_W{1'b0}};
          for (slot = 0; slot < GROUP_SIZE; slot = slot + 1) begin
            if (channel_pick_reg[slot]) begin
              counter_value[counter] = counter_value[counter] |
                  counts[COUNT_W*(GROUP_SIZE*counter+slot)+:COUNT_W];
            end
          end
        end

        value = {COUNT_W{1'b0}};
        for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
          if (counter_pick_reg[counter]) begin
            value = value | counter_value[counter];
          end
        end
      end

      always @(posedge clk) begin
        value_reg <= value;
      end

      assign group_values[COUNT_W*group+:COUNT_W] = value_reg;
    end
  endgenerate

  // At most one group holds a picked channel
  always @* begin
    merged = {COUNT_W{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      merged = merged | group_values[COUNT_W*group_index+:COUNT_W];
    end
  end

  assign read_data = {{(NBK_REG_W - COUNT_W) {1'b0}}, merged};

endmodule
