// First-copy filter for one kind of numbered field group (SYNC or TRIG). A
// report is new when its number is 1 to 63 ahead of the last one taken, or
// when nothing has been taken since reset. Of the new reports in one cycle
// the lowest-numbered port is taken, and its number, age and arrival are held
// until the next one.
module nbk_timing_filter (
    clk,
    rst,
    kg_valid,
    kg_type,
    kg_id,
    kg_arrival,
    kg_age,
    failover_mask,
    accept,
    accept_id,
    accept_age,
    accept_arrival
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  parameter [NBK_KGROUP_W-1:0] KIND = NBK_KGROUP_SYNC;

  input wire clk;
  input wire rst;

  input wire [NBK_NUM_PORTS-1:0] kg_valid;
  input wire [NBK_NUM_PORTS*NBK_KGROUP_W-1:0] kg_type;
  input wire [NBK_NUM_PORTS*NBK_FIELD_ID_W-1:0] kg_id;
  input wire [NBK_NUM_PORTS*NBK_RES_W-1:0] kg_arrival;
  input wire [NBK_NUM_PORTS*NBK_FIELD_VALUE_W-1:0] kg_age;
  input wire [NBK_NUM_PORTS-1:0] failover_mask;

  output wire accept;
  output wire [NBK_FIELD_ID_W-1:0] accept_id;
  output wire [NBK_FIELD_VALUE_W-1:0] accept_age;
  output wire [NBK_RES_W-1:0] accept_arrival;

  localparam integer ID_W = NBK_FIELD_ID_W;
  localparam integer WINDOW_BIT = $clog2(NBK_TRIG_DUP_WINDOW);

  reg                             accept_reg;
  reg     [             ID_W-1:0] last_reg;
  reg                             seen_reg;
  reg     [NBK_FIELD_VALUE_W-1:0] age_reg;
  reg     [        NBK_RES_W-1:0] arrival_reg;

  reg     [    NBK_NUM_PORTS-1:0] fresh;
  reg     [             ID_W-1:0] ahead;
  reg                             pick_valid;
  reg     [             ID_W-1:0] pick_id;
  reg     [NBK_FIELD_VALUE_W-1:0] pick_age;
  reg     [        NBK_RES_W-1:0] pick_arrival;
  integer                         candidate;
  integer                         p;

  // New reports of our kind
  always @* begin
    for (candidate = 0; candidate < NBK_NUM_PORTS; candidate = candidate + 1) begin
      ahead = kg_id[candidate*ID_W+:ID_W] - last_reg;
      fresh[candidate] = kg_valid[candidate] && failover_mask[candidate] &&
          (kg_type[candidate*NBK_KGROUP_W+:NBK_KGROUP_W] == KIND) &&
          (!seen_reg || ((ahead != {ID_W{1'b0}}) && !ahead[WINDOW_BIT]));
    end
  end

  // Lowest port first
  always @* begin
    pick_valid   = 1'b0;
    pick_id      = {ID_W{1'b0}};
    pick_age     = {NBK_FIELD_VALUE_W{1'b0}};
    pick_arrival = {NBK_RES_W{1'b0}};
    for (p = NBK_NUM_PORTS - 1; p >= 0; p = p - 1) begin
      if (fresh[p]) begin
        pick_valid   = 1'b1;
        pick_id      = kg_id[p*ID_W+:ID_W];
        pick_age     = kg_age[p*NBK_FIELD_VALUE_W+:NBK_FIELD_VALUE_W];
        pick_arrival = kg_arrival[p*NBK_RES_W+:NBK_RES_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      accept_reg  <= 1'b0;
      seen_reg    <= 1'b0;
      last_reg    <= {ID_W{1'b0}};
      age_reg     <= {NBK_FIELD_VALUE_W{1'b0}};
      arrival_reg <= {NBK_RES_W{1'b0}};
    end else begin
      accept_reg <= pick_valid;
      if (pick_valid) begin
        seen_reg    <= 1'b1;
        last_reg    <= pick_id;
        age_reg     <= pick_age;
        arrival_reg <= pick_arrival;
      end
    end
  end

  assign accept         = accept_reg;
  assign accept_id      = last_reg;
  assign accept_age     = age_reg;
  assign accept_arrival = arrival_reg;

endmodule
