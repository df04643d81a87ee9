// nbk_fifo at three depths under random traffic, clears and resets
module nbk_fifo_tb;

  `include "nbk_tb.svh"

  localparam int WIDTH = 16;
  localparam int LANES = 3;
  localparam int DEPTHS[LANES] = '{1, 5, 8};
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  nbk_tb_watchdog u_watchdog (.clk(clk));

  int unsigned popped[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int DEPTH = DEPTHS[lane];
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic                      clear = 1'b0;
    logic                      s_valid = 1'b0;
    logic                      s_ready;
    logic        [  WIDTH-1:0] s_data = '0;
    logic                      m_valid;
    logic                      m_ready = 1'b0;
    logic        [  WIDTH-1:0] m_data;
    logic        [COUNT_W-1:0] count;
    logic        [  WIDTH-1:0] expected          [$];
    int unsigned               send_percent = 50;
    int unsigned               take_percent = 50;

    nbk_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk    (clk),
        .rst    (rst),
        .clear  (clear),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data),
        .count  (count)
    );

    // Stimulus on the falling edge; a held s_valid keeps its data
    always @(negedge clk) begin
      if ($urandom_range(999) < 10) begin
        send_percent = $urandom_range(100);
        take_percent = $urandom_range(100);
      end
      if (!(s_valid && !s_ready) || rst) begin
        s_valid = ($urandom_range(99) < send_percent);
        s_data  = WIDTH'($urandom());
      end
      m_ready = ($urandom_range(99) < take_percent);
      clear   = ($urandom_range(999) < 3);
    end

    // Reference queue
    logic rst_previous = 1'b1;

    always @(posedge clk) begin
      rst_previous <= rst;
      if (rst) begin
        expected.delete();
        `NBK_CHECK(!s_ready, $sformatf("depth %0d: s_ready in reset", DEPTH));
        if (rst_previous) `NBK_CHECK(!m_valid, $sformatf("depth %0d: m_valid in reset", DEPTH));
      end else begin
        `NBK_CHECK_EQ(count, COUNT_W'(expected.size()), $sformatf("depth %0d: count", DEPTH));
        `NBK_CHECK_EQ(s_ready, expected.size() < DEPTH, $sformatf("depth %0d: s_ready", DEPTH));
        `NBK_CHECK_EQ(m_valid, expected.size() != 0, $sformatf("depth %0d: m_valid", DEPTH));
        if (m_valid && m_ready) begin
          `NBK_CHECK_EQ(m_data, expected[0], $sformatf("depth %0d: m_data", DEPTH));
          void'(expected.pop_front());
          popped[lane]++;
        end
        if (clear) expected.delete();
        if (s_valid && s_ready) expected.push_back(s_data);
      end
    end
  end

  // Reset at the start and twice in mid-traffic
  initial begin
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    repeat (CYCLES / 3) @(posedge clk);
    rst <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
    repeat (CYCLES / 3) @(posedge clk);
    rst <= 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (CYCLES / 3) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      `NBK_CHECK(popped[lane] > CYCLES / 20, $sformatf("lane %0d took %0d", lane, popped[lane]));
    end
    `NBK_FINISH;
  end

endmodule
