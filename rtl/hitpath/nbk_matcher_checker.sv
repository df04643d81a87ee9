// Assertions for nbk_matcher, bound into every instance
module nbk_matcher_checker (
    input logic         clk,
    input logic         rst,
    input logic         m_evt_valid,
    input logic         m_evt_ready,
    input logic [ 48:0] m_evt,
    input logic         s_rec_ready,
    input logic         sync_load,
    input logic [ 31:0] sync_delta,
    input logic         pass,
    input logic         pass_marker,
    input logic [  3:0] pass_lost,
    input logic [ 31:0] pass_lost_delta,
    input logic [ 31:0] behind,
    input logic [  1:0] passed_epoch,
    input logic         s1_valid,
    input logic [  1:0] s1_kind,
    input logic [  1:0] s1_epoch,
    input logic         s1_stale,
    input logic         s2_valid,
    input logic         s2_free,
    input logic         s2_stale,
    input logic         advance,
    input logic [  2:0] held_stale,
    input logic         out_push,
    input logic         out_ready,
    input logic         retire_take,
    input logic         quick_take,
    input logic [  7:0] window_valid,
    input logic [  7:0] slot_valid,
    input logic         write_valid,
    input logic [  6:0] write_first,
    input logic [  6:0] write_id,
    input logic [  1:0] write_own,
    input logic [255:0] flags,
    input logic [  6:0] start,
    input logic         send_valid,
    input logic [  6:0] send_id,
    input logic         send_late,
    input logic         send_busy,
    input logic         send_missed
);

  localparam int IDS = 128;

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

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown(
      {m_evt_valid, s_rec_ready}
  ))
  else $error("nbk_matcher: unknown valid or ready");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) out_push |-> out_ready)
  else $error("nbk_matcher: push into a full output queue");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(retire_take && quick_take))
  else $error("nbk_matcher: two summaries in one cycle");

  // Fine time only on hit events, and only the first sample of a fine hit tagged
  wire       evt_fine = m_evt[48];
  wire [1:0] evt_q = m_evt[47:46];
  wire [1:0] evt_kind = m_evt[45:44];
  wire [1:0] evt_sample = m_evt[5:4];  // packet bits 13:12

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_evt_valid && (evt_fine || evt_q != 2'd0) |-> evt_fine && evt_kind != 2'd0)
  else $error("nbk_matcher: fine time %0d on event kind %0d", evt_q, evt_kind);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_evt_valid && evt_fine && evt_kind == 2'd2 |-> evt_sample == 2'd0)
  else $error("nbk_matcher: fine hit tagged on sample %0d", evt_sample);

  // Running sum of pending sync jumps. Stage 1 must never move in a load
  // cycle, because the sum takes only one of the two.
  assert property (@(posedge clk) disable iff (rst || !reset_seen) sync_load |-> !pass)
  else $error("nbk_matcher: stage 1 moved in a load cycle");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) sync_load |=> behind == $past(
      behind + sync_delta
  ))
  else $error("nbk_matcher: a load did not add its jump to the running sum");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !sync_load && !(pass && (pass_marker || pass_lost_delta != 32'd0)) |=> $stable(
      behind
  ))
  else $error("nbk_matcher: running sum changed with no load and no marker passing");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !(pass && (pass_marker || pass_lost != 4'd0)) |=> $stable(
      passed_epoch
  ))
  else $error("nbk_matcher: passed epoch changed with no marker passing");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      pass && pass_marker && pass_lost == 4'd0 |=> passed_epoch == $past(
      s1_epoch
  ))
  else $error("nbk_matcher: a sync marker passed without setting the epoch");

  // Stale only by epoch, and decided once in stage 1
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      s1_valid && s1_stale |-> s1_epoch != passed_epoch)
  else $error("nbk_matcher: record of the passed epoch %0d decided stale", passed_epoch);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      s1_valid && (s1_kind == 2'd0 || s1_kind == 2'd1) && s1_epoch != passed_epoch |-> s1_stale)
  else
    $error("nbk_matcher: record of epoch %0d taken after epoch %0d passed", s1_epoch, passed_epoch);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      pass |=> s2_valid && s2_stale == $past(
      s1_stale
  ))
  else $error("nbk_matcher: stale flag not carried into stage 2");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) s2_valid && !s2_free |=> $stable(
      s2_stale
  ))
  else $error("nbk_matcher: stale flag of a held record changed in stage 2");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !advance |=> $stable(held_stale))
  else $error("nbk_matcher: stale flag of a held record changed in stages 3 to 5");

  // Windows are only compared for occupied slots
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (window_valid & ~slot_valid) == 8'd0)
  else $error("nbk_matcher: window of an empty slot in use");

  // Summary flags
  logic [IDS-1:0] waiting;
  logic [IDS-1:0] covered;
  logic [IDS-1:0] sent;
  logic [    1:0] send_flag;
  logic           send_first;

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      waiting[id] = flags[2*id+:2] != 2'd0;
      covered[id] = write_valid && (7'(id - write_first) <= 7'(write_id - write_first));
      sent[id]    = quick_take && (7'(id) == send_id);
    end
    send_flag  = flags[2*send_id+:2];

    // No waiting flag from the start up to the one sent
    send_first = 1'b1;
    for (int offset = 0; offset < IDS; offset++) begin
      if (7'(start + offset) == send_id) break;
      if (waiting[7'(start+offset)]) send_first = 1'b0;
    end
  end

  // The previous cycle, for flags that must not change
  logic           running_reg;
  logic [  255:0] previous_flags_reg;
  logic [IDS-1:0] touched_reg;
  logic [IDS-1:0] sent_reg;
  logic           written_once;
  logic [    6:0] previous_write_id;

  always @(posedge clk) begin
    running_reg        <= !rst && reset_seen;
    previous_flags_reg <= flags;
    touched_reg        <= covered | sent;
    sent_reg           <= sent & ~covered;
    if (rst) begin
      written_once <= 1'b0;
    end else if (write_valid) begin
      written_once <= 1'b1;
    end
    if (write_valid) previous_write_id <= write_id;
  end

  function automatic logic [255:0] both_bits(logic [IDS-1:0] per_id);
    for (int id = 0; id < IDS; id++) both_bits[2*id+:2] = {2{per_id[id]}};
  endfunction

  assert property (@(posedge clk) disable iff (rst || !reset_seen) send_valid == (waiting != '0))
  else $error("nbk_matcher: summary flags waiting but none offered");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      send_valid |-> send_flag != 2'd0 &&
      {send_late, send_busy, send_missed} == {send_flag == 2'd1, send_flag == 2'd2, send_flag == 2'd3})
  else $error("nbk_matcher: summary %0d offered from a flag it does not hold", send_id);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) send_valid |-> send_first)
  else $error("nbk_matcher: summary %0d sent ahead of an older waiting one", send_id);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      written_once |-> start == 7'(previous_write_id + 1'b1))
  else $error("nbk_matcher: summaries not sent from the ID after the last one taken");

  // A flag changes only when it is sent or its ID is written again
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      running_reg |-> ((flags ^ previous_flags_reg) & ~both_bits(
      touched_reg
  )) == '0)
  else $error("nbk_matcher: summary flag changed without a write or a send");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      running_reg |-> (sent_reg & waiting) == '0)
  else $error("nbk_matcher: summary flag still waiting after it was sent");

  // Writes cover IDs in turn, 63 at most each, and never flag their own ID missed
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      write_valid |-> 7'(write_id - write_first) < 7'd63)
  else $error("nbk_matcher: summary write covers more than 63 IDs");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      write_valid && written_once |-> write_first == 7'(previous_write_id + 1'b1))
  else $error("nbk_matcher: summary write does not follow the previous one");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      write_valid && !written_once |-> write_first == write_id)
  else $error("nbk_matcher: first summary write after reset covers skipped IDs");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      write_valid |-> write_own != 2'd3)
  else $error("nbk_matcher: a trigger's own ID flagged missed");

  // A waiting summary is lost only to its ID coming round again
  cover property (@(posedge clk) disable iff (rst || !reset_seen) (covered & waiting & ~sent) != '0);

endmodule

bind nbk_matcher nbk_matcher_checker u_matcher_checker (
    .clk            (clk),
    .rst            (rst),
    .m_evt_valid    (m_evt_valid),
    .m_evt_ready    (m_evt_ready),
    .m_evt          ({m_evt_fine, m_evt_q, m_evt_kind, m_evt_body}),
    .s_rec_ready    (s_rec_ready),
    .sync_load      (sync_load),
    .sync_delta     (sync_delta),
    .pass           (s1_move),
    .pass_marker    (s1_sync_marker),
    .pass_lost      (s1_lost_reg),
    .pass_lost_delta(s1_lost_delta_reg),
    .behind         (behind),
    .passed_epoch   (passed_epoch),
    .s1_valid       (s1_valid_reg),
    .s1_kind        (s1_kind),
    .s1_epoch       (s1_data_reg[61:60]),
    .s1_stale       (s1_stale),
    .s2_valid       (s2_valid_reg),
    .s2_free        (s2_free),
    .s2_stale       (s2_stale_reg),
    .advance        (advance),
    .held_stale     ({s5_stale_reg, s4_stale_reg, s3_stale_reg}),
    .out_push       (out_push),
    .out_ready      (out_ready),
    .retire_take    (retire_take),
    .quick_take     (quick_take),
    .window_valid   (window_valid),
    .slot_valid     (u_table.valid_reg),
    .write_valid    (u_summary.write_valid_reg),
    .write_first    (u_summary.write_first_reg),
    .write_id       (u_summary.write_id_reg),
    .write_own      (u_summary.write_own_reg),
    .flags          (u_summary.flags_reg),
    .start          (u_summary.start_reg),
    .send_valid     (quick_valid),
    .send_id        (quick_id),
    .send_late      (quick_late),
    .send_busy      (quick_busy),
    .send_missed    (quick_missed)
);
