// 8b10b and CRC-8 of the link, for the gate-level testbench

localparam [7:0] K_IDLE = 8'hBC;
localparam [7:0] K_SOP_HIT = 8'h3C;
localparam [7:0] K_SOP_TAG = 8'hDC;
localparam [7:0] K_SOP_CTRL = 8'hFB;
localparam [7:0] K_SYNC = 8'h1C;
localparam [7:0] K_TRIG = 8'h5C;
localparam [7:0] K_PROBE_REPLY = 8'h7C;
localparam [7:0] K_XON = 8'h9C;
localparam [7:0] K_XOFF = 8'hF7;
localparam [7:0] K_PROBE = 8'hFD;
localparam [7:0] K_PROBE_ALL = 8'hFE;

function integer ones;
  input [9:0] value;
  integer i;
  begin
    ones = 0;
    for (i = 0; i < 10; i = i + 1) ones = ones + value[i];
  end
endfunction

// Code bits are [9:0] = a b c d e i f g h j, a sent first. The result is
// {running disparity after, code}, with 1 for positive disparity.
function [10:0] code_8b10b;
  input k;
  input [7:0] value;
  input rd;
  reg [4:0] x;
  reg [2:0] y;
  reg [5:0] six;
  reg [3:0] four;
  reg rd_six;
  reg rd_out;
  reg alternate;
  begin
    x = value[4:0];
    y = value[7:5];

    // 5b/6b, column of negative disparity
    case (x)
      5'd0: six = 6'b100111;
      5'd1: six = 6'b011101;
      5'd2: six = 6'b101101;
      5'd3: six = 6'b110001;
      5'd4: six = 6'b110101;
      5'd5: six = 6'b101001;
      5'd6: six = 6'b011001;
      5'd7: six = 6'b111000;
      5'd8: six = 6'b111001;
      5'd9: six = 6'b100101;
      5'd10: six = 6'b010101;
      5'd11: six = 6'b110100;
      5'd12: six = 6'b001101;
      5'd13: six = 6'b101100;
      5'd14: six = 6'b011100;
      5'd15: six = 6'b010111;
      5'd16: six = 6'b011011;
      5'd17: six = 6'b100011;
      5'd18: six = 6'b010011;
      5'd19: six = 6'b110010;
      5'd20: six = 6'b001011;
      5'd21: six = 6'b101010;
      5'd22: six = 6'b011010;
      5'd23: six = 6'b111010;
      5'd24: six = 6'b110011;
      5'd25: six = 6'b100110;
      5'd26: six = 6'b010110;
      5'd27: six = 6'b110110;
      5'd28: six = 6'b001110;
      5'd29: six = 6'b101110;
      5'd30: six = 6'b011110;
      default: six = 6'b101011;
    endcase
    if (k && x == 5'd28) six = 6'b001111;

    // D.07 is balanced but has a second form for positive disparity
    if (!k && x == 5'd7) begin
      six = rd ? 6'b000111 : 6'b111000;
      rd_six = rd;
    end else if (ones({4'd0, six}) == 3) begin
      rd_six = rd;
    end else begin
      six = rd ? ~six : six;
      rd_six = ~rd;
    end

    // 3b/4b, column of negative disparity after the 6b block
    if (k && x == 5'd28) begin
      case (y)
        3'd0: four = 4'b1011;
        3'd1: four = 4'b0110;
        3'd2: four = 4'b1010;
        3'd3: four = 4'b1100;
        3'd4: four = 4'b1101;
        3'd5: four = 4'b0101;
        3'd6: four = 4'b1001;
        default: four = 4'b0111;
      endcase
      four = rd_six ? ~four : four;
    end else begin
      alternate = y == 3'd7 && (k || (!rd_six && (x == 5'd17 || x == 5'd18 || x == 5'd20)) ||
                                (rd_six && (x == 5'd11 || x == 5'd13 || x == 5'd14)));
      case (y)
        3'd0: four = 4'b1011;
        3'd1: four = 4'b1001;
        3'd2: four = 4'b0101;
        3'd3: four = 4'b1100;
        3'd4: four = 4'b1101;
        3'd5: four = 4'b1010;
        3'd6: four = 4'b0110;
        default: four = alternate ? 4'b0111 : 4'b1110;
      endcase
      if (ones({6'd0, four}) != 2 || y == 3'd3) four = rd_six ? ~four : four;
    end
    rd_out = ones({6'd0, four}) == 2 ? rd_six : ~rd_six;

    code_8b10b = {rd_out, six, four};
  end
endfunction

// CRC-8 x^8 + x^2 + x + 1, initial value 0, most significant bit first
function [7:0] crc8_58;
  input [57:0] value;
  integer i;
  reg [7:0] crc;
  reg feedback;
  begin
    crc = 8'h00;
    for (i = 57; i >= 0; i = i - 1) begin
      feedback = crc[7] ^ value[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    crc8_58 = crc;
  end
endfunction

function [7:0] packet_crc;
  input [1:0] kind;
  input [63:0] packet;
  packet_crc = crc8_58({kind, packet[63:8]});
endfunction

// A field group's CRC over {K byte, d0, d1, d2}. Leading zeros leave a CRC
// with initial value 0 unchanged, so the packet CRC's loop serves.
function [7:0] group_crc;
  input [31:0] group;
  group_crc = crc8_58({26'd0, group});
endfunction
