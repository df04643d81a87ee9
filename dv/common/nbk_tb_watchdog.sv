// Cycle watchdog: ends a test that runs past +timeout=N cycles
module nbk_tb_watchdog #(
    parameter longint unsigned DEFAULT_CYCLES = 1000000
) (
    input logic clk
);

  longint unsigned limit_cycles;
  longint unsigned elapsed_cycles = 0;

  initial begin
    if (!$value$plusargs("timeout=%d", limit_cycles)) limit_cycles = DEFAULT_CYCLES;
  end

  always @(posedge clk) begin
    elapsed_cycles <= elapsed_cycles + 1;
    if (elapsed_cycles >= limit_cycles) begin
      $display("ERROR: watchdog expired after %0d cycles", limit_cycles);
      $fatal(1, "watchdog expired");
    end
  end

endmodule
