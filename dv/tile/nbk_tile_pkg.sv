`timescale 1ps / 1ps

// Tile testbench types, line coding, CRC and shared control
package nbk_tile_pkg;

`include "nbk_defs.vh"

  // Clock grid: rising edge n is at CLK_FIRST_EDGE + n * CLK_PERIOD_PS
  localparam longint CLK_PERIOD_PS = 15625;
  localparam longint CLK_HIGH_PS = 7812;
  localparam longint CLK_FIRST_EDGE = 15625 - CLK_HIGH_PS;

  function automatic longint edge_at(longint t);
    if (t < CLK_FIRST_EDGE) return -1;
    return (t - CLK_FIRST_EDGE) / CLK_PERIOD_PS;
  endfunction

  function automatic longint now_edge();
    return edge_at(longint'($time));
  endfunction

  function automatic longint time_of_edge(longint n);
    return CLK_FIRST_EDGE + n * CLK_PERIOD_PS;
  endfunction

  // Error accounting for the whole bench
  int error_count = 0;
  int check_count = 0;

  function automatic void fail(string msg);
    error_count++;
    $display("[%0t] ERROR %s", $time, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    check_count++;
    if (!ok) fail(msg);
  endfunction

  // ---------------------------------------------------------------------
  // 8b10b, IEEE 802.3 clause 36, written from the 5b/6b and 3b/4b tables.
  // Codes are held as {a,b,c,d,e,i,f,g,h,j}, bit 9 sent first.
  // ---------------------------------------------------------------------

  // RD- column of the 5b/6b table, abcdei
  localparam logic [5:0] ENC6 [32] = '{
    6'b100111, 6'b011101, 6'b101101, 6'b110001, 6'b110101, 6'b101001, 6'b011001, 6'b111000,
    6'b111001, 6'b100101, 6'b010101, 6'b110100, 6'b001101, 6'b101100, 6'b011100, 6'b010111,
    6'b011011, 6'b100011, 6'b010011, 6'b110010, 6'b001011, 6'b101010, 6'b011010, 6'b111010,
    6'b110011, 6'b100110, 6'b010110, 6'b110110, 6'b001110, 6'b101110, 6'b011110, 6'b101011
  };

  // RD- column of the 3b/4b data table, fghj (index 7 is the primary D.x.P7)
  localparam logic [3:0] ENC4 [8] = '{
    4'b1011, 4'b1001, 4'b0101, 4'b1100, 4'b1101, 4'b1010, 4'b0110, 4'b1110
  };

  // RD- column of the 3b/4b control table
  localparam logic [3:0] ENC4K [8] = '{
    4'b1011, 4'b0110, 4'b1010, 4'b1100, 4'b1101, 4'b0101, 4'b1001, 4'b0111
  };

  localparam logic [5:0] ENC6_K28 = 6'b001111;

  function automatic int ones(logic [9:0] v, int width);
    int n = 0;
    for (int i = 0; i < width; i++) n += v[i];
    return n;
  endfunction

  function automatic bit is_control_byte(logic [7:0] b);
    return b == NBK_K_IDLE || b == NBK_K_SOP_HIT || b == NBK_K_SOP_TAG ||
           b == NBK_K_SOP_CTRL || b == NBK_K_SYNC || b == NBK_K_TRIG ||
           b == NBK_K_PROBE_REPLY || b == NBK_K_XON || b == NBK_K_XOFF ||
           b == NBK_K_PROBE || b == NBK_K_PROBE_ALL || b == 8'hFC;
  endfunction

  // rd: 0 for RD-, 1 for RD+; updated in place
  function automatic logic [9:0] enc8b10b(logic [7:0] data, bit k, ref bit rd);
    logic [4:0] x;
    logic [2:0] y;
    logic [5:0] c6;
    logic [3:0] c4;
    int w;
    bit alt7;

    x = data[4:0];
    y = data[7:5];

    // 6b sub-block
    if (k && x == 28) c6 = ENC6_K28;
    else c6 = ENC6[x];
    w = ones({4'b0, c6}, 6);
    if (rd && (w != 3 || x == 7)) c6 = ~c6;
    if (w != 3) rd = ~rd;

    // 4b sub-block
    if (k) begin
      c4 = ENC4K[y];
      if (rd) c4 = ~c4;
    end else begin
      alt7 = (y == 7) && ((!rd && (x == 17 || x == 18 || x == 20)) ||
                          (rd && (x == 11 || x == 13 || x == 14)));
      c4 = alt7 ? 4'b0111 : ENC4[y];
      if (rd && (ones({6'b0, c4}, 4) != 2 || y == 3)) c4 = ~c4;
    end
    if (ones({6'b0, c4}, 4) != 2) rd = ~rd;

    return {c6, c4};
  endfunction

  // Decode table built from the encoder: index {rd, code}
  typedef struct packed {
    bit valid;
    bit k;
    logic [7:0] data;
    bit rd_out;
  } dec_entry_t;

  dec_entry_t dec_table [2048];
  bit dec_table_ready = 0;

  function automatic void build_dec_table();
    bit rd;
    logic [9:0] code;
    logic [7:0] b;
    foreach (dec_table[i]) dec_table[i] = '0;
    for (int r = 0; r < 2; r++) begin
      for (int v = 0; v < 256; v++) begin
        rd = r[0];
        b = v[7:0];
        code = enc8b10b(b, 1'b0, rd);
        dec_table[{r[0], code}] = '{valid: 1'b1, k: 1'b0, data: b, rd_out: rd};
        if (is_control_byte(b)) begin
          rd = r[0];
          code = enc8b10b(b, 1'b1, rd);
          dec_table[{r[0], code}] = '{valid: 1'b1, k: 1'b1, data: b, rd_out: rd};
        end
      end
    end
    dec_table_ready = 1;
  endfunction

  typedef struct {
    logic [7:0] data;
    bit k;
    bit code_err;
    bit disp_err;
  } dec_result_t;

  // Running disparity after one sub-block, IEEE 802.3 clause 36: set by an
  // unbalanced sub-block or by 000111/0011 (positive) and 111000/1100
  // (negative), kept by any other balanced one
  function automatic bit rd_after_sub(logic [5:0] sub, int width, bit rd);
    int w = ones({4'b0, sub}, width);
    if (2 * w > width) return 1'b1;
    if (2 * w < width) return 1'b0;
    if (width == 6 && sub == 6'b000111) return 1'b1;
    if (width == 6 && sub == 6'b111000) return 1'b0;
    if (width == 4 && sub[3:0] == 4'b0011) return 1'b1;
    if (width == 4 && sub[3:0] == 4'b1100) return 1'b0;
    return rd;
  endfunction

  function automatic bit rd_after_code(logic [9:0] code, bit rd);
    return rd_after_sub({2'b0, code[3:0]}, 4, rd_after_sub(code[9:4], 6, rd));
  endfunction

  // A code valid only in the other disparity is a disparity error, a code in
  // neither column is a code error. After a code error rd is taken sub-block
  // by sub-block, as the receiver does.
  function automatic dec_result_t dec8b10b(logic [9:0] code, ref bit rd);
    dec_result_t res;
    dec_entry_t e;
    if (!dec_table_ready) build_dec_table();
    res = '{data: 8'h00, k: 1'b0, code_err: 1'b0, disp_err: 1'b0};
    e = dec_table[{rd, code}];
    if (e.valid) begin
      res.data = e.data;
      res.k = e.k;
      rd = e.rd_out;
      return res;
    end
    e = dec_table[{~rd, code}];
    if (e.valid) begin
      res.data = e.data;
      res.k = e.k;
      res.disp_err = 1'b1;
      rd = e.rd_out;
      return res;
    end
    res.code_err = 1'b1;
    rd = rd_after_code(code, rd);
    return res;
  endfunction

  function automatic bit is_comma(logic [9:0] code);
    return code[9:3] == 7'b0011111 || code[9:3] == 7'b1100000;
  endfunction

  // Sub-block tables: which 6b and 4b sub-blocks each disparity may carry
  bit six_valid [2][64];
  bit four_valid [2][16];
  bit sub_tables_ready = 0;

  function automatic void build_sub_tables();
    bit rd;
    logic [9:0] code;
    foreach (six_valid[r, v]) six_valid[r][v] = 0;
    foreach (four_valid[r, v]) four_valid[r][v] = 0;
    for (int r = 0; r < 2; r++)
      for (int v = 0; v < 512; v++) begin
        if (v >= 256 && !is_control_byte(v[7:0])) continue;
        rd = r[0];
        code = enc8b10b(v[7:0], v >= 256, rd);
        six_valid[r][code[9:4]] = 1;
        four_valid[rd_after_sub(code[9:4], 6, r[0])][code[3:0]] = 1;
      end
    sub_tables_ready = 1;
  endfunction

  // A receiver that checks the two sub-blocks apart gives the same code and
  // disparity verdict as the whole-code decoder
  function automatic bit verdict_is_clean(logic [9:0] code, bit rd);
    bit rd_copy = rd;
    bit rd_six = rd_after_sub(code[9:4], 6, rd);
    dec_result_t whole = dec8b10b(code, rd_copy);
    bit sub_code;
    bit sub_disp;
    if (!sub_tables_ready) build_sub_tables();
    sub_code = !(six_valid[0][code[9:4]] || six_valid[1][code[9:4]]) ||
               !(four_valid[0][code[3:0]] || four_valid[1][code[3:0]]);
    sub_disp = !sub_code && (!six_valid[rd][code[9:4]] || !four_valid[rd_six][code[3:0]]);
    return whole.code_err == sub_code && whole.disp_err == sub_disp;
  endfunction

  // LOCK_CFG fields, where 0 acts as 1
  function automatic int lock_errors_of(logic [31:0] cfg);
    return (cfg[7:0] == 0) ? 1 : int'(cfg[7:0]);
  endfunction

  function automatic int lock_window_of(logic [31:0] cfg);
    return (cfg[23:8] == 0) ? 1 : int'(cfg[23:8]);
  endfunction

  function automatic int lock_commas_of(logic [31:0] cfg);
    return (cfg[31:24] == 0) ? 1 : int'(cfg[31:24]);
  endfunction

  // Flip classes for placed bit errors
  localparam int FLIP_SUBSTITUTE = 0;
  localparam int FLIP_DISPARITY = 1;
  localparam int FLIP_CODE = 2;

  function automatic int comma_count(logic [29:0] stream);
    int n = 0;
    for (int i = 0; i <= 23; i++)
      if (stream[i+:7] == 7'b0011111 || stream[i+:7] == 7'b1100000) n++;
    return n;
  endfunction

  // Bit of `code` (0 = a, sent first) whose flip gives the wanted class with a
  // clean verdict and forms no comma with its neighbours. Without the next
  // character only bits a to d are tried, so no comma can reach into it.
  // Returns -1 if no bit fits.
  function automatic int pick_flip(logic [9:0] previous, logic [9:0] code, logic [9:0] next,
                                   bit next_known, bit rd, int wanted, int first_choice);
    int positions = next_known ? 10 : 4;
    for (int attempt = 0; attempt < positions; attempt++) begin
      automatic int position = (first_choice + attempt) % positions;
      automatic logic [9:0] flipped = code ^ (10'h200 >> position);
      automatic bit rd_copy = rd;
      automatic dec_result_t r = dec8b10b(flipped, rd_copy);
      if (!verdict_is_clean(flipped, rd)) continue;
      if (r.k && !r.code_err) continue;
      case (wanted)
        FLIP_SUBSTITUTE: if (r.code_err || r.disp_err) continue;
        FLIP_DISPARITY: if (r.code_err || !r.disp_err) continue;
        default: if (!r.code_err) continue;
      endcase
      if (next_known) begin
        if (comma_count({previous, flipped, next}) != comma_count({previous, code, next})) continue;
      end else if (comma_count({previous, flipped, 10'h155}) != comma_count({previous, code, 10'h155})) begin
        continue;
      end
      return position;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------
  // CRC-8, x^8 + x^2 + x + 1, most significant bit first
  // ---------------------------------------------------------------------

  function automatic logic [7:0] crc8_bits(logic [63:0] value, int nbits);
    logic [7:0] crc = NBK_CRC_INIT;
    bit fb;
    for (int i = nbits - 1; i >= 0; i--) begin
      fb = crc[7] ^ value[i];
      crc = {crc[6:0], 1'b0};
      if (fb) crc = crc ^ NBK_CRC_POLY;
    end
    return crc;
  endfunction

  function automatic logic [7:0] packet_crc(logic [1:0] kind, logic [63:0] pkt);
    return crc8_bits({6'b0, kind, pkt[63:8]}, 58);
  endfunction

  function automatic logic [63:0] seal_packet(logic [1:0] kind, logic [63:0] pkt);
    return {pkt[63:8], packet_crc(kind, pkt)};
  endfunction

  function automatic logic [7:0] field_crc(logic [7:0] kbyte, logic [7:0] d0, logic [7:0] d1,
                                           logic [7:0] d2);
    return crc8_bits({32'b0, kbyte, d0, d1, d2}, 32);
  endfunction

  function automatic logic [7:0] sop_of_kind(logic [1:0] kind);
    case (kind)
      NBK_KIND_HIT: return NBK_K_SOP_HIT;
      NBK_KIND_TAG: return NBK_K_SOP_TAG;
      default: return NBK_K_SOP_CTRL;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Packets as seen on a link
  // ---------------------------------------------------------------------

  typedef struct {
    logic [1:0] kind;
    logic [63:0] bits;
    longint when;      // arrival edge of the start-of-packet
    bit crc_ok;
  } rx_packet_t;

  function automatic logic [63:0] make_command(logic [6:0] chip, bit write, logic [7:0] addr,
                                               logic [31:0] data);
    logic [63:0] p = '0;
    p[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = chip;
    p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = NBK_SUB_COMMAND;
    p[NBK_CMD_WRITE] = write;
    p[NBK_CMD_ADDR_HI:NBK_CMD_ADDR_LO] = addr;
    p[NBK_CMD_DATA_HI:NBK_CMD_DATA_LO] = data;
    return seal_packet(NBK_KIND_CTRL, p);
  endfunction

  function automatic string packet_str(logic [1:0] kind, logic [63:0] p);
    string s;
    s = $sformatf("kind %0d hop %0d chip %0d", kind, p[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO],
                  p[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]);
    if (kind != NBK_KIND_CTRL)
      s = {s, $sformatf(" ch %0d stamp %06h code %02h sample %0d multi %0d trig %0d",
                        p[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO],
                        p[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO],
                        p[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO],
                        p[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO], p[NBK_HIT_MULTI],
                        p[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO])};
    else
      s = {s, $sformatf(" sub %0d payload %011h", p[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO], p[48:8])};
    return {s, $sformatf(" crc %02h", p[7:0])};
  endfunction

  // ---------------------------------------------------------------------
  // Line model control, indexed by line number
  // ---------------------------------------------------------------------

  localparam int MAX_LINES = 512;
  int line_cycles [MAX_LINES];     // whole-cycle delay
  int line_phase [MAX_LINES];      // extra delay in ps, below one cycle
  int line_flips [MAX_LINES];      // bits still to be flipped
  int line_flip_gap [MAX_LINES];   // bits left clean between two flips
  int line_flipped [MAX_LINES];    // bits flipped so far
  longint line_flip_at [MAX_LINES]; // flip the bit the line takes in at this edge, 0 for none

  // ---------------------------------------------------------------------
  // Front-end control and log, indexed by chip
  // ---------------------------------------------------------------------

  localparam int MAX_CHIPS = 100;

  typedef struct {
    int channel;
    longint when;      // the rising edge happens inside cycle `when`
    int offset_ps;     // time after rising edge `when`, 0 < offset < period
    int high_cycles;
  } disc_request_t;

  typedef struct {
    int channel;
    longint start_when;  // cycle in which adc_start was high
    longint done_when;   // cycle in which adc_done was high
    logic [7:0] code;
  } conversion_t;

  disc_request_t disc_requests [MAX_CHIPS][$];
  conversion_t conversions [MAX_CHIPS][$];
  int adc_min_cycles [MAX_CHIPS];
  int adc_max_cycles [MAX_CHIPS];
  int late_done_requests [MAX_CHIPS][$];

  // DLL of each chip, index p - 1 for phase p; the bench applies a change at the next clock edge
  localparam int PHASE_RUNNING = 0;
  localparam int PHASE_STOPPED_HIGH = 1;
  localparam int PHASE_STOPPED_LOW = 2;
  localparam int PHASE_NEVER_STARTED = 3;
  int phase_mode [MAX_CHIPS][3];
  int phase_offset_ps [MAX_CHIPS][3];

`include "nbk_tile_model.svh"

endpackage
