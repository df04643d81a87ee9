// Saturating event counter. A clear in the same cycle as an event leaves
// a count of one, because the clear is taken to come first.
module nbk_config_counter #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             clear,
    input  wire             increment,
    output wire [WIDTH-1:0] value
);

  reg  [WIDTH-1:0] count_reg;
  reg  [WIDTH-1:0] count_next;
  wire [WIDTH-1:0] count_base = clear ? {WIDTH{1'b0}} : count_reg;

  always @* begin
    count_next = count_base;
    if (increment && !(&count_base)) begin
      count_next = count_base + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {WIDTH{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign value = count_reg;

endmodule
