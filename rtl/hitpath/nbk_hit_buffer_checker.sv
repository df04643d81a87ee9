// Assertions for nbk_hit_buffer, bound into every instance
module nbk_hit_buffer_checker (
    input logic        clk,
    input logic        rst,
    input logic        m_rec_valid,
    input logic        m_rec_ready,
    input logic [63:0] m_rec_data,
    input logic        oldest_valid,
    input logic [11:0] stored,
    input logic        spill_valid,
    input logic        run_pending,
    input logic        run_write,
    input logic        take,
    input logic        read_issue,
    input logic        inflight,
    input logic        out_ready
);

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // Output stream
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ))
  else $error("nbk_hit_buffer: output changed while held");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown(
      {m_rec_valid, oldest_valid}
  ))
  else $error("nbk_hit_buffer: unknown output valid");

  // Occupancy
  assert property (@(posedge clk) disable iff (rst || !reset_seen) int'(stored) + int'(spill_valid) <= 2048)
  else $error("nbk_hit_buffer: %0d stored plus spill above the depth", stored);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) read_issue |-> stored != 0)
  else $error("nbk_hit_buffer: read of an empty buffer");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) inflight |-> out_ready)
  else $error("nbk_hit_buffer: read word found the output queue full");

  // A second write in one cycle always finds the spill register free
  assert property (@(posedge clk) disable iff (rst || !reset_seen) spill_valid |-> !(run_write && take))
  else $error("nbk_hit_buffer: three writes in one cycle");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) run_pending |-> !spill_valid)
  else $error("nbk_hit_buffer: run pending with the spill register full");

endmodule

bind nbk_hit_buffer nbk_hit_buffer_checker u_hit_buffer_checker (
    .clk         (clk),
    .rst         (rst),
    .m_rec_valid (m_rec_valid),
    .m_rec_ready (m_rec_ready),
    .m_rec_data  (m_rec_data),
    .oldest_valid(oldest_valid),
    .stored      (stored),
    .spill_valid (spill_valid_reg),
    .run_pending (run_pending_reg),
    .run_write   (run_write),
    .take        (take),
    .read_issue  (read_issue),
    .inflight    (inflight_reg),
    .out_ready   (out_ready)
);
