// PRBS-7 checker
//
// The reference generator is seeded from the first data character and then
// runs free, so every received bit that differs from it counts once. A
// character with RESYNC_ERRORS or more wrong bits seeds it again, because
// that is far more likely a slip than noise. K-characters do not advance the
// sequence, and a character with a code error advances it without a count.
// Bit errors leave as one pulse per cycle.
module nbk_prbs_check #(
    parameter integer RESYNC_ERRORS = 4
) (
    input  wire       clk,
    input  wire       rst,
    input  wire       enable,
    input  wire       s_char_valid,
    input  wire       s_char_k,
    input  wire [7:0] s_char_data,
    input  wire       s_char_code_error,
    output wire       prbs_error_event
);

  localparam integer PENDING_W = 5;

  reg [6:0] state_reg;
  reg seeded_reg;
  reg [PENDING_W-1:0] pending_reg;

  wire [7:0] expected;
  wire [6:0] state_next;
  wire [7:0] wrong = expected ^ s_char_data;
  wire [          3:0] wrong_count = {3'd0, wrong[0]} + {3'd0, wrong[1]} + {3'd0, wrong[2]} +
      {3'd0, wrong[3]} + {3'd0, wrong[4]} + {3'd0, wrong[5]} + {3'd0, wrong[6]} + {3'd0, wrong[7]};
  wire data_char = enable && s_char_valid && !s_char_k;
  wire checked = data_char && !s_char_code_error && seeded_reg;
  wire resync = checked && (wrong_count >= RESYNC_ERRORS[3:0]);

  nbk_prbs7 u_reference (
      .state     (state_reg),
      .data      (expected),
      .state_next(state_next)
  );

  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= 7'h00;
      seeded_reg  <= 1'b0;
      pending_reg <= {PENDING_W{1'b0}};
    end else begin
      if (!enable) begin
        seeded_reg <= 1'b0;
      end else if (data_char) begin
        if (!seeded_reg && !s_char_code_error) begin
          seeded_reg <= 1'b1;
          state_reg  <= s_char_data[6:0];
        end else if (resync) begin
          state_reg <= s_char_data[6:0];
        end else if (seeded_reg) begin
          state_reg <= state_next;
        end
      end

      if (checked) begin
        pending_reg <= pending_reg + {1'b0, wrong_count} - {{(PENDING_W - 1) {1'b0}}, (pending_reg != 0)};
      end else if (pending_reg != {PENDING_W{1'b0}}) begin
        pending_reg <= pending_reg - 1'b1;
      end
    end
  end

  assign prbs_error_event = (pending_reg != {PENDING_W{1'b0}});

endmodule
