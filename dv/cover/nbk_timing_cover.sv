// Functional cover points of the timing unit
module nbk_timing_port_cover (
    input logic       clk,
    input logic       rst,
    input logic       is_reply,
    input logic       kg_valid,
    input logic [2:0] kg_type,
    input logic       port_up,
    input logic       port_reset,
    input logic [7:0] port_drift
);

  // Cycles before the first reset hold power-up state and reach nothing
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end
  wire active = reset_seen && !rst;

  // The receive phase moves after the port's last probe reply and before
  // the next SYNC arrives on the port
  logic       probed;
  logic       moved;
  logic [7:0] drift_last;

  always @(posedge clk) begin
    if (rst) begin
      probed     <= 1'b0;
      moved      <= 1'b0;
      drift_last <= 8'd0;
    end else begin
      drift_last <= port_drift;
      if (is_reply) begin
        probed <= 1'b1;
        moved  <= 1'b0;
      end else if (port_reset || !port_up) begin
        probed <= 1'b0;
        moved  <= 1'b0;
      end else if (probed && port_drift != drift_last) begin
        moved <= 1'b1;
      end
    end
  end

  c_repick_between_probe_and_sync :
  cover property (@(posedge clk) disable iff (!active) kg_valid && kg_type == 3'd0 && moved);

endmodule

bind nbk_timing_port nbk_timing_port_cover u_timing_port_cover (
    .clk       (clk),
    .rst       (rst),
    .is_reply  (is_reply),
    .kg_valid  (kg_valid),
    .kg_type   (kg_type),
    .port_up   (port_up),
    .port_reset(port_reset),
    .port_drift(port_drift)
);
