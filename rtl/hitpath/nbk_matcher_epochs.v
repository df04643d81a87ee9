// Sync bookkeeping for the matcher. We keep the jump of every sync whose sync
// marker has not yet passed the matcher, up to three, with the running sums
// that move an older-epoch stamp into the current time base, and the tile time
// at which each of those epochs began. A fourth sync drops the oldest jump, and
// the records ahead of its marker are then stale. Several markers can pass in
// one cycle when the hit buffer dropped some, and each in turn first uses up a
// skipped sync and then releases the oldest jump.
module nbk_matcher_epochs (
    clk,
    rst,
    now,
    sync_load,
    sync_delta,
    markers_passed,
    epoch,
    pending,
    skip_active,
    shift_one,
    shift_two,
    shift_three,
    first_start_valid,
    first_start,
    read_start_valid,
    read_start,
    stale_sync,
    stale_epoch,
    freeze
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HISTORY = 3;
  localparam integer PENDING_W = 2;
  localparam integer SKIP_W = 3;
  localparam integer SETTLE_W = 4;
  localparam integer PASSED_W = NBK_LOST_W + 1;

  // Cycles after a sync during which the matcher neither decides nor retires,
  // long enough for every registered copy of a time value to reach the new base
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 4'd8;
  localparam [PENDING_W-1:0] PENDING_FULL = HISTORY[PENDING_W-1:0];
  localparam [NBK_TIME_W-1:0] TIME_ONE = 1;

  input wire clk;
  input wire rst;
  input wire [NBK_TIME_W-1:0] now;
  input wire sync_load;
  input wire [NBK_TIME_W-1:0] sync_delta;
  input wire [PASSED_W-1:0] markers_passed;
  input wire [NBK_EPOCH_W-1:0] epoch;

  output wire [PENDING_W-1:0] pending;
  output wire skip_active;
  output wire [NBK_TIME_W-1:0] shift_one;
  output wire [NBK_TIME_W-1:0] shift_two;
  output wire [NBK_TIME_W-1:0] shift_three;
  output wire first_start_valid;
  output wire [NBK_TIME_W-1:0] first_start;
  output wire read_start_valid;
  output wire [NBK_TIME_W-1:0] read_start;
  output wire stale_sync;
  output wire [NBK_EPOCH_W-1:0] stale_epoch;
  output wire freeze;

  // Newest first
  reg [NBK_TIME_W-1:0] delta_reg[0:HISTORY-1];
  reg [NBK_TIME_W-1:0] start_reg[0:HISTORY-1];
  reg [NBK_TIME_W-1:0] shift_two_reg;
  reg [NBK_TIME_W-1:0] shift_three_reg;
  reg [PENDING_W-1:0] pending_reg;
  reg [SKIP_W-1:0] skip_reg;
  reg read_valid_reg;
  reg [NBK_TIME_W-1:0] read_start_reg;
  reg [NBK_EPOCH_W-1:0] epoch_before_reg;
  reg [SETTLE_W-1:0] settle_reg;
  reg fill_reg;

  wire [PENDING_W-1:0] oldest_index = pending_reg - 1'b1;

  // Passing markers, skipped syncs first
  wire [PASSED_W-1:0] skip_wide = {{(PASSED_W - SKIP_W) {1'b0}}, skip_reg};
  wire [PASSED_W-1:0] pending_wide = {{(PASSED_W - PENDING_W) {1'b0}}, pending_reg};
  wire skip_covers = markers_passed <= skip_wide;
  wire [SKIP_W-1:0] skip_after = skip_covers ? skip_reg - markers_passed[SKIP_W-1:0] :
      {SKIP_W{1'b0}};
  wire [PASSED_W-1:0] release_count = skip_covers ? {PASSED_W{1'b0}} : markers_passed - skip_wide;
  wire [PENDING_W-1:0] pending_after = (release_count >= pending_wide) ? {PENDING_W{1'b0}} :
      pending_reg - release_count[PENDING_W-1:0];
  wire pop = pending_after != pending_reg;

  integer index;

  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < HISTORY; index = index + 1) begin
        delta_reg[index] <= {NBK_TIME_W{1'b0}};
        start_reg[index] <= {NBK_TIME_W{1'b0}};
      end
      shift_two_reg    <= {NBK_TIME_W{1'b0}};
      shift_three_reg  <= {NBK_TIME_W{1'b0}};
      pending_reg      <= {PENDING_W{1'b0}};
      skip_reg         <= {SKIP_W{1'b0}};
      read_valid_reg   <= 1'b0;
      read_start_reg   <= {NBK_TIME_W{1'b0}};
      epoch_before_reg <= {NBK_EPOCH_W{1'b0}};
      settle_reg       <= {SETTLE_W{1'b0}};
      fill_reg         <= 1'b0;
    end else begin
      shift_two_reg    <= delta_reg[0] + delta_reg[1];
      shift_three_reg  <= delta_reg[0] + delta_reg[1] + delta_reg[2];
      fill_reg         <= sync_load;
      epoch_before_reg <= epoch;

      // The new epoch's first stamp is the tile time of the load cycle
      if (fill_reg) begin
        start_reg[0] <= now - TIME_ONE;
      end

      if (sync_load) begin
        delta_reg[0] <= sync_delta;
        for (index = 1; index < HISTORY; index = index + 1) begin
          delta_reg[index] <= delta_reg[index-1];
          start_reg[index] <= start_reg[index-1] + sync_delta;
        end
        read_start_reg <= read_start_reg + sync_delta;
        settle_reg     <= SETTLE_CYCLES;
        if (pending_reg == PENDING_FULL) begin
          if (skip_reg != {SKIP_W{1'b1}}) begin
            skip_reg <= skip_reg + 1'b1;
          end
        end else begin
          pending_reg <= pending_reg + 1'b1;
        end
      end else begin
        if (settle_reg != {SETTLE_W{1'b0}}) begin
          settle_reg <= settle_reg - 1'b1;
        end
        skip_reg <= skip_after;
        if (pop) begin
          pending_reg    <= pending_after;
          read_valid_reg <= 1'b1;
          read_start_reg <= start_reg[pending_after];
        end
      end
    end
  end

  assign pending           = pending_reg;
  assign skip_active       = skip_reg != {SKIP_W{1'b0}};
  assign shift_one         = delta_reg[0];
  assign shift_two         = shift_two_reg;
  assign shift_three       = shift_three_reg;
  assign first_start_valid = pending_reg != {PENDING_W{1'b0}};
  assign first_start       = start_reg[oldest_index];
  assign read_start_valid  = read_valid_reg;
  assign read_start        = read_start_reg;
  assign stale_sync        = sync_load && (pending_reg == PENDING_FULL);
  // Three back from the epoch before the load, taken from last cycle's value
  // so it does not matter whether the epoch changes with the load pulse
  assign stale_epoch       = epoch_before_reg + 1'b1;
  assign freeze            = sync_load || (settle_reg != {SETTLE_W{1'b0}});

endmodule
