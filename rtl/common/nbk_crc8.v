// CRC-8 over a DATA_W-bit word in one cycle, most significant bit first,
// no reflection and no final XOR
module nbk_crc8 #(
    parameter integer DATA_W = 64
) (
    input  wire [DATA_W-1:0] data,
    output wire [       7:0] crc
);

  `include "nbk_defs.vh"

  reg     [7:0] crc_value;
  reg           feedback;
  integer       bit_index;

  always @* begin
    crc_value = NBK_CRC_INIT;
    for (bit_index = DATA_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      feedback  = crc_value[7] ^ data[bit_index];
      crc_value = {crc_value[6:0], 1'b0} ^ (feedback ? NBK_CRC_POLY : 8'h00);
    end
  end

  assign crc = crc_value;

endmodule
