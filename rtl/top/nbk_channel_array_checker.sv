// Assertions for the cross trigger and the held injection of nbk_channel_array
module nbk_channel_array_checker #(
    parameter int NUM_CHANNELS = 64
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    src_self,
    input logic [NUM_CHANNELS-1:0] edge_seen,
    input logic [NUM_CHANNELS-1:0] cross_fire_reg,
    input logic [            31:0] cross_time_reg,
    input logic [             1:0] cross_epoch_reg,
    input logic [            31:0] edge_time,
    input logic [             1:0] edge_epoch,
    input logic                    inject_fire,
    input logic [            31:0] inject_time,
    input logic [             1:0] inject_epoch,
    input logic [             7:0] inj_code,
    input logic [            31:0] inject_time_reg,
    input logic [             1:0] inject_epoch_reg,
    input logic [             7:0] inject_code_reg
);

  // Expected trigger, registered like the trigger itself. Comparing against
  // a register rather than $past of the combinational edge_seen keeps the
  // check independent of how the simulator samples that net.
  logic [NUM_CHANNELS-1:0] expected_fire_reg;
  logic [            31:0] expected_time_reg;
  logic [             1:0] expected_epoch_reg;
  logic                    check_reg;

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic                    reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  always @(posedge clk) begin
    check_reg          <= !rst;
    expected_time_reg  <= edge_time;
    expected_epoch_reg <= edge_epoch;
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

  // Injection stamp and code, held from the cycle after inject_fire
  logic [41:0] expected_inject_reg;

  always @(posedge clk) begin
    if (inject_fire) expected_inject_reg <= {inject_epoch, inject_time, inj_code};
  end

  assert property (@(posedge clk) disable iff (rst || !check_reg || !reset_seen) $past(
      inject_fire
  ) |-> {inject_epoch_reg, inject_time_reg, inject_code_reg} == expected_inject_reg)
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
    .edge_time       (edge_time),
    .edge_epoch      (edge_epoch),
    .inject_fire     (inject_fire),
    .inject_time     (inject_time),
    .inject_epoch    (inject_epoch),
    .inj_code        (inj_code),
    .inject_time_reg (inject_time_reg),
    .inject_epoch_reg(inject_epoch_reg),
    .inject_code_reg (inject_code_reg)
);
