// Assertions for nbk_phase_picker, bound into every instance
module nbk_phase_picker_checker (
    input logic       clk,
    input logic       rst,
    input logic       restart,
    input logic       placed,
    input logic       replace,
    input logic [1:0] slot,
    input logic       move_later,
    input logic       move_earlier,
    input logic       bit_valid,
    input logic [7:0] drift
);

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam int SHORT_PERIOD = 3;
  localparam int LONG_PERIOD = 5;
  localparam logic [1:0] SLOT_EDGE = 2'd2;

  int cycles_since_bit;
  bit bit_seen;

  // One bit per period of 3 to 5 cycles while placed, except across a new
  // placement after a restart
  always @(posedge clk) begin
    if (rst || !reset_seen || restart || replace || !placed) begin
      bit_seen         <= 1'b0;
      cycles_since_bit <= 0;
    end else if (bit_valid) begin
      if (bit_seen) begin
        assert (cycles_since_bit + 1 >= SHORT_PERIOD && cycles_since_bit + 1 <= LONG_PERIOD)
        else $error("nbk_phase_picker: bit period of %0d cycles", cycles_since_bit + 1);
      end
      bit_seen         <= 1'b1;
      cycles_since_bit <= 0;
    end else begin
      cycles_since_bit <= cycles_since_bit + 1;
    end
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(move_later && move_earlier))
  else $error("nbk_phase_picker: moves both ways pending");

  // The drift counter moves by one, and only where a move is applied
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $changed(
      drift
  ) |-> $past(
      slot
  ) == SLOT_EDGE && ($past(
      move_later
  ) || $past(
      move_earlier
  )))
  else $error("nbk_phase_picker: drift changed without a move");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) $changed(
      drift
  ) |-> (drift - $past(
      drift
  ) == 8'd1) || ($past(
      drift
  ) - drift == 8'd1))
  else $error("nbk_phase_picker: drift jumped from %0d to %0d", $past(drift), drift);

  assert property (@(posedge clk) rst |=> drift == 8'd0)
  else $error("nbk_phase_picker: drift not cleared by reset");

endmodule

bind nbk_phase_picker nbk_phase_picker_checker u_phase_picker_checker (
    .clk         (clk),
    .rst         (rst),
    .restart     (restart),
    .placed      (placed_reg),
    .replace     (replace_reg || skip_reg),
    .slot        (slot_reg),
    .move_later  (move_later_reg),
    .move_earlier(move_earlier_reg),
    .bit_valid   (bit_valid_reg),
    .drift       (drift_reg)
);
