// 8b10b encoder, IEEE 802.3 clause 36 tables, combinational
module nbk_8b10b_enc (
    input  wire [7:0] data,
    input  wire       k,
    input  wire       rd_in,
    output wire [9:0] code,
    output wire       rd_out
);

  // code[9] is bit a, sent first; rd = 1 means positive running disparity
  localparam [4:0] X_K28 = 5'd28;

  wire [4:0] x_value = data[4:0];
  wire [2:0] y_value = data[7:5];
  wire       is_k28 = k && (x_value == X_K28);

  reg  [5:0] code6_minus;
  reg        code6_flips;
  reg  [3:0] code4_minus;
  reg        code4_flips;
  reg        use_alt7;
  reg  [5:0] code6;
  reg  [3:0] code4;
  reg        rd_mid;
  reg        rd_end;

  // 5b/6b, RD- column and whether the RD+ code is the complement
  always @* begin
    code6_flips = 1'b1;
    case (x_value)
      5'd0:    code6_minus = 6'b100111;
      5'd1:    code6_minus = 6'b011101;
      5'd2:    code6_minus = 6'b101101;
      5'd3: begin
        code6_minus = 6'b110001;
        code6_flips = 1'b0;
      end
      5'd4:    code6_minus = 6'b110101;
      5'd5: begin
        code6_minus = 6'b101001;
        code6_flips = 1'b0;
      end
      5'd6: begin
        code6_minus = 6'b011001;
        code6_flips = 1'b0;
      end
      5'd7:    code6_minus = 6'b111000;
      5'd8:    code6_minus = 6'b111001;
      5'd9: begin
        code6_minus = 6'b100101;
        code6_flips = 1'b0;
      end
      5'd10: begin
        code6_minus = 6'b010101;
        code6_flips = 1'b0;
      end
      5'd11: begin
        code6_minus = 6'b110100;
        code6_flips = 1'b0;
      end
      5'd12: begin
        code6_minus = 6'b001101;
        code6_flips = 1'b0;
      end
      5'd13: begin
        code6_minus = 6'b101100;
        code6_flips = 1'b0;
      end
      5'd14: begin
        code6_minus = 6'b011100;
        code6_flips = 1'b0;
      end
      5'd15:   code6_minus = 6'b010111;
      5'd16:   code6_minus = 6'b011011;
      5'd17: begin
        code6_minus = 6'b100011;
        code6_flips = 1'b0;
      end
      5'd18: begin
        code6_minus = 6'b010011;
        code6_flips = 1'b0;
      end
      5'd19: begin
        code6_minus = 6'b110010;
        code6_flips = 1'b0;
      end
      5'd20: begin
        code6_minus = 6'b001011;
        code6_flips = 1'b0;
      end
      5'd21: begin
        code6_minus = 6'b101010;
        code6_flips = 1'b0;
      end
      5'd22: begin
        code6_minus = 6'b011010;
        code6_flips = 1'b0;
      end
      5'd23:   code6_minus = 6'b111010;
      5'd24:   code6_minus = 6'b110011;
      5'd25: begin
        code6_minus = 6'b100110;
        code6_flips = 1'b0;
      end
      5'd26: begin
        code6_minus = 6'b010110;
        code6_flips = 1'b0;
      end
      5'd27:   code6_minus = 6'b110110;
      5'd28: begin
        code6_minus = 6'b001110;
        code6_flips = 1'b0;
      end
      5'd29:   code6_minus = 6'b101110;
      5'd30:   code6_minus = 6'b011110;
      default: code6_minus = 6'b101011;
    endcase

    if (is_k28) begin
      code6_minus = 6'b001111;
      code6_flips = 1'b1;
    end
  end

  // Disparity after the 6b sub-block. Only the unbalanced codes change it.
  always @* begin
    code6  = (rd_in && code6_flips) ? ~code6_minus : code6_minus;
    rd_mid = (code6_flips && (x_value != 5'd7 || is_k28)) ? ~rd_in : rd_in;
  end

  // 3b/4b, with the alternate .7 where a run of five would cross the sub-blocks
  always @* begin
    use_alt7 = k || (!rd_mid && (x_value == 5'd17 || x_value == 5'd18 || x_value == 5'd20)) ||
        (rd_mid && (x_value == 5'd11 || x_value == 5'd13 || x_value == 5'd14));
    code4_flips = 1'b1;
    case (y_value)
      3'd0:    code4_minus = 4'b1011;
      3'd1: begin
        code4_minus = 4'b1001;
        code4_flips = 1'b0;
      end
      3'd2: begin
        code4_minus = 4'b0101;
        code4_flips = 1'b0;
      end
      3'd3:    code4_minus = 4'b1100;
      3'd4:    code4_minus = 4'b1101;
      3'd5: begin
        code4_minus = 4'b1010;
        code4_flips = 1'b0;
      end
      3'd6: begin
        code4_minus = 4'b0110;
        code4_flips = 1'b0;
      end
      default: code4_minus = use_alt7 ? 4'b0111 : 4'b1110;
    endcase

    // K28 inverts its balanced 4b codes after the RD- form of the 6b code
    if (is_k28 && !code4_flips) begin
      code4 = rd_mid ? code4_minus : ~code4_minus;
    end else begin
      code4 = (rd_mid && code4_flips) ? ~code4_minus : code4_minus;
    end

    rd_end = (code4_flips && y_value != 3'd3) ? ~rd_mid : rd_mid;
  end

  assign code   = {code6, code4};
  assign rd_out = rd_end;

endmodule
