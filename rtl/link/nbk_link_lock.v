// Receiver lock
//
// Lock is taken after lock_commas commas on one alignment with no code error
// in between, the realigning comma counting as the first. A locked receiver
// counts code and disparity errors in a window of lock_window characters that
// opens with the first error, and drops lock when lock_errors fall into one
// window. Thresholds of 0 act as 1.
module nbk_link_lock (
    input  wire        clk,
    input  wire        rst,
    input  wire [ 7:0] lock_errors,
    input  wire [15:0] lock_window,
    input  wire [ 7:0] lock_commas,
    input  wire        s_char_valid,
    input  wire        s_char_comma,
    input  wire        s_char_realign,
    input  wire        s_code_error,
    input  wire        s_disp_error,
    output wire        locked,
    output wire        lock_lost
);

  reg         locked_reg;
  reg         lock_lost_reg;
  reg  [ 7:0] comma_count_reg;
  reg  [ 7:0] error_count_reg;
  reg  [15:0] window_count_reg;

  reg  [ 7:0] comma_count_next;
  reg  [ 7:0] error_count_next;
  reg  [15:0] window_count_next;

  wire [ 7:0] commas_needed = (lock_commas == 8'd0) ? 8'd1 : lock_commas;
  wire [ 7:0] errors_allowed = (lock_errors == 8'd0) ? 8'd1 : lock_errors;
  wire [15:0] window_length = (lock_window == 16'd0) ? 16'd1 : lock_window;
  wire        char_error = s_code_error || s_disp_error;
  wire [15:0] window_step = window_count_reg + 16'd1;

  // Comma count toward lock
  always @* begin
    comma_count_next = comma_count_reg;
    if (char_error) begin
      comma_count_next = 8'd0;
    end else if (s_char_realign) begin
      comma_count_next = 8'd1;
    end else if (s_char_comma && comma_count_reg != 8'hFF) begin
      comma_count_next = comma_count_reg + 8'd1;
    end
  end

  // Error window while locked
  always @* begin
    error_count_next  = error_count_reg;
    window_count_next = window_count_reg;
    if (error_count_reg == 8'd0) begin
      if (char_error) begin
        error_count_next  = 8'd1;
        window_count_next = 16'd0;
      end
    end else if (window_step >= window_length) begin
      error_count_next  = char_error ? 8'd1 : 8'd0;
      window_count_next = 16'd0;
    end else begin
      window_count_next = window_step;
      if (char_error) begin
        error_count_next = error_count_reg + 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      locked_reg       <= 1'b0;
      lock_lost_reg    <= 1'b0;
      comma_count_reg  <= 8'd0;
      error_count_reg  <= 8'd0;
      window_count_reg <= 16'd0;
    end else begin
      lock_lost_reg <= 1'b0;
      if (s_char_valid) begin
        if (!locked_reg) begin
          comma_count_reg <= comma_count_next;
          if (comma_count_next >= commas_needed) begin
            locked_reg       <= 1'b1;
            error_count_reg  <= 8'd0;
            window_count_reg <= 16'd0;
          end
        end else if (error_count_next >= errors_allowed) begin
          locked_reg      <= 1'b0;
          lock_lost_reg   <= 1'b1;
          comma_count_reg <= 8'd0;
          error_count_reg <= 8'd0;
        end else begin
          error_count_reg  <= error_count_next;
          window_count_reg <= window_count_next;
        end
      end
    end
  end

  assign locked    = locked_reg;
  assign lock_lost = lock_lost_reg;

endmodule
