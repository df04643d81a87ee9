// 8b10b decoder with running disparity, IEEE 802.3 clause 36 tables
//
// The code-group is looked up sub-block by sub-block and then encoded again
// from both running disparities. A match with the current disparity is a good
// character, a match with the other one a disparity error and no match a code
// error. On a realigning comma the disparity is taken from the comma itself.
module nbk_8b10b_dec (
    input  wire       clk,
    input  wire       rst,
    input  wire       s_valid,
    input  wire [9:0] s_code,
    input  wire       s_resync,
    output wire       m_valid,
    output wire [7:0] m_data,
    output wire       m_k,
    output wire       m_code_error,
    output wire       m_disp_error
);

  localparam [5:0] K28_MINUS = 6'b001111;
  localparam [5:0] K28_PLUS = 6'b110000;

  wire [5:0] code6 = s_code[9:4];
  wire [3:0] code4_raw = s_code[3:0];
  wire [3:0] code4 = (code6 == K28_PLUS) ? ~code4_raw : code4_raw;
  wire       is_k28 = (code6 == K28_MINUS) || (code6 == K28_PLUS);
  wire       is_alt7 = (code4_raw == 4'b0111) || (code4_raw == 4'b1000);

  reg  [4:0] x_value;
  reg  [2:0] y_value;
  reg        is_k;
  reg        rd_reg;
  reg        rd_next;
  reg        valid_reg;
  reg  [7:0] data_reg;
  reg        k_reg;
  reg        code_error_reg;
  reg        disp_error_reg;

  wire [9:0] code_minus;
  wire [9:0] code_plus;
  wire       rd_after_minus;
  wire       rd_after_plus;

  // 6b lookup
  always @* begin
    case (code6)
      6'b000101: x_value = 5'd23;
      6'b000110: x_value = 5'd8;
      6'b000111: x_value = 5'd7;
      6'b001001: x_value = 5'd27;
      6'b001010: x_value = 5'd4;
      6'b001011: x_value = 5'd20;
      6'b001100: x_value = 5'd24;
      6'b001101: x_value = 5'd12;
      6'b001110: x_value = 5'd28;
      6'b001111: x_value = 5'd28;
      6'b010001: x_value = 5'd29;
      6'b010010: x_value = 5'd2;
      6'b010011: x_value = 5'd18;
      6'b010100: x_value = 5'd31;
      6'b010101: x_value = 5'd10;
      6'b010110: x_value = 5'd26;
      6'b010111: x_value = 5'd15;
      6'b011000: x_value = 5'd0;
      6'b011001: x_value = 5'd6;
      6'b011010: x_value = 5'd22;
      6'b011011: x_value = 5'd16;
      6'b011100: x_value = 5'd14;
      6'b011101: x_value = 5'd1;
      6'b011110: x_value = 5'd30;
      6'b100001: x_value = 5'd30;
      6'b100010: x_value = 5'd1;
      6'b100011: x_value = 5'd17;
      6'b100100: x_value = 5'd16;
      6'b100101: x_value = 5'd9;
      6'b100110: x_value = 5'd25;
      6'b100111: x_value = 5'd0;
      6'b101000: x_value = 5'd15;
      6'b101001: x_value = 5'd5;
      6'b101010: x_value = 5'd21;
      6'b101011: x_value = 5'd31;
      6'b101100: x_value = 5'd13;
      6'b101101: x_value = 5'd2;
      6'b101110: x_value = 5'd29;
      6'b110000: x_value = 5'd28;
      6'b110001: x_value = 5'd3;
      6'b110010: x_value = 5'd19;
      6'b110011: x_value = 5'd24;
      6'b110100: x_value = 5'd11;
      6'b110101: x_value = 5'd4;
      6'b110110: x_value = 5'd27;
      6'b111000: x_value = 5'd7;
      6'b111001: x_value = 5'd8;
      6'b111010: x_value = 5'd23;
      default:   x_value = 5'd0;
    endcase
  end

  // 4b lookup
  always @* begin
    case (code4)
      4'b1011, 4'b0100: y_value = 3'd0;
      4'b1001:          y_value = 3'd1;
      4'b0101:          y_value = 3'd2;
      4'b1100, 4'b0011: y_value = 3'd3;
      4'b1101, 4'b0010: y_value = 3'd4;
      4'b1010:          y_value = 3'd5;
      4'b0110:          y_value = 3'd6;
      default:          y_value = 3'd7;
    endcase
    is_k = is_k28 || (is_alt7 && (x_value == 5'd23 || x_value == 5'd27 ||
        x_value == 5'd29 || x_value == 5'd30));
  end

  // Encode again from both disparities
  nbk_8b10b_enc u_check_minus (
      .data  ({y_value, x_value}),
      .k     (is_k),
      .rd_in (1'b0),
      .code  (code_minus),
      .rd_out(rd_after_minus)
  );

  nbk_8b10b_enc u_check_plus (
      .data  ({y_value, x_value}),
      .k     (is_k),
      .rd_in (1'b1),
      .code  (code_plus),
      .rd_out(rd_after_plus)
  );

  wire match_minus = (s_code == code_minus);
  wire match_plus = (s_code == code_plus);
  wire match_current = rd_reg ? match_plus : match_minus;
  wire match_other = rd_reg ? match_minus : match_plus;
  wire code_error = !match_minus && !match_plus;
  wire disp_error = !s_resync && !match_current && match_other;

  // Disparity of an invalid code-group, sub-block by sub-block
  wire [2:0] ones6 = {2'b00, code6[5]} + {2'b00, code6[4]} + {2'b00, code6[3]} +
      {2'b00, code6[2]} + {2'b00, code6[1]} + {2'b00, code6[0]};
  wire [2:0] ones4 = {2'b00, code4_raw[3]} + {2'b00, code4_raw[2]} +
      {2'b00, code4_raw[1]} + {2'b00, code4_raw[0]};
  reg rd_sub6;

  always @* begin
    if (ones6 > 3'd3 || code6 == 6'b000111) begin
      rd_sub6 = 1'b1;
    end else if (ones6 < 3'd3 || code6 == 6'b111000) begin
      rd_sub6 = 1'b0;
    end else begin
      rd_sub6 = rd_reg;
    end

    if (s_resync && match_minus) begin
      rd_next = rd_after_minus;
    end else if (s_resync && match_plus) begin
      rd_next = rd_after_plus;
    end else if (match_current) begin
      rd_next = rd_reg ? rd_after_plus : rd_after_minus;
    end else if (match_other) begin
      rd_next = rd_reg ? rd_after_minus : rd_after_plus;
    end else if (ones4 > 3'd2 || code4_raw == 4'b0011) begin
      rd_next = 1'b1;
    end else if (ones4 < 3'd2 || code4_raw == 4'b1100) begin
      rd_next = 1'b0;
    end else begin
      rd_next = rd_sub6;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_reg         <= 1'b0;
      valid_reg      <= 1'b0;
      data_reg       <= 8'h00;
      k_reg          <= 1'b0;
      code_error_reg <= 1'b0;
      disp_error_reg <= 1'b0;
    end else begin
      valid_reg <= s_valid;
      if (s_valid) begin
        rd_reg         <= rd_next;
        data_reg       <= {y_value, x_value};
        k_reg          <= is_k && !code_error;
        code_error_reg <= code_error;
        disp_error_reg <= disp_error;
      end
    end
  end

  assign m_valid      = valid_reg;
  assign m_data       = data_reg;
  assign m_k          = k_reg;
  assign m_code_error = code_error_reg;
  assign m_disp_error = disp_error_reg;

endmodule
