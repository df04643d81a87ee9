// Assertions for nbk_hit_buffer, bound into every instance
module nbk_hit_buffer_checker (
    input logic        clk,
    input logic        rst,
    input logic        m_rec_valid,
    input logic        m_rec_ready,
    input logic [63:0] m_rec_data,
    input logic [ 3:0] m_rec_lost,
    input logic        oldest_valid,
    input logic [11:0] stored,
    input logic [11:0] rd_ptr,
    input logic        spill_valid,
    input logic        run_pending,
    input logic        run_write,
    input logic        take,
    input logic        read_issue,
    input logic        inflight,
    input logic        out_ready,
    input logic        sync_drop,
    input logic [11:0] drop_place,
    input logic [ 2:0] places_used,
    input logic [11:0] place_index  [4],
    input logic [ 3:0] place_lost   [4],
    input logic [ 3:0] inflight_lost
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
      {m_rec_lost, m_rec_data}
  ))
  else $error("nbk_hit_buffer: output changed while held");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown(
      {m_rec_valid, oldest_valid}
  ))
  else $error("nbk_hit_buffer: unknown output valid");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_rec_valid |-> !$isunknown(
      m_rec_lost
  ))
  else $error("nbk_hit_buffer: unknown sync marker count on a valid record");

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

  // Places of dropped sync markers
  assert property (@(posedge clk) disable iff (rst || !reset_seen) places_used <= 4)
  else $error("nbk_hit_buffer: %0d places kept", places_used);

  // The buffer is full at a drop, so the place is far ahead of the read
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      sync_drop |-> drop_place != rd_ptr)
  else $error("nbk_hit_buffer: sync marker dropped at the entry being read");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) inflight_lost != 0 |-> inflight)
  else $error("nbk_hit_buffer: sync marker count without a read word");

  // Distance from the read pointer, so that stream order survives the wrap
  logic [11:0] place_ahead[4];

  for (genvar slot = 0; slot < 4; slot++) begin : g_place
    assign place_ahead[slot] = place_index[slot] - rd_ptr;

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        slot < places_used |-> place_lost[slot] != 0)
    else $error("nbk_hit_buffer: place %0d kept with no sync marker", slot);

    // Unread, and at most the entry the pending run will take
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        slot < places_used |->
        int'(place_ahead[slot]) < int'(stored) + int'(spill_valid) + int'(run_pending))
    else
      $error(
          "nbk_hit_buffer: place %0d at %0d outside the unread entries", slot, place_index[slot]
      );

    if (slot < 3) begin : g_order
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          slot + 1 < places_used |-> place_ahead[slot] < place_ahead[slot+1])
      else $error("nbk_hit_buffer: places %0d and %0d out of stream order", slot, slot + 1);
    end
  end

endmodule

bind nbk_hit_buffer nbk_hit_buffer_checker u_hit_buffer_checker (
    .clk          (clk),
    .rst          (rst),
    .m_rec_valid  (m_rec_valid),
    .m_rec_ready  (m_rec_ready),
    .m_rec_data   (m_rec_data),
    .m_rec_lost   (m_rec_lost),
    .oldest_valid (oldest_valid),
    .stored       (stored),
    .rd_ptr       (rd_ptr_reg),
    .spill_valid  (spill_valid_reg),
    .run_pending  (run_pending_reg),
    .run_write    (run_write),
    .take         (take),
    .read_issue   (read_issue),
    .inflight     (inflight_reg),
    .out_ready    (out_ready),
    .sync_drop    (sync_drop),
    .drop_place   (drop_place),
    .places_used  (places_used_reg),
    .place_index  (place_index_reg),
    .place_lost   (place_lost_reg),
    .inflight_lost(inflight_lost_reg)
);
