// Phase picker for the 4x oversampled link input
//
// A slot counter divides the cycles into bit periods of four slots, and the
// bit is taken in slot 0, two samples after a level_change seen in slot 2.
// Transitions seen one slot late or early are voted on, and after MOVE_VOTES
// votes in a row the picker moves by one slot in the next slot 2, which makes
// that bit period 5 or 3 cycles long. A restart places the picker again at
// the next transition and keeps delivering bits at the old place until then.
// Moves count in the drift counter only while count_moves is set (the
// receiver is locked), so the settling after reset or after loss of lock is
// part of the first placement. Every bit carries the residence time of its
// reconstructed arrival edge and the drift counter that goes with it.
module nbk_phase_picker #(
    parameter integer MOVE_VOTES = 4
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        sample,
    input  wire        restart,
    input  wire        count_moves,
    input  wire [15:0] res_time,
    output wire        bit_valid,
    output wire        bit_value,
    output wire [15:0] bit_arrival,
    output wire [ 7:0] bit_drift,
    output wire [ 7:0] drift
);

  `include "nbk_defs.vh"

  localparam [1:0] SLOT_SAMPLE = 2'd0;
  localparam [1:0] SLOT_EARLY = 2'd1;
  localparam [1:0] SLOT_EDGE = 2'd2;
  localparam [1:0] SLOT_LATE = 2'd3;
  localparam integer VOTE_W = 3;
  localparam [VOTE_W-1:0] VOTES_TO_MOVE = MOVE_VOTES[VOTE_W-1:0];

  // The bit sampled in cycle n first showed at the synchronizer output two
  // cycles earlier, and that output is link_rx as sampled one edge before
  // the last synchronizer stage, so the arrival edge is n - 3.
  localparam [15:0] EDGE_TO_SAMPLE = 16'd2;
  localparam [15:0] ARRIVAL_OFFSET = EDGE_TO_SAMPLE + NBK_SYNC_STAGES[15:0] - 16'd1;

  reg sample_prev_reg;
  reg placed_reg;
  reg replace_reg;
  reg skip_reg;
  reg [1:0] slot_reg;
  reg [VOTE_W-1:0] late_votes_reg;
  reg [VOTE_W-1:0] early_votes_reg;
  reg move_later_reg;
  reg move_earlier_reg;
  reg [NBK_DRIFT_W-1:0] drift_reg;
  reg bit_valid_reg;
  reg bit_value_reg;
  reg [15:0] bit_arrival_reg;
  reg [NBK_DRIFT_W-1:0] bit_drift_reg;

  wire level_change = (sample != sample_prev_reg);
  wire vote_late = level_change && (slot_reg == SLOT_LATE || slot_reg == SLOT_SAMPLE);
  wire vote_early = level_change && (slot_reg == SLOT_EARLY);
  wire on_target = level_change && (slot_reg == SLOT_EDGE);
  wire apply_later = move_later_reg && (slot_reg == SLOT_EDGE);
  wire apply_earlier = move_earlier_reg && (slot_reg == SLOT_EDGE);
  wire replace_now = placed_reg && (replace_reg || restart) && level_change;
  wire take_sample = placed_reg && (slot_reg == SLOT_SAMPLE);

  // Input history, kept running through reset so that the first cycle after
  // it already sees real transitions
  always @(posedge clk) begin
    sample_prev_reg <= sample;
  end

  // Placement, slots and moves
  always @(posedge clk) begin
    if (rst) begin
      placed_reg       <= 1'b0;
      replace_reg      <= 1'b0;
      skip_reg         <= 1'b0;
      slot_reg         <= SLOT_SAMPLE;
      late_votes_reg   <= {VOTE_W{1'b0}};
      early_votes_reg  <= {VOTE_W{1'b0}};
      move_later_reg   <= 1'b0;
      move_earlier_reg <= 1'b0;
    end else if (!placed_reg) begin
      if (level_change) begin
        placed_reg <= 1'b1;
        slot_reg   <= SLOT_LATE;
      end
    end else if (replace_now) begin
      // A transition in the sampling slot was sampled as the new bit already,
      // so the sample two cycles on is skipped to avoid taking that bit twice
      replace_reg      <= 1'b0;
      skip_reg         <= (slot_reg == SLOT_SAMPLE);
      slot_reg         <= SLOT_LATE;
      late_votes_reg   <= {VOTE_W{1'b0}};
      early_votes_reg  <= {VOTE_W{1'b0}};
      move_later_reg   <= 1'b0;
      move_earlier_reg <= 1'b0;
    end else if (restart) begin
      replace_reg      <= 1'b1;
      slot_reg         <= slot_reg + 2'd1;
      late_votes_reg   <= {VOTE_W{1'b0}};
      early_votes_reg  <= {VOTE_W{1'b0}};
      move_later_reg   <= 1'b0;
      move_earlier_reg <= 1'b0;
    end else begin
      if (take_sample) begin
        skip_reg <= 1'b0;
      end

      if (apply_later) begin
        slot_reg       <= SLOT_EDGE;
        move_later_reg <= 1'b0;
      end else if (apply_earlier) begin
        slot_reg         <= SLOT_SAMPLE;
        move_earlier_reg <= 1'b0;
      end else begin
        slot_reg <= slot_reg + 2'd1;
      end

      if (vote_late) begin
        early_votes_reg <= {VOTE_W{1'b0}};
        if (late_votes_reg + 1'b1 == VOTES_TO_MOVE) begin
          late_votes_reg <= {VOTE_W{1'b0}};
          move_later_reg <= 1'b1;
        end else begin
          late_votes_reg <= late_votes_reg + 1'b1;
        end
      end else if (vote_early) begin
        late_votes_reg <= {VOTE_W{1'b0}};
        if (early_votes_reg + 1'b1 == VOTES_TO_MOVE) begin
          early_votes_reg  <= {VOTE_W{1'b0}};
          move_earlier_reg <= 1'b1;
        end else begin
          early_votes_reg <= early_votes_reg + 1'b1;
        end
      end else if (on_target) begin
        late_votes_reg  <= {VOTE_W{1'b0}};
        early_votes_reg <= {VOTE_W{1'b0}};
      end
    end
  end

  // Drift counter, cleared by reset only
  always @(posedge clk) begin
    if (rst) begin
      drift_reg <= {NBK_DRIFT_W{1'b0}};
    end else if (count_moves && placed_reg && apply_later) begin
      drift_reg <= drift_reg + 1'b1;
    end else if (count_moves && placed_reg && apply_earlier) begin
      drift_reg <= drift_reg - 1'b1;
    end
  end

  // Bit output
  always @(posedge clk) begin
    if (rst) begin
      bit_valid_reg   <= 1'b0;
      bit_value_reg   <= 1'b0;
      bit_arrival_reg <= 16'h0000;
      bit_drift_reg   <= {NBK_DRIFT_W{1'b0}};
    end else begin
      bit_valid_reg <= take_sample && !skip_reg;
      if (take_sample) begin
        bit_value_reg   <= sample;
        bit_arrival_reg <= res_time - ARRIVAL_OFFSET;
        bit_drift_reg   <= drift_reg;
      end
    end
  end

  assign bit_valid   = bit_valid_reg;
  assign bit_value   = bit_value_reg;
  assign bit_arrival = bit_arrival_reg;
  assign bit_drift   = bit_drift_reg;
  assign drift       = drift_reg;

endmodule
