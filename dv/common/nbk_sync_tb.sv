// nbk_reset_sync and nbk_sync_2ff: latency in clock edges, and the
// asynchronous assertion of reset with the clock stopped
module nbk_sync_tb;

  `include "nbk_tb.svh"

  localparam int WIDTH = 8;
  localparam int RESETS = 200;

  logic             clk = 1'b0;
  logic             clock_enable = 1'b1;
  logic             rst_n = 1'b1;
  logic [WIDTH-1:0] async_in = '0;
  wire              rst_two;
  wire              rst_three;
  wire  [WIDTH-1:0] sync_out;

  always #5 if (clock_enable) clk = ~clk;

  nbk_tb_watchdog u_watchdog (.clk(clk));

  nbk_reset_sync u_reset_two (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst_two)
  );

  nbk_reset_sync #(
      .STAGES(3)
  ) u_reset_three (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst_three)
  );

  nbk_sync_2ff #(
      .WIDTH(WIDTH)
  ) u_sync (
      .clk     (clk),
      .async_in(async_in),
      .sync_out(sync_out)
  );

  // The input is sampled at each rising edge and shows two edges later
  logic        [WIDTH-1:0] sampled   [2];
  int unsigned             edges = 0;

  always @(posedge clk) begin
    if (edges >= 2) `NBK_CHECK_EQ(sync_out, sampled[1], "sync_out");
    sampled[1] <= sampled[0];
    sampled[0] <= async_in;
    edges      <= edges + 1;
  end

  always @(negedge clk) async_in = WIDTH'($urandom());

  initial begin
    void'($urandom(nbk_tb_pkg::tb_seed()));
    for (int round = 0; round < RESETS; round++) begin
      // Assert between edges, possibly with the clock stopped
      repeat ($urandom_range(9) + 1) #1;
      clock_enable = ($urandom_range(3) != 0);
      rst_n        = 1'b0;
      #1;
      `NBK_CHECK(rst_two && rst_three, "reset not asserted at once");
      repeat ($urandom_range(4)) #10;
      clock_enable = 1'b1;

      // Release just after an edge, then count edges until rst falls
      @(posedge clk);
      #1 rst_n = 1'b1;
      for (int edge_count = 1; edge_count <= 3; edge_count++) begin
        @(posedge clk);
        #1;
        `NBK_CHECK_EQ(rst_two, edge_count < 2, $sformatf("rst_two, edge %0d", edge_count));
        `NBK_CHECK_EQ(rst_three, edge_count < 3, $sformatf("rst_three, edge %0d", edge_count));
      end
      repeat ($urandom_range(5)) @(posedge clk);
    end
    `NBK_FINISH;
  end

endmodule
