// Planted fault: latch from an incomplete combinational assignment
// Expect: selection is not empty: t:$dlatch
module elab_latch (
    input  wire enable,
    input  wire data,
    output reg  held
);

  always @* begin
    if (enable) begin
      held = data;
    end
  end

endmodule
