// Assertions for nbk_fifo, bound into every instance
module nbk_fifo_checker #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       clear,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam integer COUNT_W = $clog2(DEPTH + 1);

  wire  push = s_valid && s_ready;
  wire  pop = m_valid && m_ready;

  // Nothing is checked before the first reset
  logic started = 1'b0;
  wire  active = started && !rst;

  always @(posedge clk) begin
    if (rst) started <= 1'b1;
  end

  // Occupancy
  assert property (@(posedge clk) disable iff (!active) int'(count) <= DEPTH)
  else $error("nbk_fifo: count %0d above depth %0d", count, DEPTH);

  assert property (@(posedge clk) disable iff (!active) s_ready == (count != COUNT_W'(DEPTH)))
  else $error("nbk_fifo: s_ready disagrees with count %0d", count);

  assert property (@(posedge clk) disable iff (!active) m_valid == (count != '0))
  else $error("nbk_fifo: m_valid disagrees with count %0d", count);

  // Count against the transfers of the cycle before
  logic [COUNT_W-1:0] count_expected;
  logic               count_known = 1'b0;

  always @(posedge clk) begin
    count_known <= !rst;
    if (clear) begin
      count_expected <= COUNT_W'(push);
    end else begin
      count_expected <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assert property (@(posedge clk) disable iff (!active) count_known |-> count == count_expected)
  else $error("nbk_fifo: count %0d, expected %0d", count, count_expected);

  // No transfer while in reset
  assert property (@(posedge clk) rst |-> !s_ready)
  else $error("nbk_fifo: s_ready high in reset");

  // The edge that saw rst has cleared m_valid; before the first edge it is unknown
  logic reset_applied = 1'b0;

  always @(posedge clk) reset_applied <= rst;

  assert property (@(posedge clk) reset_applied |-> !m_valid)
  else $error("nbk_fifo: m_valid high after a reset cycle");

  // Output held until taken
  logic [WIDTH-1:0] m_data_before;
  logic             stalled_before = 1'b0;

  always @(posedge clk) begin
    stalled_before <= !rst && m_valid && !m_ready && !clear;
    m_data_before  <= m_data;
  end

  assert property (@(posedge clk) disable iff (!active)
      stalled_before |-> m_valid && m_data == m_data_before)
  else $error("nbk_fifo: m_data changed while stalled");

  // Order, against a shadow copy of the contents
  logic [WIDTH-1:0] shadow[$];

  always @(posedge clk) begin
    if (rst) begin
      shadow.delete();
    end else if (started) begin
      if (pop) begin
        assert (shadow.size() != 0 && m_data == shadow[0])
        else $error("nbk_fifo: popped %h, expected %h", m_data, shadow[0]);
        if (shadow.size() != 0) void'(shadow.pop_front());
      end
      if (clear) shadow.delete();
      if (push) shadow.push_back(s_data);
    end
  end

endmodule

bind nbk_fifo nbk_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .clear  (clear),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
