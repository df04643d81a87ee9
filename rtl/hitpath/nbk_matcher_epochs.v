// Sync bookkeeping for the matcher. We keep a running sum of the jumps of the
// syncs that were loaded but whose markers have not yet passed stage 1, which
// moves any stamp read into the current time base however many syncs wait,
// and the epoch that the passed markers give. The three newest jumps are kept
// as well, for the merge's low-water mark and the buffer's oldest stamp.
module nbk_matcher_epochs (
    clk,
    rst,
    epoch,
    sync_load,
    sync_delta,
    pass,
    pass_marker,
    pass_epoch,
    pass_stamp,
    pass_lost,
    pass_lost_delta,
    behind,
    passed_epoch,
    shift_one,
    shift_two,
    shift_three,
    freeze
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HISTORY = 3;
  localparam integer SETTLE_W = 4;

  // Cycles after a sync during which the matcher neither decides nor retires,
  // long enough for every registered copy of a time value to reach the new base
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 4'd8;

  input wire clk;
  input wire rst;
  input wire [NBK_EPOCH_W-1:0] epoch;
  input wire sync_load;
  input wire [NBK_TIME_W-1:0] sync_delta;

  // Record leaving stage 1, with the sync markers the buffer dropped after it
  input wire pass;
  input wire pass_marker;
  input wire [NBK_EPOCH_W-1:0] pass_epoch;
  input wire [NBK_TIME_W-1:0] pass_stamp;
  // Only the low bits of the count tell the epoch
  // verilator lint_off UNUSEDSIGNAL
  input wire [NBK_LOST_W-1:0] pass_lost;
  // verilator lint_on UNUSEDSIGNAL
  input wire [NBK_TIME_W-1:0] pass_lost_delta;

  output wire [NBK_TIME_W-1:0] behind;
  output wire [NBK_EPOCH_W-1:0] passed_epoch;
  output wire [NBK_TIME_W-1:0] shift_one;
  output wire [NBK_TIME_W-1:0] shift_two;
  output wire [NBK_TIME_W-1:0] shift_three;
  output wire freeze;

  // Newest first
  reg [NBK_TIME_W-1:0] delta_reg[0:HISTORY-1];
  reg [NBK_TIME_W-1:0] shift_two_reg;
  reg [NBK_TIME_W-1:0] shift_three_reg;
  reg [NBK_TIME_W-1:0] behind_reg;
  reg [NBK_EPOCH_W-1:0] passed_epoch_reg;
  reg [SETTLE_W-1:0] settle_reg;

  // A stored sync marker carries its jump in the stamp field
  wire [NBK_TIME_W-1:0] marker_delta = pass_marker ? pass_stamp : {NBK_TIME_W{1'b0}};
  wire [NBK_TIME_W-1:0] behind_after = behind_reg - marker_delta - pass_lost_delta;

  // The buffer's count wraps at 16 and its markers all stand after the record,
  // so two bits of it give the epoch exactly
  wire [NBK_EPOCH_W-1:0] epoch_before = pass_marker ? pass_epoch : passed_epoch_reg;
  wire [NBK_EPOCH_W-1:0] epoch_after = epoch_before + pass_lost[NBK_EPOCH_W-1:0];

  integer index;

  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < HISTORY; index = index + 1) begin
        delta_reg[index] <= {NBK_TIME_W{1'b0}};
      end
      shift_two_reg    <= {NBK_TIME_W{1'b0}};
      shift_three_reg  <= {NBK_TIME_W{1'b0}};
      behind_reg       <= {NBK_TIME_W{1'b0}};
      // The stream after a reset starts in the epoch of the tile time
      passed_epoch_reg <= epoch;
      settle_reg       <= {SETTLE_W{1'b0}};
    end else begin
      shift_two_reg   <= delta_reg[0] + delta_reg[1];
      shift_three_reg <= delta_reg[0] + delta_reg[1] + delta_reg[2];

      // A load freezes stage 1, so nothing passes in a load cycle
      if (sync_load) begin
        delta_reg[0] <= sync_delta;
        for (index = 1; index < HISTORY; index = index + 1) begin
          delta_reg[index] <= delta_reg[index-1];
        end
        behind_reg <= behind_reg + sync_delta;
        settle_reg <= SETTLE_CYCLES;
      end else begin
        if (settle_reg != {SETTLE_W{1'b0}}) begin
          settle_reg <= settle_reg - 1'b1;
        end
        if (pass) begin
          behind_reg       <= behind_after;
          passed_epoch_reg <= epoch_after;
        end
      end
    end
  end

  assign behind       = behind_reg;
  assign passed_epoch = passed_epoch_reg;
  assign shift_one    = delta_reg[0];
  assign shift_two    = shift_two_reg;
  assign shift_three  = shift_three_reg;
  assign freeze       = sync_load || (settle_reg != {SETTLE_W{1'b0}});

endmodule
