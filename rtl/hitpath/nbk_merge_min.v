// Oldest of N (epoch, stamp) pairs by a binary tree of wrap-aware compares
module nbk_merge_min (
    epoch,
    in_valid,
    in_epoch,
    in_stamp,
    out_valid,
    out_epoch,
    out_stamp
);

  parameter integer COUNT = 8;

  // Most shared constants go unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LEVELS = (COUNT > 1) ? $clog2(COUNT) : 1;
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer NODE_W = 1 + NBK_EPOCH_W + NBK_TIME_W;

  input wire [NBK_EPOCH_W-1:0] epoch;
  input wire [COUNT-1:0] in_valid;
  input wire [COUNT*NBK_EPOCH_W-1:0] in_epoch;
  input wire [COUNT*NBK_TIME_W-1:0] in_stamp;
  output wire out_valid;
  output wire [NBK_EPOCH_W-1:0] out_epoch;
  output wire [NBK_TIME_W-1:0] out_stamp;

  // Node {valid, epoch, stamp}: the older valid child, the left one on a tie
  function automatic [NODE_W-1:0] pick;
    input [NBK_EPOCH_W-1:0] current;
    input [NODE_W-1:0] left;
    input [NODE_W-1:0] right;
    reg [NBK_EPOCH_W-1:0] left_age;
    reg [NBK_EPOCH_W-1:0] right_age;
    reg [ NBK_TIME_W-1:0] difference;
    reg                   right_older;
    begin
      left_age   = current - left[NBK_TIME_W+:NBK_EPOCH_W];
      right_age  = current - right[NBK_TIME_W+:NBK_EPOCH_W];
      difference = right[NBK_TIME_W-1:0] - left[NBK_TIME_W-1:0];
      if (left_age != right_age) begin
        right_older = (right_age > left_age);
      end else begin
        right_older = difference[NBK_TIME_W-1];
      end
      if (!left[NODE_W-1] || (right[NODE_W-1] && right_older)) begin
        pick = right;
      end else begin
        pick = left;
      end
    end
  endfunction

  genvar level;
  genvar node;

  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [(LEAVES>>level)*NODE_W-1:0] nodes;
      for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
        if (level == 0) begin : g_leaf
          if (node < COUNT) begin : g_input
            assign nodes[node*NODE_W+:NODE_W] = {
              in_valid[node],
              in_epoch[node*NBK_EPOCH_W+:NBK_EPOCH_W],
              in_stamp[node*NBK_TIME_W+:NBK_TIME_W]
            };
          end else begin : g_pad
            assign nodes[node*NODE_W+:NODE_W] = {NODE_W{1'b0}};
          end
        end else begin : g_inner
          assign nodes[node*NODE_W+:NODE_W] = pick(
              epoch,
              g_level[level-1].nodes[(2*node)*NODE_W+:NODE_W],
              g_level[level-1].nodes[(2*node+1)*NODE_W+:NODE_W]
          );
        end
      end
    end
  endgenerate

  assign {out_valid, out_epoch, out_stamp} = g_level[LEVELS].nodes[NODE_W-1:0];

endmodule
