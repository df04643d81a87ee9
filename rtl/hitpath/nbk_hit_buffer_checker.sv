// Assertions for nbk_hit_buffer, bound into every instance
module nbk_hit_buffer_checker (
    input logic        clk,
    input logic        rst,
    input logic        m_rec_valid,
    input logic        m_rec_ready,
    input logic [63:0] m_rec_data,
    input logic [ 3:0] m_rec_lost,
    input logic [31:0] m_rec_lost_delta,
    input logic        oldest_valid,
    input logic [11:0] stored,
    input logic [11:0] rd_ptr,
    input logic [11:0] wr_ptr,
    input logic        spill_valid,
    input logic        run_pending,
    input logic        run_crossed,
    input logic        run_saturated,
    input logic        run_saturated_event,
    input logic        fold,
    input logic        run_discard,
    input logic        run_write,
    input logic        take,
    input logic        read_issue,
    input logic        inflight,
    input logic        out_ready,
    input logic        sync_drop,
    input logic [31:0] drop_delta,
    input logic [11:0] drop_place,
    input logic        place_pop,
    input logic        place_push,
    input logic        place_bump,
    input logic        discard_move,
    input logic        discard_merge,
    input logic [ 2:0] places_used,
    input logic [11:0] place_index        [4],
    input logic [ 3:0] place_lost         [4],
    input logic [31:0] place_delta        [4],
    input logic [ 3:0] inflight_lost,
    input logic [31:0] inflight_delta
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
      {m_rec_lost_delta, m_rec_lost, m_rec_data}
  ))
  else $error("nbk_hit_buffer: output changed while held");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown(
      {m_rec_valid, oldest_valid}
  ))
  else $error("nbk_hit_buffer: unknown output valid");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_rec_valid |-> !$isunknown(
      {m_rec_lost_delta, m_rec_lost}
  ))
  else $error("nbk_hit_buffer: unknown sync marker count or sum on a valid record");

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

  // The record before a discarded run is unread and not the head
  assert property (@(posedge clk) disable iff (rst || !reset_seen) run_discard |-> stored >= 2)
  else $error("nbk_hit_buffer: run discarded with %0d records stored", stored);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      inflight_lost != 0 || inflight_delta != 0 |-> inflight)
  else $error("nbk_hit_buffer: sync marker count or sum without a read word");

  // Newest places before and after a cycle
  logic [ 1:0] newest;
  logic [ 1:0] previous;
  logic [ 2:0] places_left;
  logic [11:0] newest_index;
  logic [ 3:0] newest_lost;
  logic [ 3:0] previous_lost;
  logic [31:0] newest_delta;
  logic [31:0] previous_delta;

  assign newest         = 2'(places_used - 3'd1);
  assign previous       = 2'(places_used - 3'd2);
  assign places_left    = places_used - 3'(place_pop);
  assign newest_index   = place_index[newest];
  assign newest_lost    = place_lost[newest];
  assign previous_lost  = place_lost[previous];
  assign newest_delta   = place_delta[newest];
  assign previous_delta = place_delta[previous];

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      place_push |=> places_used == $past(
      places_left
  ) + 3'd1 && newest_index == $past(
      drop_place
  ) && newest_lost == 4'd1 && newest_delta == $past(
      drop_delta
  ))
  else $error("nbk_hit_buffer: new place not at the drop with one sync marker");

  // The count wraps, and a fifth place leaves the newest one where it stood
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      place_bump |=> places_used == $past(
      places_left
  ) && newest_index == $past(
      newest_index
  ) && newest_lost == $past(
      newest_lost
  ) + 4'd1 && newest_delta == $past(
      newest_delta
  ) + $past(
      drop_delta
  ))
  else $error("nbk_hit_buffer: sync marker not counted at the newest place");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      discard_move |-> run_discard && places_used != 0 && newest_index == wr_ptr)
  else $error("nbk_hit_buffer: place moved without the run place at a discard");

  // A discarded run hands its place to the record written before it
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      discard_move && !discard_merge |=> places_used == $past(
      places_left
  ) && newest_index == $past(
      wr_ptr
  ) - 12'd1 && newest_lost == $past(
      newest_lost
  ) && newest_delta == $past(
      newest_delta
  ))
  else $error("nbk_hit_buffer: run place not moved before the run at a discard");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      discard_merge |=> places_used == $past(
      places_left
  ) - 3'd1 && newest_index == $past(
      wr_ptr
  ) - 12'd1 && newest_lost == $past(
      newest_lost
  ) + $past(
      previous_lost
  ) && newest_delta == $past(
      newest_delta
  ) + $past(
      previous_delta
  ))
  else $error("nbk_hit_buffer: run place not merged into the place before the run");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      run_discard && !discard_move |=> places_used == $past(
      places_left
  ))
  else $error("nbk_hit_buffer: places changed at a discard without a run place");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !sync_drop && !run_discard |=> places_used == $past(
      places_left
  ))
  else $error("nbk_hit_buffer: places changed without a drop or a discard");

  // Distance from the read pointer, so that stream order survives the wrap
  logic [11:0] place_ahead[4];

  for (genvar slot = 0; slot < 4; slot++) begin : g_place
    assign place_ahead[slot] = place_index[slot] - rd_ptr;

    // Unread, and at most the entry the pending run will take
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        slot < places_used |->
        int'(place_ahead[slot]) < int'(stored) + int'(spill_valid) + int'(run_pending))
    else
      $error(
          "nbk_hit_buffer: place %0d at %0d outside the unread entries", slot, place_index[slot]
      );

    // The marker that takes the entry of a discarded run has no place
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        run_discard |=> slot >= places_used || place_index[slot] != $past(
        wr_ptr
    ))
    else $error("nbk_hit_buffer: place %0d left at the marker of a discarded run", slot);

    if (slot < 3) begin : g_order
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          slot + 1 < places_used |-> place_ahead[slot] < place_ahead[slot+1])
      else $error("nbk_hit_buffer: places %0d and %0d out of stream order", slot, slot + 1);
    end
  end

  // Run crossing a dropped sync marker
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      sync_drop && run_pending |=> run_pending && run_crossed)
  else $error("nbk_hit_buffer: dropped sync marker not marked on the pending run");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fold && run_crossed |=> run_saturated)
  else $error("nbk_hit_buffer: fold after a dropped sync marker left the run unsaturated");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fold && run_crossed && !run_saturated |=> run_saturated_event)
  else $error("nbk_hit_buffer: run saturated by a crossing without its event");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fold && run_saturated |=> !run_saturated_event)
  else $error("nbk_hit_buffer: second saturation event for one run");

