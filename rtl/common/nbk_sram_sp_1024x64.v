// Single-port 1024 x 64 SRAM with one-cycle read latency. A cycle with ce
// and we writes, ce alone reads, and rdata holds between reads and during
// writes. Synthesis maps it to the IHP macro, simulation uses the model
// below, in which a word never written reads as X.
module nbk_sram_sp_1024x64 (
    input  wire        clk,
    input  wire        ce,
    input  wire        we,
    input  wire [ 9:0] addr,
    input  wire [63:0] wdata,
    output wire [63:0] rdata
);

`ifdef SYNTHESIS

  // BIST port tied off, all bits written, A_DLY at its recommended 1
  RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (ce),
      .A_WEN      (we),
      .A_REN      (~we),
      .A_ADDR     (addr),
      .A_DIN      (wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata),
      .A_BM       ({64{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(10'd0),
      .A_BIST_DIN (64'd0),
      .A_BIST_BM  (64'd0)
  );

`else

  reg [63:0] word_reg  [0:1023];
  reg [63:0] rdata_reg;

  always @(posedge clk) begin
    if (ce && we) begin
      word_reg[addr] <= wdata;
    end
    if (ce && !we) begin
      rdata_reg <= word_reg[addr];
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
