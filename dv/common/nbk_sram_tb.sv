// nbk_sram_sp_1024x64 against a reference array: writes, reads one cycle
// later, and rdata held through writes and idle cycles
module nbk_sram_tb;

  `include "nbk_tb.svh"

  localparam int OPERATIONS = 20000;

  logic               clk = 1'b0;
  logic               ce = 1'b0;
  logic               we = 1'b0;
  logic        [ 9:0] addr = '0;
  logic        [63:0] wdata = '0;
  wire         [63:0] rdata;

  logic        [63:0] reference             [1024];
  bit                 written               [1024];
  logic        [63:0] expected;
  bit                 expected_known = 1'b0;
  int unsigned        reads_checked = 0;

  always #5 clk = ~clk;

  nbk_tb_watchdog u_watchdog (.clk(clk));

  nbk_sram_sp_1024x64 u_sram (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Most traffic on a few words so reads mostly find written data
  function automatic logic [9:0] pick_address();
    if ($urandom_range(3) != 0) return 10'($urandom_range(15));
    return 10'($urandom());
  endfunction

  initial begin
    void'($urandom(nbk_tb_pkg::tb_seed()));
    @(negedge clk);
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      ce    = ($urandom_range(99) < 80);
      we    = ($urandom_range(1) == 0);
      addr  = pick_address();
      wdata = {$urandom(), $urandom()};
      @(posedge clk);
      if (ce && we) begin
        reference[addr] = wdata;
        written[addr]   = 1'b1;
      end else if (ce) begin
        expected       = reference[addr];
        expected_known = written[addr];
      end
      @(negedge clk);
      if (expected_known) begin
        `NBK_CHECK_EQ(rdata, expected, $sformatf("rdata after reading %0d", addr));
        reads_checked++;
      end
      ce = 1'b0;
      we = $urandom_range(1) == 1;
    end
    `NBK_CHECK(reads_checked > OPERATIONS / 4, $sformatf("only %0d reads checked", reads_checked));
    `NBK_FINISH;
  end

endmodule
