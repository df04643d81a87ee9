// Comma detection and word alignment
//
// Bits are shifted into a ten-bit window. A comma (K28.1, K28.5) is complete
// at its seventh bit, and if it does not start on the current boundary the
// receiver realigns there. The character that was in progress at the old
// alignment is still delivered when its last bit arrives. Each character
// carries the arrival time and drift of its first bit, which are meaningful
// for characters on an established alignment.
module nbk_word_align (
    input  wire        clk,
    input  wire        rst,
    input  wire        restart,
    input  wire        s_bit_valid,
    input  wire        s_bit_value,
    input  wire [15:0] s_bit_arrival,
    input  wire [ 7:0] s_bit_drift,
    output wire        m_char_valid,
    output wire [ 9:0] m_char_code,
    output wire [15:0] m_char_arrival,
    output wire [ 7:0] m_char_drift,
    output wire        m_char_comma,
    output wire        m_char_realign
);

  localparam [6:0] COMMA_MINUS = 7'b0011111;
  localparam [6:0] COMMA_PLUS = 7'b1100000;
  localparam [3:0] FIRST_BIT = 4'd0;
  localparam [3:0] COMMA_LAST_BIT = 4'd6;
  localparam [3:0] AFTER_COMMA_BIT = 4'd7;
  localparam [3:0] LAST_BIT = 4'd9;
  localparam [3:0] NO_OLD_CHAR = 4'd0;
  localparam [3:0] OLD_LAST_BIT = 4'd1;

  reg  [ 8:0] window_reg;
  reg  [ 3:0] bit_count_reg;
  reg         aligned_reg;
  reg         realign_reg;
  reg         keep_reg;
  reg  [ 3:0] old_left_reg;
  reg  [15:0] old_arrival_reg;
  reg  [ 7:0] old_drift_reg;
  reg  [15:0] first_arrival_reg;
  reg  [ 7:0] first_drift_reg;
  reg         char_valid_reg;
  reg  [ 9:0] char_code_reg;
  reg  [15:0] char_arrival_reg;
  reg  [ 7:0] char_drift_reg;
  reg         char_comma_reg;
  reg         char_realign_reg;

  wire [ 9:0] window_next = {window_reg, s_bit_value};
  wire        comma_head = (window_next[9:3] == COMMA_MINUS) || (window_next[9:3] == COMMA_PLUS);
  wire        comma_tail = (window_next[6:0] == COMMA_MINUS) || (window_next[6:0] == COMMA_PLUS);

  // A restart is the loss of lock decided on the last character delivered.
  // A comma completed by that character's last bit comes after the loss, so
  // its alignment survives the restart.
  wire        drop_alignment = restart && !keep_reg;
  wire        aligned_now = aligned_reg && !drop_alignment;
  wire [ 3:0] bit_count_now = drop_alignment ? FIRST_BIT : bit_count_reg;
  wire [ 3:0] old_left_now = restart ? NO_OLD_CHAR : old_left_reg;
  wire        realign_now = restart ? keep_reg : realign_reg;

  wire        on_boundary = aligned_now && (bit_count_now == LAST_BIT);
  wire        old_end = (old_left_now == OLD_LAST_BIT);
  wire        char_done = s_bit_valid && (on_boundary || old_end);
  wire        on_comma_bit = aligned_now && (bit_count_now == COMMA_LAST_BIT);
  wire        new_comma = s_bit_valid && comma_tail && !on_comma_bit;
  wire        old_open = aligned_now && !on_boundary;
  wire [ 3:0] old_left = LAST_BIT - bit_count_now;
  wire [15:0] current_arrival = (bit_count_now == FIRST_BIT) ? s_bit_arrival : first_arrival_reg;
  wire [ 7:0] current_drift = (bit_count_now == FIRST_BIT) ? s_bit_drift : first_drift_reg;

  always @(posedge clk) begin
    if (rst) begin
      window_reg <= 9'h000;
    end else if (s_bit_valid) begin
      window_reg <= window_next[8:0];
    end
  end

  // Boundary tracking
  always @(posedge clk) begin
    if (rst) begin
      bit_count_reg <= FIRST_BIT;
      aligned_reg   <= 1'b0;
      realign_reg   <= 1'b0;
      keep_reg      <= 1'b0;
    end else if (s_bit_valid) begin
      keep_reg <= comma_tail && char_done;
      if (new_comma) begin
        bit_count_reg <= AFTER_COMMA_BIT;
        aligned_reg   <= 1'b1;
        realign_reg   <= 1'b1;
      end else begin
        aligned_reg <= aligned_now;
        realign_reg <= realign_now && !on_boundary;
        if (on_boundary) begin
          bit_count_reg <= FIRST_BIT;
        end else if (aligned_now) begin
          bit_count_reg <= bit_count_now + 4'd1;
        end else begin
          bit_count_reg <= FIRST_BIT;
        end
      end
    end else if (restart) begin
      aligned_reg   <= aligned_now;
      bit_count_reg <= bit_count_now;
      realign_reg   <= realign_now;
      keep_reg      <= 1'b0;
    end
  end

  // Character in progress at the old alignment
  always @(posedge clk) begin
    if (rst) begin
      old_left_reg    <= NO_OLD_CHAR;
      old_arrival_reg <= 16'h0000;
      old_drift_reg   <= 8'h00;
    end else if (s_bit_valid) begin
      if (new_comma && old_open) begin
        old_left_reg    <= old_left;
        old_arrival_reg <= current_arrival;
        old_drift_reg   <= current_drift;
      end else if (old_left_now != NO_OLD_CHAR) begin
        old_left_reg <= old_left_now - 4'd1;
      end else begin
        old_left_reg <= NO_OLD_CHAR;
      end
    end else if (restart) begin
      old_left_reg <= NO_OLD_CHAR;
    end
  end

  // Arrival of the first bit of the character in progress
  always @(posedge clk) begin
    if (rst) begin
      first_arrival_reg <= 16'h0000;
      first_drift_reg   <= 8'h00;
    end else if (s_bit_valid && (bit_count_now == FIRST_BIT)) begin
      first_arrival_reg <= s_bit_arrival;
      first_drift_reg   <= s_bit_drift;
    end
  end

  // Character output
  always @(posedge clk) begin
    if (rst) begin
      char_valid_reg   <= 1'b0;
      char_code_reg    <= 10'h000;
      char_arrival_reg <= 16'h0000;
      char_drift_reg   <= 8'h00;
      char_comma_reg   <= 1'b0;
      char_realign_reg <= 1'b0;
    end else begin
      char_valid_reg <= char_done;
      if (char_done) begin
        char_code_reg    <= window_next;
        char_arrival_reg <= old_end ? old_arrival_reg : first_arrival_reg;
        char_drift_reg   <= old_end ? old_drift_reg : first_drift_reg;
        char_comma_reg   <= comma_head;
        char_realign_reg <= on_boundary && realign_now;
      end
    end
  end

  assign m_char_valid   = char_valid_reg;
  assign m_char_code    = char_code_reg;
  assign m_char_arrival = char_arrival_reg;
  assign m_char_drift   = char_drift_reg;
  assign m_char_comma   = char_comma_reg;
  assign m_char_realign = char_realign_reg;

endmodule
