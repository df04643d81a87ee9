// Assertions for the cross trigger, the held injection and the code-density
// events of nbk_channel_array
module nbk_channel_array_checker #(
    parameter int NUM_CHANNELS = 64
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      src_self,
    input logic [  NUM_CHANNELS-1:0] edge_seen,
    input logic [  NUM_CHANNELS-1:0] cross_fire_reg,
    input logic [              31:0] cross_time_reg,
    input logic [               1:0] cross_epoch_reg,
    input logic [               1:0] cross_q_reg,
    input logic                      cross_fine_reg,
    input logic [              31:0] edge_time,
    input logic [               1:0] edge_epoch,
    input logic                      edge_fine,
    input logic [2*NUM_CHANNELS-1:0] edge_q,
    input logic                      inject_fire,
    input logic [              31:0] inject_time,
    input logic [               1:0] inject_epoch,
    input logic                      inject_fine,
    input logic [               7:0] inj_code,
    input logic [               1:0] inj_fine,
    input logic [              31:0] inject_time_reg,
    input logic [               1:0] inject_epoch_reg,
    input logic [               7:0] inject_code_reg,
    input logic                      inject_fine_reg,
    input logic [               1:0] inject_q_reg,
    input logic [  NUM_CHANNELS-1:0] fine_event,
    input logic [2*NUM_CHANNELS-1:0] fine_event_q
);

  // Expected trigger, registered like the trigger itself. Comparing against
  // a register rather than $past of the combinational edge_seen keeps the
  // check independent of how the simulator samples that net.
  logic [NUM_CHANNELS-1:0] expected_fire_reg;
  logic [            31:0] expected_time_reg;
  logic [             1:0] expected_epoch_reg;
  logic [             1:0] expected_q_reg;
  logic                    expected_fine_reg;
  logic                    check_reg;

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic                    reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // Smallest q of this cycle's edges, found by a scan
  logic [1:0] smallest_q;

  always_comb begin
    smallest_q = 2'd3;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (edge_seen[channel] && edge_q[2*channel+:2] < smallest_q)
        smallest_q = edge_q[2*channel+:2];
    end
  end

  always @(posedge clk) begin
    check_reg          <= !rst;
    expected_time_reg  <= edge_time;
    expected_epoch_reg <= edge_epoch;
    expected_q_reg     <= smallest_q;
    expected_fine_reg  <= edge_fine;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      expected_fire_reg[channel] <= |(edge_seen & ~(NUM_CHANNELS'(1) << channel)) ||
          (|edge_seen && !src_self);
    end
  end

  assert property (@(posedge clk) disable iff (rst || !check_reg || !reset_seen)
      cross_fire_reg == expected_fire_reg)
  else
    $error("nbk_channel_array: cross trigger %h, expected %h", cross_fire_reg, expected_fire_reg);

  assert property (@(posedge clk) disable iff (rst || !check_reg || !reset_seen)
      |cross_fire_reg |-> cross_time_reg == expected_time_reg &&
      cross_epoch_reg == expected_epoch_reg)
  else $error("nbk_channel_array: cross trigger stamp is not the edge time of the cycle before");

  assert property (@(posedge clk) disable iff (rst || !check_reg || !reset_seen)
      |cross_fire_reg |-> cross_q_reg == expected_q_reg && cross_fine_reg == expected_fine_reg)
  else
    $error(
        "nbk_channel_array: cross trigger q %0d fine %b, expected %0d and %b",
        cross_q_reg,
        cross_fine_reg,
        expected_q_reg,
        expected_fine_reg
    );

  // Without fine time every q is 0
  assert property (@(posedge clk) disable iff (rst || !check_reg || !reset_seen)
      !cross_fine_reg |-> cross_q_reg == 2'd0)
  else $error("nbk_channel_array: cross trigger q %0d without fine time", cross_q_reg);

  // A code-density event follows an own edge of the cycle before, seen with
  // fine time, and carries its q
  logic [  NUM_CHANNELS-1:0] edge_seen_reg;
  logic [2*NUM_CHANNELS-1:0] edge_q_reg;
  logic                      edge_fine_reg;

  always @(posedge clk) begin
    edge_seen_reg <= edge_seen;
    edge_q_reg    <= edge_q;
    edge_fine_reg <= edge_fine;
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_fine_event
    assert property (@(posedge clk) disable iff (rst || !check_reg || !reset_seen)
        fine_event[channel] |-> edge_seen_reg[channel] && edge_fine_reg &&
        fine_event_q[2*channel+:2] == edge_q_reg[2*channel+:2])
    else $error("nbk_channel_array: code-density event of channel %0d without its edge", channel);
  end

  // Injection stamp, code and fine time, held from the cycle after
  // inject_fire. The q is INJ_CODE.fine only with fine time in force.
  logic [44:0] expected_inject_reg;

  always @(posedge clk) begin
    if (inject_fire)
      expected_inject_reg <= {
        inject_epoch, inject_time, inj_code, inject_fine, inject_fine ? inj_fine : 2'd0
      };
  end

  assert property (@(posedge clk) disable iff (rst || !check_reg || !reset_seen) $past(
      inject_fire
  ) |-> {inject_epoch_reg, inject_time_reg, inject_code_reg, inject_fine_reg, inject_q_reg} ==
      expected_inject_reg)
  else $error("nbk_channel_array: held injection is not that of the last inject_fire");

endmodule

bind nbk_channel_array nbk_channel_array_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_channel_array_checker (
    .clk             (clk),
    .rst             (rst),
    .src_self        (src_self),
    .edge_seen       (edge_seen),
    .cross_fire_reg  (cross_fire_reg),
    .cross_time_reg  (cross_time_reg),
    .cross_epoch_reg (cross_epoch_reg),
    .cross_q_reg     (cross_q_reg),
    .cross_fine_reg  (cross_fine_reg),
    .edge_time       (edge_time),
    .edge_epoch      (edge_epoch),
    .edge_fine       (edge_fine),
    .edge_q          (edge_q),
    .inject_fire     (inject_fire),
    .inject_time     (inject_time),
    .inject_epoch    (inject_epoch),
    .inject_fine     (inject_fine),
    .inj_code        (inj_code),
    .inj_fine        (inj_fine),
    .inject_time_reg (inject_time_reg),
    .inject_epoch_reg(inject_epoch_reg),
    .inject_code_reg (inject_code_reg),
    .inject_fine_reg (inject_fine_reg),
    .inject_q_reg    (inject_q_reg),
    .fine_event      (fine_event),
    .fine_event_q    (fine_event_q)
);
