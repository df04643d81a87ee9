// Assertions for nbk_channel, bound into every instance
module nbk_channel_checker #(
    parameter int CHANNEL = 0,
    parameter int ENTRY_W = 1,
    parameter int COUNT_W = 1
) (
    input logic               clk,
    input logic               rst,
    input logic               adc_start,
    input logic [       15:0] horizon,
    input logic [       31:0] now,
    input logic [        1:0] edge_epoch,
    input logic               fifo_push,
    input logic               fifo_ready,
    input logic [ENTRY_W-1:0] fifo_entry,
    input logic [COUNT_W-1:0] fifo_count,
    input logic               hit_complete,
    input logic               start,
    input logic               inject_fire,
    input logic               inject_enable,
    input logic               inject_pending_reg,
    input logic [       31:0] seq_stamp_reg,
    input logic [        1:0] seq_epoch_reg,
    input logic [       31:0] inject_stamp_reg,
    input logic [        1:0] inject_epoch_reg,
    input logic               hit_event,
    input logic               drop_event
);

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  `include "nbk_defs.vh"

  wire         entry_run = fifo_entry[NBK_ENT_RUN];
  wire  [31:0] entry_stamp = fifo_entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
  wire  [ 1:0] entry_epoch = fifo_entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];

  // HORIZON of the sequence being written: the value at its start, and for an
  // injection the larger of its own and that of a sequence it waited for
  logic [15:0] sequence_horizon;
  logic [15:0] inject_horizon;
  logic [15:0] write_horizon;

  always_ff @(posedge clk) begin
    if (start) sequence_horizon <= horizon;
    if (inject_fire && inject_enable) inject_horizon <= horizon;
  end

  always_comb begin
    write_horizon = sequence_horizon;
    if (!hit_complete && inject_horizon > sequence_horizon) write_horizon = inject_horizon;
  end

  wire signed [31:0] entry_margin = entry_stamp - (now - 32'(write_horizon));

  // Deadline: every hit is written while its stamp is still newer than
  // now - HORIZON. edge_epoch shows the epoch of two cycles back, so the
  // check runs two cycles late and only when that epoch is the entry's.
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      fifo_push && !entry_run, 2
  ) && $past(
      entry_epoch, 2
  ) == edge_epoch |-> $past(
      entry_margin, 2
  ) > 0)
  else
    $error(
        "nbk_channel %0d: entry with stamp %h written at %h, past the horizon",
        CHANNEL,
        $past(
            entry_stamp, 2
        ),
        $past(
            now, 2
        )
    );

  // A drop run is written with two older entries ahead of it, so the head
  // the merge sees stays older than the run
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fifo_push && entry_run |-> fifo_count == COUNT_W'(NBK_CHANNEL_FIFO_DEPTH - 2))
  else $error("nbk_channel %0d: run written at FIFO level %0d", CHANNEL, fifo_count);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) fifo_push |-> fifo_ready)
  else $error("nbk_channel %0d: write into a full FIFO", CHANNEL);

  // A pending injection never waits behind a hit with a newer stamp
  function automatic bit newer(logic [31:0] stamp_a, logic [1:0] epoch_a, logic [31:0] stamp_b,
                               logic [1:0] epoch_b);
    logic signed [31:0] difference = stamp_a - stamp_b;
    if (epoch_a != epoch_b) return epoch_a == epoch_b + 2'd1;
    return difference > 0;
  endfunction

  assert property (@(posedge clk) disable iff (rst || !reset_seen) hit_complete && inject_pending_reg |-> !newer(
      seq_stamp_reg, seq_epoch_reg, inject_stamp_reg, inject_epoch_reg
  ))
  else
    $error(
        "nbk_channel %0d: injection %h queued behind a newer hit %h",
        CHANNEL,
        inject_stamp_reg,
        seq_stamp_reg
    );

  // Conversions and events
  assert property (@(posedge clk) disable iff (rst || !reset_seen) adc_start |=> !adc_start)
  else $error("nbk_channel %0d: adc_start high for two cycles", CHANNEL);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(hit_event && drop_event))
  else $error("nbk_channel %0d: one hit both written and dropped", CHANNEL);

  assert property (@(posedge clk) rst |=> !adc_start)
  else $error("nbk_channel %0d: adc_start after a reset cycle", CHANNEL);

endmodule

bind nbk_channel nbk_channel_checker #(
    .CHANNEL(CHANNEL),
    .ENTRY_W(NBK_ENT_W),
    .COUNT_W(FIFO_COUNT_W)
) u_channel_checker (
    .clk               (clk),
    .rst               (rst),
    .adc_start         (adc_start),
    .horizon           (horizon),
    .now               (now),
    .edge_epoch        (edge_epoch),
    .fifo_push         (fifo_push),
    .fifo_ready        (fifo_ready),
    .fifo_entry        (fifo_entry),
    .fifo_count        (fifo_count),
    .hit_complete      (hit_complete),
    .start             (start),
    .inject_fire       (inject_fire),
    .inject_enable     (inject_enable),
    .inject_pending_reg(inject_pending_reg),
    .seq_stamp_reg     (seq_stamp_reg),
    .seq_epoch_reg     (seq_epoch_reg),
    .inject_stamp_reg  (inject_stamp_reg),
    .inject_epoch_reg  (inject_epoch_reg),
    .hit_event         (hit_event),
    .drop_event        (drop_event)
);
