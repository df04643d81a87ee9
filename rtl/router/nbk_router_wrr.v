// Weighted round-robin over the upstream-bound inputs
//
// Input 0 is the local source with weight 1, input 1 + p is the data FIFO of
// port p with the weight byte of that port (0 counts as 1). The current input
// keeps the grant while it has packets and credit left, otherwise the grant
// moves to the next requesting input in order, so empty inputs are skipped.
// The grant is combinational and the state moves only when it is used.
module nbk_router_wrr (
    input  wire        clk,
    input  wire        rst,
    input  wire [ 4:0] request,
    input  wire [31:0] weight,
    input  wire        advance,
    output reg  [ 4:0] grant
);

  `include "nbk_defs.vh"

  localparam integer INPUTS = NBK_NUM_PORTS + 1;
  localparam integer INDEX_W = 3;
  localparam integer CREDIT_W = 8;
  localparam [INDEX_W-1:0] LAST_INPUT = NBK_NUM_PORTS[INDEX_W-1:0];

  reg     [ INDEX_W-1:0] current_reg;
  reg     [CREDIT_W-1:0] credit_reg;
  reg     [ INDEX_W-1:0] next_input;
  reg                    next_found;
  reg     [ INDEX_W-1:0] candidate;
  reg     [CREDIT_W-1:0] next_weight;
  integer                step;
  integer                port;

  wire                   stay = request[current_reg] && (credit_reg != {CREDIT_W{1'b0}});

  // Next requesting input after the current one, the current one last
  always @* begin
    next_input = current_reg;
    next_found = 1'b0;
    candidate  = current_reg;
    for (step = 1; step <= INPUTS; step = step + 1) begin
      candidate = (candidate == LAST_INPUT) ? {INDEX_W{1'b0}} : candidate + 1'b1;
      if (!next_found && request[candidate]) begin
        next_found = 1'b1;
        next_input = candidate;
      end
    end
  end

  // Credit of a new turn
  always @* begin
    next_weight = 8'd1;
    for (port = 0; port < NBK_NUM_PORTS; port = port + 1) begin
      if (next_input == port[INDEX_W-1:0] + 1'b1) begin
        next_weight = weight[port*CREDIT_W+:CREDIT_W];
      end
    end
    if (next_weight == {CREDIT_W{1'b0}}) begin
      next_weight = 8'd1;
    end
  end

  always @* begin
    grant = {INPUTS{1'b0}};
    if (stay) begin
      grant[current_reg] = 1'b1;
    end else if (next_found) begin
      grant[next_input] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      current_reg <= LAST_INPUT;
      credit_reg  <= {CREDIT_W{1'b0}};
    end else if (advance) begin
      if (stay) begin
        credit_reg <= credit_reg - 1'b1;
      end else if (next_found) begin
        current_reg <= next_input;
        credit_reg  <= next_weight - 1'b1;
      end
    end
  end

endmodule
