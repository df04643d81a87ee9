// Assertions for nbk_channel, bound into every instance
module nbk_channel_checker #(
    parameter int STORE_W = 1,
    parameter int COUNT_W = 1
) (
    input logic               clk,
    input logic               rst,
    input logic               adc_start,
    input logic               adc_done,
    input logic [        7:0] holdoff,
    input logic [        7:0] conv_timeout,
    input logic [       15:0] horizon,
    input logic [       31:0] edge_time,
    input logic [        1:0] edge_epoch,
    input logic               fifo_push,
    input logic               fifo_ready,
    input logic [STORE_W-1:0] fifo_entry,
    input logic [COUNT_W-1:0] fifo_count,
    input logic               busy_reg,
    input logic               start,
    input logic [       33:0] start_stamp,
    input logic [        1:0] start_q,
    input logic               start_fine,
    input logic               sample_done,
    input logic               seq_end,
    input logic               hit_complete,
    input logic               inject_fire,
    input logic               inject_enable,
    input logic               inject_pending_reg,
    input logic               inject_go,
    input logic [       33:0] seq_stamp_reg,
    input logic [        1:0] seq_q_reg,
    input logic [       31:0] inject_time,
    input logic [        1:0] inject_epoch,
    input logic [        1:0] inject_q,
    input logic               hit_event,
    input logic               drop_event,
    input logic               fine_event,
    input logic [        1:0] fine_event_q
);

  `include "nbk_defs.vh"

  // Nothing is checked before the first reset edge, because the state before
  // it is whatever power-up left. A check that looks two cycles back also
  // waits until both of those cycles were out of reset.
  logic       reset_seen;
  logic [1:0] history_reg;
  initial reset_seen = 1'b0;
  initial history_reg = 2'b00;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    history_reg <= {history_reg[0], reset_seen && !rst};
  end

  // Written entry, in the stored layout
  localparam int STORE_LO = NBK_ENT_PAYLOAD_LO;

  wire        entry_run = fifo_entry[NBK_ENT_RUN-STORE_LO];
  wire [31:0] entry_stamp = fifo_entry[NBK_ENT_STAMP_HI-STORE_LO:NBK_ENT_STAMP_LO-STORE_LO];
  wire [ 1:0] entry_epoch = fifo_entry[NBK_ENT_EPOCH_HI-STORE_LO:NBK_ENT_EPOCH_LO-STORE_LO];
  wire [ 1:0] entry_q = fifo_entry[NBK_ENT_Q_HI-STORE_LO:NBK_ENT_Q_LO-STORE_LO];
  wire        entry_fine = fifo_entry[NBK_ENT_FINE-STORE_LO];

  // Wrap-aware order with the epoch first and q last: a is newer than b
  function automatic bit newer(logic [31:0] stamp_a, logic [1:0] epoch_a, logic [1:0] q_a,
                               logic [31:0] stamp_b, logic [1:0] epoch_b, logic [1:0] q_b);
    logic signed [31:0] difference = stamp_a - stamp_b;
    if (epoch_a != epoch_b) return epoch_a == epoch_b + 2'd1;
    if (difference != 0) return difference > 0;
    return q_a > q_b;
  endfunction

  // HORIZON of the entry being written: the value at its start, and for an
  // injection the larger of its own and that of a sequence it waited for
  logic [15:0] sequence_horizon;
  logic [15:0] inject_horizon;
  logic [15:0] write_horizon;

  always_ff @(posedge clk) begin
    if (rst) begin
      sequence_horizon <= '0;
      inject_horizon   <= '0;
    end else begin
      if (start) sequence_horizon <= horizon;
      if (inject_fire && inject_enable) inject_horizon <= horizon;
    end
  end

  always_comb begin
    write_horizon = sequence_horizon;
    if (!hit_complete && inject_horizon > sequence_horizon) write_horizon = inject_horizon;
  end

  // Deadline: every hit is written while its stamp is still newer than
  // now - HORIZON. Two cycles later edge_time and edge_epoch show the tile
  // time and epoch of the write cycle, so the check runs then, and only when
  // that epoch is the entry's.
  wire signed [31:0] entry_margin = entry_stamp - (edge_time - 32'(write_horizon));

  logic              write_check_reg                                               [2];
  logic       [31:0] write_stamp_reg                                               [2];
  logic       [ 1:0] write_epoch_reg                                               [2];
  logic       [15:0] write_horizon_reg                                             [2];

  always_ff @(posedge clk) begin
    write_check_reg[0]   <= fifo_push && !entry_run;
    write_stamp_reg[0]   <= entry_stamp;
    write_epoch_reg[0]   <= entry_epoch;
    write_horizon_reg[0] <= write_horizon;
    write_check_reg[1]   <= write_check_reg[0];
    write_stamp_reg[1]   <= write_stamp_reg[0];
    write_epoch_reg[1]   <= write_epoch_reg[0];
    write_horizon_reg[1] <= write_horizon_reg[0];
  end

  wire signed [31:0] write_margin = write_stamp_reg[1] - (edge_time - 32'(write_horizon_reg[1]));

  assert property (@(posedge clk) disable iff (rst || history_reg != 2'b11)
      write_check_reg[1] && write_epoch_reg[1] == edge_epoch |-> write_margin > 0)
  else
    $error(
        "%m: entry with stamp %h written at %h, past the horizon", write_stamp_reg[1], edge_time
    );

  // A drop run is written with two older entries ahead of it, so the head
  // the merge sees stays older than the run
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fifo_push && entry_run |-> fifo_count == COUNT_W'(NBK_CHANNEL_FIFO_DEPTH - 2))
  else $error("%m: run written at FIFO level %0d", fifo_count);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) fifo_push |-> fifo_ready)
  else $error("%m: write into a full FIFO");

  // Fine time: a run has none, and a hit has q only when stamped with it
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fifo_push && entry_run |-> entry_q == 2'd0 && !entry_fine)
  else $error("%m: run written with q %0d, fine bit %b", entry_q, entry_fine);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fifo_push && !entry_fine |-> entry_q == 2'd0)
  else $error("%m: entry without fine time written with q %0d", entry_q);

  // A code-density event is a start that took the sampler's q with fine time
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      fine_event |-> start && start_fine && start_q == fine_event_q)
  else $error("%m: code-density event without a fine-time start of that q");

  // Injection order in (stamp, q): never behind a newer hit, never ahead of
  // a sequence with an older or equal (stamp, q), whether running, starting
  // or starting in the few cycles after the write
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      hit_complete && inject_pending_reg |-> !newer(
      seq_stamp_reg[31:0], seq_stamp_reg[33:32], seq_q_reg, inject_time, inject_epoch, inject_q
  ))
  else $error("%m: injection %h queued behind a newer hit %h", inject_time, seq_stamp_reg[31:0]);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) inject_go && busy_reg |-> newer(
      seq_stamp_reg[31:0], seq_stamp_reg[33:32], seq_q_reg, inject_time, inject_epoch, inject_q
  ))
  else
    $error("%m: injection %h written ahead of a running hit %h", inject_time, seq_stamp_reg[31:0]);

  logic [ 3:0] inject_written_reg;
  logic [31:0] inject_written_time;
  logic [ 1:0] inject_written_epoch;
  logic [ 1:0] inject_written_q;

  always_ff @(posedge clk) begin
    inject_written_reg <= rst ? 4'd0 : {inject_written_reg[2:0], inject_go};
    if (inject_go) begin
      inject_written_time  <= inject_time;
      inject_written_epoch <= inject_epoch;
      inject_written_q     <= inject_q;
    end
  end

  assert property (@(posedge clk) disable iff (rst || history_reg != 2'b11)
      start && (inject_go || inject_written_reg != 4'd0) |-> newer(
      start_stamp[31:0],
      start_stamp[33:32],
      start_q,
      inject_go ? inject_time : inject_written_time,
      inject_go ? inject_epoch : inject_written_epoch,
      inject_go ? inject_q : inject_written_q
  ))
  else $error("%m: sequence %h started after the injection it precedes", start_stamp[31:0]);

  // Conversion timeout and hold-off, counted here in cycles from the
  // adc_start and from the end of the sequence
  logic [8:0] conversion_age;
  logic [7:0] conversion_limit;
  logic [8:0] holdoff_left;

  always_ff @(posedge clk) begin
    if (start || (sample_done && !seq_end)) begin
      conversion_age   <= '0;
      conversion_limit <= conv_timeout;
    end else if (conversion_age != '1) begin
      conversion_age <= conversion_age + 1'b1;
    end
    if (rst) holdoff_left <= '0;
    else if (seq_end) holdoff_left <= 9'(holdoff);
    else if (holdoff_left != '0) holdoff_left <= holdoff_left - 1'b1;
  end

  assert property (@(posedge clk) disable iff (rst || history_reg != 2'b11)
      busy_reg |-> conversion_age <= 9'(conversion_limit))
  else $error("%m: conversion running %0d cycles, past CONV_TIMEOUT", conversion_age);

  assert property (@(posedge clk) disable iff (rst || history_reg != 2'b11)
      start |-> holdoff_left == '0)
  else $error("%m: sequence started during the hold-off");

  // Conversions and events
  assert property (@(posedge clk) disable iff (rst || !reset_seen) adc_start |=> !adc_start)
  else $error("%m: adc_start high for two cycles");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) adc_start |-> busy_reg)
  else $error("%m: adc_start with no sequence");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      sample_done |-> adc_done && !adc_start)
  else $error("%m: sample taken without adc_done or in the adc_start cycle");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(hit_event && drop_event))
  else $error("%m: one hit both written and dropped");

  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !adc_start)
  else $error("%m: adc_start after a reset cycle");

endmodule

bind nbk_channel nbk_channel_checker #(
    .STORE_W(STORE_W),
    .COUNT_W(FIFO_COUNT_W)
) u_channel_checker (
    .clk               (clk),
    .rst               (rst),
    .adc_start         (adc_start),
    .adc_done          (adc_done),
    .holdoff           (holdoff),
    .conv_timeout      (conv_timeout),
    .horizon           (horizon),
    .edge_time         (edge_time),
    .edge_epoch        (edge_epoch),
    .fifo_push         (fifo_push),
    .fifo_ready        (fifo_ready),
    .fifo_entry        (fifo_entry),
    .fifo_count        (fifo_count),
    .busy_reg          (busy_reg),
    .start             (start),
    .start_stamp       (start_stamp),
    .start_q           (start_q),
    .start_fine        (start_fine),
    .sample_done       (sample_done),
    .seq_end           (seq_end),
    .hit_complete      (hit_complete),
    .inject_fire       (inject_fire),
    .inject_enable     (inject_enable),
    .inject_pending_reg(inject_pending_reg),
    .inject_go         (inject_go),
    .seq_stamp_reg     (seq_stamp_reg),
    .seq_q_reg         (seq_q_reg),
    .inject_time       (inject_time),
    .inject_epoch      (inject_epoch),
    .inject_q          (inject_q),
    .hit_event         (hit_event),
    .drop_event        (drop_event),
    .fine_event        (fine_event),
    .fine_event_q      (fine_event_q)
);
