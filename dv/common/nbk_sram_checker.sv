// Assertions for nbk_sram_sp_1024x64, bound into every instance
module nbk_sram_checker (
    input logic       clk,
    input logic       ce,
    input logic       we,
    input logic [9:0] addr
);

  assert property (@(posedge clk) !$isunknown(ce))
  else $error("nbk_sram: ce is unknown");

  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}))
  else $error("nbk_sram: we or addr unknown while ce is high");

endmodule

bind nbk_sram_sp_1024x64 nbk_sram_checker u_sram_checker (
    .clk (clk),
    .ce  (ce),
    .we  (we),
    .addr(addr)
);
