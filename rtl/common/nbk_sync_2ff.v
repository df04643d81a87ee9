// Two-flop synchronizer for level signals from another clock domain
module nbk_sync_2ff #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] async_in,
    output wire [WIDTH-1:0] sync_out
);

  // No reset, so nothing but the input can reach the metastable first stage.
  (* async_reg = "true" *)
  reg [WIDTH-1:0] sync_meta_reg;
  (* async_reg = "true" *)
  reg [WIDTH-1:0] sync_out_reg;

  always @(posedge clk) begin
    sync_meta_reg <= async_in;
    sync_out_reg  <= sync_meta_reg;
  end

  assign sync_out = sync_out_reg;

endmodule
