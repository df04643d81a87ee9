// Reference 8b10b codec and CRC-8 for the link testbench
package nbk_link_codec_pkg;

`include "nbk_defs.vh"

  // Code bits are held as [9:0] = a b c d e i f g h j, bit a sent first
  typedef struct packed {
    bit code_err;
    bit disp_err;
    bit k;
    bit [7:0] byte_value;
    bit rd_out;
  } decode_t;

  // 5b/6b codes abcdei for negative running disparity, D.0 to D.31
  localparam bit [5:0] SIX_NEG[32] = '{
      6'b100111, 6'b011101, 6'b101101, 6'b110001, 6'b110101, 6'b101001, 6'b011001, 6'b111000,
      6'b111001, 6'b100101, 6'b010101, 6'b110100, 6'b001101, 6'b101100, 6'b011100, 6'b010111,
      6'b011011, 6'b100011, 6'b010011, 6'b110010, 6'b001011, 6'b101010, 6'b011010, 6'b111010,
      6'b110011, 6'b100110, 6'b010110, 6'b110110, 6'b001110, 6'b101110, 6'b011110, 6'b101011};

  // 3b/4b codes fghj for negative running disparity, D.x.0 to D.x.P7
  localparam bit [3:0] FOUR_NEG[8] = '{4'b1011, 4'b1001, 4'b0101, 4'b1100, 4'b1101, 4'b1010,
                                        4'b0110, 4'b1110};
  localparam bit [3:0] FOUR_A7_NEG = 4'b0111;

  bit table_ready = 0;
  bit dec_valid[2][1024];
  bit dec_k[2][1024];
  bit [7:0] dec_byte[2][1024];
  bit six_valid[2][64];
  bit four_valid[2][16];

  function automatic int ones(bit [9:0] value, int width);
    int count = 0;
    for (int i = 0; i < width; i++) count += value[i];
    return count;
  endfunction

  // Every K-character of the code, including K28.7 which the link never sends
  function automatic bit is_k_code(bit [7:0] value);
    if (value[4:0] == 5'd28) return 1;
    return value[7:5] == 3'd7 && (value[4:0] == 5'd23 || value[4:0] == 5'd27 ||
                                  value[4:0] == 5'd29 || value[4:0] == 5'd30);
  endfunction

  function automatic bit [9:0] encode(bit k, bit [7:0] value, bit rd_in, output bit rd_out);
    bit [4:0] x = value[4:0];
    bit [2:0] y = value[7:5];
    bit [5:0] six_base, six;
    bit [3:0] four_base, four;
    bit rd_six, alternate;

    // 6b sub-block
    six_base = (k && x == 5'd28) ? 6'b001111 : SIX_NEG[x];
    if (ones({4'b0, six_base}, 6) == 3) begin
      six = (!k && x == 5'd7 && rd_in) ? 6'b000111 : six_base;
      rd_six = rd_in;
    end else begin
      six = rd_in ? ~six_base : six_base;
      rd_six = !rd_in;
    end

    // 4b sub-block
    alternate = (y == 3'd7) && (k || (!rd_six && (x == 5'd17 || x == 5'd18 || x == 5'd20)) ||
                                (rd_six && (x == 5'd11 || x == 5'd13 || x == 5'd14)));
    four_base = alternate ? FOUR_A7_NEG : FOUR_NEG[y];
    if (k && x == 5'd28 && (y == 3'd1 || y == 3'd2 || y == 3'd5 || y == 3'd6)) begin
      four = rd_six ? four_base : ~four_base;
      rd_out = rd_six;
    end else if (y == 3'd3) begin
      four = rd_six ? 4'b0011 : 4'b1100;
      rd_out = rd_six;
    end else if (ones({6'b0, four_base}, 4) == 2) begin
      four = four_base;
      rd_out = rd_six;
    end else begin
      four = rd_six ? ~four_base : four_base;
      rd_out = !rd_six;
    end
    return {six, four};
  endfunction

  // Running disparity after a received code, by the sub-block rule
  function automatic bit rd_after_six(bit [5:0] six, bit rd_in);
    int count = ones({4'b0, six}, 6);
    if (count > 3) return 1;
    if (count < 3) return 0;
    if (six == 6'b000111) return 1;
    if (six == 6'b111000) return 0;
    return rd_in;
  endfunction

  function automatic bit rd_after_four(bit [3:0] four, bit rd_in);
    int count = ones({6'b0, four}, 4);
    if (count > 2) return 1;
    if (count < 2) return 0;
    if (four == 4'b0011) return 1;
    if (four == 4'b1100) return 0;
    return rd_in;
  endfunction

  function automatic bit rd_after(bit [9:0] code, bit rd_in);
    return rd_after_four(code[3:0], rd_after_six(code[9:4], rd_in));
  endfunction

  function automatic void build_tables();
    bit [9:0] code;
    bit rd_out;
    if (table_ready) return;
    for (int rd = 0; rd < 2; rd++) begin
      for (int kk = 0; kk < 2; kk++) begin
        for (int value = 0; value < 256; value++) begin
          if (kk == 1 && !is_k_code(8'(value))) continue;
          code = encode(kk[0], 8'(value), rd[0], rd_out);
          if (dec_valid[rd][code]) $fatal(1, "codec table: code %b given twice", code);
          dec_valid[rd][code] = 1;
          dec_k[rd][code] = kk[0];
          dec_byte[rd][code] = 8'(value);
          six_valid[rd][code[9:4]] = 1;
          four_valid[rd_after_six(code[9:4], rd[0])][code[3:0]] = 1;
        end
      end
    end
    table_ready = 1;
  endfunction

  // A code missing from both columns is a code error, a code found only in
  // the other column a disparity error
  function automatic decode_t decode(bit [9:0] code, bit rd_in);
    decode_t result;
    build_tables();
    result = '0;
    if (dec_valid[rd_in][code]) begin
      result.k = dec_k[rd_in][code];
      result.byte_value = dec_byte[rd_in][code];
    end else if (dec_valid[!rd_in][code]) begin
      result.disp_err = 1;
      result.k = dec_k[!rd_in][code];
      result.byte_value = dec_byte[!rd_in][code];
    end else begin
      result.code_err = 1;
    end
    result.rd_out = rd_after(code, rd_in);
    return result;
  endfunction

  // A decoder that checks the two sub-blocks apart gives the same verdict
  function automatic bit verdict_is_clean(bit [9:0] code, bit rd_in);
    decode_t whole = decode(code, rd_in);
    bit rd_six = rd_after_six(code[9:4], rd_in);
    bit sub_code = !(six_valid[0][code[9:4]] || six_valid[1][code[9:4]]) ||
                   !(four_valid[0][code[3:0]] || four_valid[1][code[3:0]]);
    bit sub_disp = !sub_code && (!six_valid[rd_in][code[9:4]] || !four_valid[rd_six][code[3:0]]);
    return whole.code_err == sub_code && whole.disp_err == sub_disp;
  endfunction

  function automatic bit is_comma_bits(bit [6:0] bits);
    return bits == 7'b0011111 || bits == 7'b1100000;
  endfunction

  // Flip classes for placed bit errors
  localparam int FLIP_SUBSTITUTE = 0;
  localparam int FLIP_DISPARITY = 1;
  localparam int FLIP_CODE = 2;

  // Bit of a code (0 = a) whose flip gives the wanted class with a clean
  // verdict and creates no comma with the character before it. Only bits a
  // to d are tried, so no comma can reach into the next character.
  function automatic int pick_flip(bit [9:0] previous, bit [9:0] code, bit rd_in, int wanted,
                                   int first_choice);
    bit [19:0] stream;
    bit [9:0] flipped;
    decode_t result, original;
    bit comma_made;
    int position;
    original = decode(code, rd_in);
    for (int attempt = 0; attempt < 4; attempt++) begin
      position = (first_choice + attempt) % 4;
      flipped = code ^ (10'h200 >> position);
      if (!verdict_is_clean(flipped, rd_in)) continue;
      result = decode(flipped, rd_in);
      case (wanted)
        FLIP_SUBSTITUTE:
        if (result.code_err || result.disp_err || result.k != original.k) continue;
        FLIP_DISPARITY: if (result.code_err || !result.disp_err) continue;
        default: if (!result.code_err) continue;
      endcase
      stream = {previous, flipped};
      comma_made = 0;
      for (int start = 4; start <= 13; start++) begin
        if (start == 10 && is_comma_bits(code[9:3])) continue;
        if (is_comma_bits(stream[19-start-:7])) comma_made = 1;
      end
      if (comma_made) continue;
      return position;
    end
    return -1;
  endfunction

  // A comma starting inside the previous character or straddling the boundary
  function automatic bit makes_false_comma(bit [9:0] previous, bit [9:0] code);
    bit [19:0] stream = {previous, code};
    for (int start = 1; start <= 13; start++) begin
      if (start == 10) continue;
      if (is_comma_bits(stream[19-start-:7])) return 1;
    end
    return 0;
  endfunction

  // PRBS-7, x^7 + x^6 + 1: the state holds the last seven sequence bits,
  // newest in bit 0, and a character carries eight, the earliest in bit 7
  // Returns {state after, character}
  function automatic bit [14:0] prbs_step(bit [6:0] state);
    bit [7:0] value;
    for (int i = 7; i >= 0; i--) begin
      value[i] = state[6] ^ state[5];
      state = {state[5:0], value[i]};
    end
    return {state, value};
  endfunction

  function automatic bit [7:0] prbs_char_after(bit [6:0] state);
    bit [14:0] step = prbs_step(state);
    return step[7:0];
  endfunction

  function automatic int bits_set(bit [7:0] value);
    int count = 0;
    for (int i = 0; i < 8; i++) count += value[i];
    return count;
  endfunction

  // CRC-8 over the top n bits of value, most significant bit first
  function automatic bit [7:0] crc8(bit [63:0] value, int n);
    bit [7:0] crc = NBK_CRC_INIT;
    bit feedback;
    for (int i = n - 1; i >= 0; i--) begin
      feedback = crc[7] ^ value[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ NBK_CRC_POLY;
    end
    return crc;
  endfunction

  function automatic bit [7:0] packet_crc(bit [1:0] kind, bit [63:0] packet);
    return crc8({6'b0, kind, packet[63:8]}, 58);
  endfunction

  function automatic bit [7:0] field_crc(bit [7:0] k_byte, bit [7:0] d0, bit [7:0] d1,
                                         bit [7:0] d2);
    return crc8({32'b0, k_byte, d0, d1, d2}, 32);
  endfunction

  function automatic bit [7:0] sop_code(bit [1:0] kind);
    case (kind)
      NBK_KIND_HIT: return NBK_K_SOP_HIT;
      NBK_KIND_TAG: return NBK_K_SOP_TAG;
      default: return NBK_K_SOP_CTRL;
    endcase
  endfunction

  function automatic string char_name(bit k, bit [7:0] value);
    if (!k) return $sformatf("D%02h", value);
    case (value)
      NBK_K_IDLE: return "IDLE";
      NBK_K_SOP_HIT: return "SOP_HIT";
      NBK_K_SOP_TAG: return "SOP_TAG";
      NBK_K_SOP_CTRL: return "SOP_CTRL";
      NBK_K_SYNC: return "SYNC";
      NBK_K_TRIG: return "TRIG";
      NBK_K_PROBE_REPLY: return "PROBE_REPLY";
      NBK_K_XON: return "XON";
      NBK_K_XOFF: return "XOFF";
      NBK_K_PROBE: return "PROBE";
      NBK_K_PROBE_ALL: return "PROBE_ALL";
      default: return $sformatf("K%02h", value);
    endcase
  endfunction

endpackage
