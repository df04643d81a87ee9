// One merge group: the oldest releasable head of its channels moves into a
// two-entry queue in the cycle it is chosen. A head is releasable once the
// horizon threshold of its epoch's own time base is newer than its stamp, or
// once its epoch is final. The group also registers the oldest of its heads
// and its queue head for the low-water mark.
module nbk_merge_group (
    clk,
    rst,
    epoch,
    threshold,
    threshold_valid,
    epoch_final,
    s_head_valid,
    s_head_ready,
    s_head_data,
    m_queue_valid,
    m_queue_ready,
    m_queue_data,
    oldest_valid,
    oldest_epoch,
    oldest_stamp
);

  parameter integer SIZE = 8;

  // Most shared constants go unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer AGES = 1 << NBK_EPOCH_W;
  localparam integer INDEX_W = (SIZE > 1) ? $clog2(SIZE) : 1;
  localparam integer QUEUE_W = INDEX_W + NBK_ENT_W;
  localparam integer QUEUE_DEPTH = 2;

  input wire clk;
  input wire rst;

  // Release rule, indexed by epoch age (current epoch minus the head's)
  input wire [NBK_EPOCH_W-1:0] epoch;
  input wire [AGES*NBK_TIME_W-1:0] threshold;
  input wire [AGES-1:0] threshold_valid;
  input wire [AGES-1:0] epoch_final;

  input wire [SIZE-1:0] s_head_valid;
  output wire [SIZE-1:0] s_head_ready;
  input wire [SIZE*NBK_ENT_W-1:0] s_head_data;

  // Queue entry {channel in group, entry}
  output wire m_queue_valid;
  input wire m_queue_ready;
  output wire [QUEUE_W-1:0] m_queue_data;

  output wire oldest_valid;
  output wire [NBK_EPOCH_W-1:0] oldest_epoch;
  output wire [NBK_TIME_W-1:0] oldest_stamp;

  wire [NBK_TIME_W-1:0] threshold_of_age[0:AGES-1];

  genvar i;

  generate
    for (i = 0; i < AGES; i = i + 1) begin : g_age
      assign threshold_of_age[i] = threshold[i*NBK_TIME_W+:NBK_TIME_W];
    end
  endgenerate

  // Head fields
  wire [SIZE*NBK_EPOCH_W-1:0] head_epoch;
  wire [ SIZE*NBK_TIME_W-1:0] head_stamp;
  wire [            SIZE-1:0] releasable;

  generate
    for (i = 0; i < SIZE; i = i + 1) begin : g_head
      wire [NBK_EPOCH_W-1:0] entry_epoch = s_head_data[i*NBK_ENT_W+NBK_ENT_EPOCH_LO+:NBK_EPOCH_W];
      wire [ NBK_TIME_W-1:0] entry_stamp = s_head_data[i*NBK_ENT_W+NBK_ENT_STAMP_LO+:NBK_TIME_W];
      wire [NBK_EPOCH_W-1:0] age = epoch - entry_epoch;
      wire [ NBK_TIME_W-1:0] limit = threshold_of_age[age];
      wire [ NBK_TIME_W-1:0] difference = entry_stamp - limit;

      assign head_epoch[i*NBK_EPOCH_W+:NBK_EPOCH_W] = entry_epoch;
      assign head_stamp[i*NBK_TIME_W+:NBK_TIME_W] = entry_stamp;
      assign releasable[i] = s_head_valid[i] &&
          ((threshold_valid[age] && difference[NBK_TIME_W-1]) || epoch_final[age]);
    end
  endgenerate

  // Oldest releasable head
  wire [SIZE-1:0] grant;

  nbk_merge_select #(
      .COUNT(SIZE)
  ) head_select (
      .epoch          (epoch),
      .candidate_valid(releasable),
      .candidate_epoch(head_epoch),
      .candidate_first({SIZE{1'b0}}),
      .candidate_stamp(head_stamp),
      .grant          (grant)
  );

  reg     [QUEUE_W-1:0] chosen;
  integer               index;

  always @* begin
    chosen = {QUEUE_W{1'b0}};
    for (index = 0; index < SIZE; index = index + 1) begin
      if (grant[index]) begin
        chosen = chosen | {index[INDEX_W-1:0], s_head_data[index*NBK_ENT_W+:NBK_ENT_W]};
      end
    end
  end

  // Group queue
  wire                             queue_ready;
  wire                             queue_valid;
  wire [              QUEUE_W-1:0] queue_data;

  // The queue count is not needed, its ready already says whether it is full
  // verilator lint_off UNUSEDSIGNAL
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-net"
  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
`pragma diagnostic pop
  // verilator lint_on UNUSEDSIGNAL

  nbk_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) group_queue (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(|grant),
      .s_ready(queue_ready),
      .s_data (chosen),
      .m_valid(queue_valid),
      .m_ready(m_queue_ready),
      .m_data (queue_data),
      .count  (queue_count)
  );

  assign s_head_ready  = grant & {SIZE{queue_ready}};
  assign m_queue_valid = queue_valid;
  assign m_queue_data  = queue_data;

  // Oldest stamp still held, for the low-water mark
  wire                   held_valid;
  wire [NBK_EPOCH_W-1:0] held_epoch;
  wire [ NBK_TIME_W-1:0] held_stamp;

  nbk_merge_min #(
      .COUNT(SIZE + 1)
  ) held_min (
      .epoch    (epoch),
      .in_valid ({queue_valid, s_head_valid}),
      .in_epoch ({queue_data[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO], head_epoch}),
      .in_stamp ({queue_data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO], head_stamp}),
      .out_valid(held_valid),
      .out_epoch(held_epoch),
      .out_stamp(held_stamp)
  );

  reg                   oldest_valid_reg;
  reg [NBK_EPOCH_W-1:0] oldest_epoch_reg;
  reg [ NBK_TIME_W-1:0] oldest_stamp_reg;

  always @(posedge clk) begin
    if (rst) begin
      oldest_valid_reg <= 1'b0;
      oldest_epoch_reg <= {NBK_EPOCH_W{1'b0}};
      oldest_stamp_reg <= {NBK_TIME_W{1'b0}};
    end else begin
      oldest_valid_reg <= held_valid;
      oldest_epoch_reg <= held_epoch;
      oldest_stamp_reg <= held_stamp;
    end
  end

  assign oldest_valid = oldest_valid_reg;
  assign oldest_epoch = oldest_epoch_reg;
  assign oldest_stamp = oldest_stamp_reg;

endmodule
