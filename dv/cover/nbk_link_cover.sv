// Functional cover points of the link transmitter and receiver. Packet types
// are covered in the chip, where only packets the chip made are counted.
module nbk_link_tx_cover (
    input logic       clk,
    input logic       rst,
    input logic       boundary,
    input logic [1:0] mode_reg,
    input logic       s_loop_valid,
    input logic       xoff_wait
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  // Our simulator evaluates coverpoints with the values after the clock
  // edge, so the mode is held at the edge and sampled at the falling edge.
  // It goes in as the argument of sample(), because a covergroup that reads
  // its module's variables reads those of one transmitter for all of them.
  logic       boundary_taken;
  logic [1:0] mode_sampled;
  initial boundary_taken = 1'b0;

  always @(posedge clk) begin
    boundary_taken <= active && boundary;
    mode_sampled   <= mode_reg;
  end

  covergroup cg_port_mode with function sample (logic [1:0] value);
    mode: coverpoint value {
      bins normal = {0}; bins loopback = {1}; bins prbs = {2};
    }
  endgroup

  cg_port_mode port_modes = new;

  always @(negedge clk) begin
    if (boundary_taken) port_modes.sample(mode_sampled);
  end

  // A packet waits for the far end's XON
  c_tx_held_by_xoff :
  cover property (@(posedge clk) disable iff (!active) xoff_wait);

  // A character sent back in loopback
  c_tx_loopback_char :
  cover property (@(posedge clk) disable iff (!active) mode_reg == 2'd1 && s_loop_valid);

endmodule

module nbk_link_rx_cover (
    input logic clk,
    input logic rst,
    input logic locked,
    input logic far_xoff,
    input logic prbs_mode,
    input logic dec_valid,
    input logic prbs_error_event
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  c_rx_prbs_char_checked :
  cover property (@(posedge clk) disable iff (!active) locked && prbs_mode && dec_valid);

  c_rx_prbs_error :
  cover property (@(posedge clk) disable iff (!active) prbs_error_event);

  // The far end's XOFF still held in the first cycle without lock
  c_rx_unlocked_far_xoff :
  cover property (@(posedge clk) disable iff (!active) !locked && far_xoff);

endmodule

bind nbk_link_tx nbk_link_tx_cover u_link_tx_cover (
    .clk         (clk),
    .rst         (rst),
    .boundary    (boundary),
    .mode_reg    (mode_reg),
    .s_loop_valid(s_loop_valid),
    .xoff_wait   (xoff_wait)
);

bind nbk_link_rx nbk_link_rx_cover u_link_rx_cover (
    .clk             (clk),
    .rst             (rst),
    .locked          (locked),
    .far_xoff        (far_xoff),
    .prbs_mode       (prbs_mode),
    .dec_valid       (dec_valid),
    .prbs_error_event(prbs_error_event)
);
