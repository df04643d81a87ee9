// Assertions for nbk_matcher, bound into every instance
module nbk_matcher_checker (
    input logic        clk,
    input logic        rst,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [45:0] m_evt,
    input logic        s_rec_ready,
    input logic        sync_load,
    input logic        marker_read,
    input logic        out_push,
    input logic        out_ready,
    input logic        retire_take,
    input logic        quick_take,
    input logic        request_valid,
    input logic        request_ready,
    input logic [ 7:0] window_valid,
    input logic [ 7:0] slot_valid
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
      m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt
  ))
  else $error("nbk_matcher: output changed while held");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown({m_evt_valid, s_rec_ready}))
  else $error("nbk_matcher: unknown valid or ready");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) out_push |-> out_ready)
  else $error("nbk_matcher: push into a full output queue");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(retire_take && quick_take))
  else $error("nbk_matcher: two summaries in one cycle");

  // A sync marker is never read in the cycle of a load
  assert property (@(posedge clk) disable iff (rst || !reset_seen) sync_load |-> !marker_read)
  else $error("nbk_matcher: sync marker read with the load pulse");

  // Windows are only compared for occupied slots
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (window_valid & ~slot_valid) == 8'd0)
  else $error("nbk_matcher: window of an empty slot in use");

  // A full summary queue loses late, busy and missed summaries
  assert property (@(posedge clk) disable iff (rst || !reset_seen) request_valid |-> request_ready)
  else $error("nbk_matcher: summary queue full, summaries lost");

endmodule

bind nbk_matcher nbk_matcher_checker u_matcher_checker (
    .clk          (clk),
    .rst          (rst),
    .m_evt_valid  (m_evt_valid),
    .m_evt_ready  (m_evt_ready),
    .m_evt        ({m_evt_kind, m_evt_body}),
    .s_rec_ready  (s_rec_ready),
    .sync_load    (sync_load),
    .marker_read  (marker_read),
    .out_push     (out_push),
    .out_ready    (out_ready),
    .retire_take  (retire_take),
    .quick_take   (quick_take),
    .request_valid(request_valid),
    .request_ready(u_summary.queue_ready),
    .window_valid (window_valid),
    .slot_valid   (u_table.valid_reg)
);
