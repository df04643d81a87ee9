// Reset synchronizer: asynchronous assert, synchronous deassert
module nbk_reset_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    output wire rst
);

  // This is the one asynchronous reset in the design. It lets the reset
  // reach every flop while the clock is stopped, and its release is retimed
  // here so the active-high rst is used synchronously everywhere else.
  (* async_reg = "true" *) reg [STAGES-1:0] sync_rst_reg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_rst_reg <= {STAGES{1'b1}};
    end else begin
      sync_rst_reg <= {sync_rst_reg[STAGES-2:0], 1'b0};
    end
  end

  assign rst = sync_rst_reg[STAGES-1];

endmodule
