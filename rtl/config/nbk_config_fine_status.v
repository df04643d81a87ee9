// Code-density counters FINE_COUNT0 to FINE_COUNT3, counting the fine_event
// pulses by their q for the channel in FINE_SELECT or for every channel.
// Several channels can have an event in one cycle, so each q goes through a
// population count in two registered stages, groups of eight and then their
// sum, before it is added to its 32-bit saturating counter. A read adds the
// two stages to the counter, so it sees every event before its cycle, as a
// read of the other counters does.
module nbk_config_fine_status #(
    parameter integer NUM_CHANNELS = 64
) (
    input  wire         clk,
    input  wire         rst,
    input  wire         clear,
    // Channels from NUM_CHANNELS on are not built
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 63:0] fine_event,
    input  wire [127:0] fine_event_q,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [  5:0] select_channel,
    input  wire         select_all,
    input  wire [  1:0] read_index,
    output wire [ 31:0] read_data
);

  `include "nbk_defs.vh"

  localparam integer COUNTERS = 1 << NBK_FINE_W;
  localparam integer GROUP_SIZE = 8;
  localparam integer GROUP_COUNT_W = 4;
  localparam integer MAX_GROUPS = NBK_NUM_CHANNELS / GROUP_SIZE;
  localparam integer GROUPS = (NUM_CHANNELS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam integer SUM_W = 7;

  // Population counts as adder trees, so that the depth grows with the log
  // of the width
  function automatic [GROUP_COUNT_W-1:0] count_group;
    input [GROUP_SIZE-1:0] bits;
    reg     [1:0] pairs [0:3];
    reg     [2:0] quads [0:1];
    integer       index;
    begin
      for (index = 0; index < 4; index = index + 1) begin
        pairs[index] = {1'b0, bits[2*index]} + {1'b0, bits[2*index+1]};
      end
      for (index = 0; index < 2; index = index + 1) begin
        quads[index] = {1'b0, pairs[2*index]} + {1'b0, pairs[2*index+1]};
      end
      count_group = {1'b0, quads[0]} + {1'b0, quads[1]};
    end
  endfunction

  function automatic [SUM_W-1:0] sum_groups;
    input [GROUP_COUNT_W*MAX_GROUPS-1:0] counts;
    reg     [4:0] pairs [0:3];
    reg     [5:0] quads [0:1];
    integer       index;
    begin
      for (index = 0; index < 4; index = index + 1) begin
        pairs[index] = {1'b0, counts[GROUP_COUNT_W*(2*index)+:GROUP_COUNT_W]} +
            {1'b0, counts[GROUP_COUNT_W*(2*index+1)+:GROUP_COUNT_W]};
      end
      for (index = 0; index < 2; index = index + 1) begin
        quads[index] = {1'b0, pairs[2*index]} + {1'b0, pairs[2*index+1]};
      end
      sum_groups = {1'b0, quads[0]} + {1'b0, quads[1]};
    end
  endfunction

  genvar counter;
  genvar group;
  genvar channel;

  // Channel pick. A FINE_SELECT write executed in cycle x applies to the
  // events from cycle x + 2 on.
  reg     [NUM_CHANNELS-1:0] pick_reg;
  integer                    pick_index;

  always @(posedge clk) begin
    if (rst) begin
      pick_reg <= {NUM_CHANNELS{1'b0}};
    end else begin
      for (pick_index = 0; pick_index < NUM_CHANNELS; pick_index = pick_index + 1) begin
        pick_reg[pick_index] <= select_all || (select_channel == pick_index[5:0]);
      end
    end
  end

  // The clear comes from the command stage, a cycle before the clear is
  // executed in cycle x, and is delayed with the events so that it drops
  // exactly those before cycle x and keeps those from cycle x on.
  reg clear_reg;
  reg clear_group_reg;
  reg clear_sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      clear_reg       <= 1'b0;
      clear_group_reg <= 1'b0;
      clear_sum_reg   <= 1'b0;
    end else begin
      clear_reg       <= clear;
      clear_group_reg <= clear_reg;
      clear_sum_reg   <= clear_group_reg;
    end
  end

  // Read select
  reg     [                         COUNTERS-1:0] read_pick_reg;
  reg     [                        NBK_REG_W-1:0] read_data_reg;
  reg     [                        NBK_REG_W-1:0] picked_count;
  reg     [                            SUM_W-1:0] picked_sum;
  reg     [         GROUP_COUNT_W*MAX_GROUPS-1:0] picked_groups;
  wire    [               NBK_REG_W*COUNTERS-1:0] count_values;
  wire    [                   SUM_W*COUNTERS-1:0] sum_values;
  wire    [GROUP_COUNT_W*MAX_GROUPS*COUNTERS-1:0] group_values;
  integer                                         source;

  always @(posedge clk) begin
    if (rst) begin
      read_pick_reg <= {COUNTERS{1'b0}};
    end else begin
      read_pick_reg <= {{(COUNTERS - 1) {1'b0}}, 1'b1} << read_index;
    end
  end

  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      localparam [NBK_FINE_W-1:0] Q = counter;

      wire [GROUP_COUNT_W*MAX_GROUPS-1:0] group_counts;
      reg [SUM_W-1:0] sum_reg;
      reg [NBK_REG_W-1:0] count_reg;
      wire [NBK_REG_W-1:0] count_base = clear_sum_reg ? {NBK_REG_W{1'b0}} : count_reg;
      wire [NBK_REG_W:0] count_sum = {1'b0, count_base} +
          {{(NBK_REG_W + 1 - SUM_W) {1'b0}}, sum_reg};

      // Events of this q, groups of eight
      for (group = 0; group < MAX_GROUPS; group = group + 1) begin : g_group
        if (group < GROUPS) begin : g_built
          wire [   GROUP_SIZE-1:0] hits;
          reg  [GROUP_COUNT_W-1:0] group_count_reg;

          for (channel = 0; channel < GROUP_SIZE; channel = channel + 1) begin : g_channel
            localparam integer NUMBER = GROUP_SIZE * group + channel;
            if (NUMBER < NUM_CHANNELS) begin : g_hit
              assign hits[channel] = fine_event[NUMBER] && pick_reg[NUMBER] &&
                  (fine_event_q[NBK_FINE_W*NUMBER+:NBK_FINE_W] == Q);
            end else begin : g_none
              assign hits[channel] = 1'b0;
            end
          end

          always @(posedge clk) begin
            if (rst) begin
              group_count_reg <= {GROUP_COUNT_W{1'b0}};
            end else begin
              group_count_reg <= count_group(hits);
            end
          end

          assign group_counts[GROUP_COUNT_W*group+:GROUP_COUNT_W] = group_count_reg;
        end else begin : g_absent
          assign group_counts[GROUP_COUNT_W*group+:GROUP_COUNT_W] = {GROUP_COUNT_W{1'b0}};
        end
      end

      // Sum of the groups, then the counter
      always @(posedge clk) begin
        if (rst) begin
          sum_reg   <= {SUM_W{1'b0}};
          count_reg <= {NBK_REG_W{1'b0}};
        end else begin
          sum_reg   <= sum_groups(group_counts);
          count_reg <= count_sum[NBK_REG_W] ? {NBK_REG_W{1'b1}} : count_sum[NBK_REG_W-1:0];
        end
      end

      assign count_values[NBK_REG_W*counter+:NBK_REG_W] = count_reg;
      assign sum_values[SUM_W*counter+:SUM_W] = sum_reg;
      assign group_values[GROUP_COUNT_W*MAX_GROUPS*counter+:GROUP_COUNT_W*MAX_GROUPS] =
          group_counts;
    end
  endgenerate

  // Read multiplexer. A read executes at least four cycles after a clear,
  // when the clear has reached the counters, so the stages it adds never
  // hold events from before a clear.
  always @* begin
    picked_count  = {NBK_REG_W{1'b0}};
    picked_sum    = {SUM_W{1'b0}};
    picked_groups = {(GROUP_COUNT_W * MAX_GROUPS) {1'b0}};
    for (source = 0; source < COUNTERS; source = source + 1) begin
      if (read_pick_reg[source]) begin
        picked_count = picked_count | count_values[NBK_REG_W*source+:NBK_REG_W];
        picked_sum = picked_sum | sum_values[SUM_W*source+:SUM_W];
        picked_groups = picked_groups |
            group_values[GROUP_COUNT_W*MAX_GROUPS*source+:GROUP_COUNT_W*MAX_GROUPS];
      end
    end
  end

  wire [    SUM_W:0] pending = {1'b0, picked_sum} + {1'b0, sum_groups(picked_groups)};
  wire [NBK_REG_W:0] read_sum = {1'b0, picked_count} + {{(NBK_REG_W - SUM_W) {1'b0}}, pending};

  always @(posedge clk) begin
    read_data_reg <= read_sum[NBK_REG_W] ? {NBK_REG_W{1'b1}} : read_sum[NBK_REG_W-1:0];
  end

  assign read_data = read_data_reg;

endmodule
