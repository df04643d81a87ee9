// Control case: registers, a FIFO and a CRC with nothing wrong
// Expect: clean
module elab_clean (
    input  wire       clk,
    input  wire       rst,
    input  wire       s_valid,
    output wire       s_ready,
    input  wire [7:0] s_data,
    output wire       m_valid,
    input  wire       m_ready,
    output wire [7:0] m_data,
    output wire [7:0] crc
);

  wire [2:0] level;
  reg  [7:0] crc_reg;
  wire [7:0] crc_value;

  nbk_fifo #(
      .WIDTH(8),
      .DEPTH(5)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (level)
  );

  nbk_crc8 #(
      .DATA_W(11)
  ) u_crc (
      .data({level, m_data}),
      .crc (crc_value)
  );

  always @(posedge clk) begin
    if (rst) begin
      crc_reg <= 8'h00;
    end else begin
      crc_reg <= crc_value;
    end
  end

  assign crc = crc_reg;

endmodule
