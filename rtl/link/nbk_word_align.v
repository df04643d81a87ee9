// Comma detection and word alignment
//
// Bits are shifted into a ten-bit window. A comma (K28.1, K28.5) at the head
// of the window marks a character boundary after its last bit, and the
// receiver realigns there whenever the comma does not fall on the current
// boundary. Each character carries the arrival time and drift of its first
// bit, which are meaningful for characters on an established alignment.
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
  localparam [3:0] LAST_BIT = 4'd9;

  reg  [ 8:0] window_reg;
  reg  [ 3:0] bit_count_reg;
  reg         aligned_reg;
  reg  [15:0] first_arrival_reg;
  reg  [ 7:0] first_drift_reg;
  reg         char_valid_reg;
  reg  [ 9:0] char_code_reg;
  reg  [15:0] char_arrival_reg;
  reg  [ 7:0] char_drift_reg;
  reg         char_comma_reg;
  reg         char_realign_reg;

  wire [ 9:0] window_next = {window_reg, s_bit_value};
  wire        comma = (window_next[9:3] == COMMA_MINUS) || (window_next[9:3] == COMMA_PLUS);
  wire        on_boundary = aligned_reg && (bit_count_reg == LAST_BIT);
  wire        char_done = s_bit_valid && (on_boundary || comma);

  always @(posedge clk) begin
    if (rst) begin
      window_reg <= 9'h000;
    end else if (s_bit_valid) begin
      window_reg <= window_next[8:0];
    end
  end

  // Boundary tracking
  always @(posedge clk) begin
    if (rst || restart) begin
      bit_count_reg <= FIRST_BIT;
      aligned_reg   <= 1'b0;
    end else if (s_bit_valid) begin
      if (char_done) begin
        bit_count_reg <= FIRST_BIT;
        aligned_reg   <= 1'b1;
      end else if (aligned_reg) begin
        bit_count_reg <= bit_count_reg + 4'd1;
      end
    end
  end

  // Arrival of the first bit of the character in progress
  always @(posedge clk) begin
    if (rst) begin
      first_arrival_reg <= 16'h0000;
      first_drift_reg   <= 8'h00;
    end else if (s_bit_valid && (bit_count_reg == FIRST_BIT)) begin
      first_arrival_reg <= s_bit_arrival;
      first_drift_reg   <= s_bit_drift;
    end
  end

  // Character output
  always @(posedge clk) begin
    if (rst || restart) begin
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
        char_arrival_reg <= first_arrival_reg;
        char_drift_reg   <= first_drift_reg;
        char_comma_reg   <= comma;
        char_realign_reg <= !on_boundary;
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
