// Router data FIFO with a second write path into its newest entry
//
// A flop FIFO like nbk_fifo, except that the entry written last can be
// rewritten while it is still stored. The port uses this to add losses to a
// loss marker it has already written. A rewrite in the cycle of a push goes
// to the entry before the pushed one. The caller rewrites only while the
// newest entry is stored and not being popped.
module nbk_router_data_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 8
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       clear,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    input  wire                       amend_valid,
    input  wire [          WIDTH-1:0] amend_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_SLOT = DEPTH - 1;

  reg  [  WIDTH-1:0] slot_reg                    [0:DEPTH-1];
  reg  [  PTR_W-1:0] head_reg;
  reg  [  PTR_W-1:0] head_next;
  reg  [  PTR_W-1:0] tail_reg;
  reg  [  PTR_W-1:0] tail_next;
  reg  [  PTR_W-1:0] newest_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                ready_reg;
  reg                valid_reg;

  wire               push = s_valid && ready_reg;
  wire               pop = valid_reg && m_ready;

  // Pointers and occupancy
  always @* begin
    head_next  = head_reg;
    tail_next  = tail_reg;
    count_next = count_reg;

    if (pop) begin
      head_next = (head_reg == LAST_SLOT[PTR_W-1:0]) ? {PTR_W{1'b0}} : head_reg + 1'b1;
    end

    if (push) begin
      tail_next = (tail_reg == LAST_SLOT[PTR_W-1:0]) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end

    // Clear keeps only a push made in the same cycle
    if (clear) begin
      head_next     = tail_reg;
      count_next    = {COUNT_W{1'b0}};
      count_next[0] = push;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg   <= {PTR_W{1'b0}};
      tail_reg   <= {PTR_W{1'b0}};
      newest_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
      ready_reg  <= 1'b1;
      valid_reg  <= 1'b0;
    end else begin
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
      ready_reg <= (count_next != DEPTH[COUNT_W-1:0]);
      valid_reg <= (count_next != {COUNT_W{1'b0}});
      if (push) begin
        newest_reg <= tail_reg;
      end
    end
  end

  // Storage, not reset
  always @(posedge clk) begin
    if (amend_valid) begin
      slot_reg[newest_reg] <= amend_data;
    end
    if (push) begin
      slot_reg[tail_reg] <= s_data;
    end
  end

  assign s_ready = ready_reg && !rst;
  assign m_valid = valid_reg;
  assign m_data  = slot_reg[head_reg];
  assign count   = count_reg;

endmodule