endmodule

bind nbk_hit_buffer nbk_hit_buffer_checker u_hit_buffer_checker (
    .clk                (clk),
    .rst                (rst),
    .m_rec_valid        (m_rec_valid),
    .m_rec_ready        (m_rec_ready),
    .m_rec_data         (m_rec_data),
    .m_rec_lost         (m_rec_lost),
    .m_rec_lost_delta   (m_rec_lost_delta),
    .oldest_valid       (oldest_valid),
    .stored             (stored),
    .rd_ptr             (rd_ptr_reg),
    .wr_ptr             (wr_ptr_reg),
    .spill_valid        (spill_valid_reg),
    .run_pending        (run_pending_reg),
    .run_crossed        (run_crossed_reg),
    .run_saturated      (run_saturated_reg),
    .run_saturated_event(run_saturated_event),
    .fold               (fold),
    .run_discard        (run_discard),
    .run_write          (run_write),
    .take               (take),
    .read_issue         (read_issue),
    .inflight           (inflight_reg),
    .out_ready          (out_ready),
    .sync_drop          (sync_drop),
    .drop_delta         (in_stamp),
    .drop_place         (drop_place),
    .place_pop          (place_pop),
    .place_push         (place_push),
    .place_bump         (place_bump),
    .discard_move       (discard_move),
    .discard_merge      (discard_merge),
    .places_used        (places_used_reg),
    .place_index        (place_index_reg),
    .place_lost         (place_lost_reg),
    .place_delta        (place_delta_reg),
    .inflight_lost      (inflight_lost_reg),
    .inflight_delta     (inflight_delta_reg)
);
