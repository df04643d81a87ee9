// CRC-8 against polynomial long division and the CRC-8/SMBUS check value
module nbk_crc8_tb;

  `include "nbk_tb.svh"

  localparam int PACKET_W = 66;
  localparam int FIELD_W = 32;
  localparam int CHECK_W = 72;
  localparam int RESIDUE_W = 40;
  localparam int RANDOM_WORDS = 4000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  nbk_tb_watchdog u_watchdog (.clk(clk));

  logic [ PACKET_W-1:0] packet_data;
  logic [  FIELD_W-1:0] field_data;
  logic [  CHECK_W-1:0] check_data;
  logic [RESIDUE_W-1:0] residue_data;
  wire  [          7:0] packet_crc;
  wire  [          7:0] field_crc;
  wire  [          7:0] check_crc;
  wire  [          7:0] residue_crc;
  logic [          7:0] expected_crc;

  nbk_crc8 #(
      .DATA_W(PACKET_W)
  ) u_packet_crc (
      .data(packet_data),
      .crc (packet_crc)
  );

  nbk_crc8 #(
      .DATA_W(FIELD_W)
  ) u_field_crc (
      .data(field_data),
      .crc (field_crc)
  );

  nbk_crc8 #(
      .DATA_W(CHECK_W)
  ) u_check_crc (
      .data(check_data),
      .crc (check_crc)
  );

  nbk_crc8 #(
      .DATA_W(RESIDUE_W)
  ) u_residue_crc (
      .data(residue_data),
      .crc (residue_crc)
  );

  // Remainder of message * x^8 modulo x^8 + x^2 + x + 1
  function automatic logic [7:0] crc_reference(input logic [127:0] message, input int width);
    logic [135:0] dividend;
    dividend = {message, 8'h00};
    for (int position = width + 7; position >= 8; position--) begin
      if (dividend[position]) dividend[position-:9] = dividend[position-:9] ^ 9'h107;
    end
    return dividend[7:0];
  endfunction

  function automatic logic [127:0] random_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  initial begin
    void'($urandom(nbk_tb_pkg::tb_seed()));

    // CRC-8/SMBUS check value of "123456789"
    check_data = "123456789";
    #1;
    `NBK_CHECK_EQ(check_crc, 8'hF4, "CRC of \"123456789\"");

    // Corners
    packet_data = '0;
    field_data  = '0;
    #1;
    `NBK_CHECK_EQ(packet_crc, 8'h00, "packet CRC of zero");
    `NBK_CHECK_EQ(field_crc, 8'h00, "field CRC of zero");
    packet_data = '1;
    field_data  = '1;
    #1;
    `NBK_CHECK_EQ(packet_crc, crc_reference(128'(packet_data), PACKET_W), "packet CRC of ones");
    `NBK_CHECK_EQ(field_crc, crc_reference(128'(field_data), FIELD_W), "field CRC of ones");

    // One bit at a time
    for (int position = 0; position < PACKET_W; position++) begin
      packet_data = PACKET_W'(1) << position;
      #1;
      expected_crc = crc_reference(128'(packet_data), PACKET_W);
      `NBK_CHECK_EQ(packet_crc, expected_crc, $sformatf("packet CRC of bit %0d", position));
    end

    // Random packets and fields, and the zero residue of a field with its CRC
    for (int word = 0; word < RANDOM_WORDS; word++) begin
      packet_data = PACKET_W'(random_word());
      field_data  = FIELD_W'(random_word());
      #1;
      expected_crc = crc_reference(128'(packet_data), PACKET_W);
      `NBK_CHECK_EQ(packet_crc, expected_crc, $sformatf("packet CRC of %h", packet_data));
      expected_crc = crc_reference(128'(field_data), FIELD_W);
      `NBK_CHECK_EQ(field_crc, expected_crc, $sformatf("field CRC of %h", field_data));
      residue_data = {field_data, expected_crc};
      #1;
      `NBK_CHECK_EQ(residue_crc, 8'h00, $sformatf("residue of %h", residue_data));
    end

    `NBK_FINISH;
  end

endmodule
