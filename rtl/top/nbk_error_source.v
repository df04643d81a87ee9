// Events of one error class in one cycle: whether any fired, the index of
// the lowest one and how many fired. Both are balanced trees over the
// events, kept in heap order (node n has the children 2n + 1 and 2n + 2, the
// leaves follow the last inner node). COUNT_W must hold WIDTH, because the
// count is not saturated.
module nbk_error_source #(
    parameter integer WIDTH   = 64,
    parameter integer INDEX_W = 7,
    parameter integer COUNT_W = 3
) (
    input  wire [  WIDTH-1:0] events,
    output wire               any,
    output wire [INDEX_W-1:0] first,
    output wire [COUNT_W-1:0] count
);

  localparam integer LEAVES = (WIDTH > 1) ? (1 << $clog2(WIDTH)) : 2;
  localparam integer INNER = LEAVES - 1;
  localparam integer TREE_W = $clog2(LEAVES + 1);
  localparam integer SUM_W = (TREE_W > COUNT_W) ? TREE_W : COUNT_W;

  wire [  SUM_W-1:0] node_sum  [0:INNER+LEAVES-1];
  wire               node_any  [0:INNER+LEAVES-1];
  wire [INDEX_W-1:0] node_first[0:INNER+LEAVES-1];

  genvar node;
  generate
    for (node = 0; node < LEAVES; node = node + 1) begin : g_leaf
      if (node < WIDTH) begin : g_event
        assign node_any[INNER+node] = events[node];
      end else begin : g_pad
        assign node_any[INNER+node] = 1'b0;
      end
      assign node_sum[INNER+node] = {{(SUM_W - 1) {1'b0}}, node_any[INNER+node]};
      localparam [31:0] LEAF_INDEX = node;
      assign node_first[INNER+node] = LEAF_INDEX[INDEX_W-1:0];
    end

    for (node = 0; node < INNER; node = node + 1) begin : g_inner
      assign node_sum[node]   = node_sum[2*node+1] + node_sum[2*node+2];
      assign node_any[node]   = node_any[2*node+1] || node_any[2*node+2];
      assign node_first[node] = node_any[2*node+1] ? node_first[2*node+1] : node_first[2*node+2];
    end
  endgenerate

  assign any   = node_any[0];
  assign first = node_first[0];
  assign count = node_sum[0][COUNT_W-1:0];

endmodule
