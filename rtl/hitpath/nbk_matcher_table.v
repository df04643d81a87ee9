// Trigger table of the matcher: eight slots, a trigger with ID n in slot n mod 8.
// A new trigger is taken in the cycle after its pulse, or refused as late or
// busy. Every new trigger is also passed on to the summary flags with the IDs
// skipped since the last one, which are missed outside streaming mode. Each
// slot's window edges and the order of the slots' IDs are registered for the
// record pipeline, and a slot whose window end is older than the decided time
// is offered for retirement.
module nbk_matcher_table (
    clk,
    rst,
    readout,
    latency,
    pre,
    post,
    s_trig_valid,
    s_trig_id,
    s_trig_time,
    s_trig_age,
    sync_load,
    sync_delta,
    decided,
    retire_enable,
    retire_take,
    hit_valid,
    hit_slot,
    run_valid,
    run_mask,
    run_count,
    window_valid,
    window_lo,
    window_hi,
    older,
    id_below,
    retire_valid,
    retire_id,
    retire_hits,
    retire_drops,
    request_valid,
    request_first,
    request_id,
    request_missed,
    request_late,
    request_busy,
    trig_accepted_event,
    trig_late_event,
    trig_busy_event,
    trig_missed_event
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SLOTS = NBK_TRIG_SLOTS;
  localparam integer SLOT_W = 3;
  localparam integer MISSED_W = 6;
  localparam integer MISSED_LEFT_W = NBK_TRIG_ID_W + 1;
  localparam [NBK_TRIG_ID_W-1:0] ID_NEW_LIMIT = NBK_TRIG_DUP_WINDOW[NBK_TRIG_ID_W-1:0];
  localparam [NBK_SUM_HITS_W-1:0] HITS_MAX = {NBK_SUM_HITS_W{1'b1}};
  localparam [NBK_SUM_DROPS_W:0] DROPS_MAX = {1'b0, {NBK_SUM_DROPS_W{1'b1}}};

  input wire clk;
  input wire rst;
  input wire [1:0] readout;
  input wire [NBK_L_W-1:0] latency;
  input wire [NBK_PRE_W-1:0] pre;
  input wire [NBK_POST_W-1:0] post;

  input wire s_trig_valid;
  input wire [NBK_TRIG_ID_W-1:0] s_trig_id;
  input wire [NBK_TIME_W-1:0] s_trig_time;
  input wire [NBK_RES_W-1:0] s_trig_age;

  input wire sync_load;
  input wire [NBK_TIME_W-1:0] sync_delta;

  input wire [NBK_TIME_W-1:0] decided;
  input wire retire_enable;
  input wire retire_take;

  input wire hit_valid;
  input wire [SLOT_W-1:0] hit_slot;
  input wire run_valid;
  input wire [SLOTS-1:0] run_mask;
  input wire [NBK_RUN_COUNT_W-1:0] run_count;

  output wire [SLOTS-1:0] window_valid;
  output wire [SLOTS*NBK_TIME_W-1:0] window_lo;
  output wire [SLOTS*NBK_TIME_W-1:0] window_hi;
  output wire [SLOTS*SLOTS-1:0] older;
  output wire [SLOTS*SLOTS-1:0] id_below;

  output wire retire_valid;
  output wire [NBK_TRIG_ID_W-1:0] retire_id;
  output wire [NBK_SUM_HITS_W-1:0] retire_hits;
  output wire [NBK_SUM_DROPS_W-1:0] retire_drops;

  output wire request_valid;
  output wire [NBK_TRIG_ID_W-1:0] request_first;
  output wire [NBK_TRIG_ID_W-1:0] request_id;
  output wire request_missed;
  output wire request_late;
  output wire request_busy;

  output wire trig_accepted_event;
  output wire trig_late_event;
  output wire trig_busy_event;
  output wire trig_missed_event;

  // Slots
  reg [SLOTS-1:0] valid_reg;
  reg [NBK_TRIG_ID_W-1:0] id_reg[0:SLOTS-1];
  reg [NBK_TIME_W-1:0] time_reg[0:SLOTS-1];
  reg [NBK_SUM_HITS_W-1:0] hits_reg[0:SLOTS-1];
  reg [NBK_SUM_DROPS_W-1:0] drops_reg[0:SLOTS-1];

  // older_reg[SLOTS*i+j]: slot i was filled before slot j
  reg [SLOTS*SLOTS-1:0] older_reg;

  // Intake
  reg have_last_reg;
  reg [NBK_TRIG_ID_W-1:0] last_reg;

  wire [NBK_TRIG_ID_W-1:0] id_step = s_trig_id - last_reg;
  wire id_new = !have_last_reg || ((id_step != {NBK_TRIG_ID_W{1'b0}}) && (id_step < ID_NEW_LIMIT));
  wire [MISSED_W-1:0] missed_count = have_last_reg ? id_step[MISSED_W-1:0] - 1'b1 : {MISSED_W{1'b0}};
  wire [SLOT_W-1:0] trig_slot = s_trig_id[SLOT_W-1:0];
  wire trig_late = s_trig_age > {{(NBK_RES_W - NBK_L_W) {1'b0}}, latency};
  wire trig_busy = valid_reg[trig_slot];
  wire judging = readout != NBK_READOUT_STREAM;
  wire trig_new = s_trig_valid && id_new;
  wire trig_counted = trig_new && judging;
  wire accept = trig_counted && !trig_late && !trig_busy;
  wire refuse_late = trig_counted && trig_late;
  wire refuse_busy = trig_counted && !trig_late && trig_busy;

  // Retirement, from registered comparisons. A slot written in the last cycle
  // is held back because its comparison was made on the old contents.
  reg [SLOTS-1:0] passed_reg;
  reg [SLOTS-1:0] changed_reg;
  reg [SLOTS-1:0] window_valid_reg;
  reg [NBK_TIME_W-1:0] lo_reg[0:SLOTS-1];
  reg [NBK_TIME_W-1:0] hi_reg[0:SLOTS-1];

  wire [SLOTS-1:0] retire_ready = passed_reg & valid_reg & ~changed_reg;
  reg [SLOT_W-1:0] retire_slot;


  always @* begin : retire_pick
    integer slot;
    retire_slot = {SLOT_W{1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (retire_ready[slot]) begin
        retire_slot = slot[SLOT_W-1:0];
      end
    end
  end

  wire retire_now = retire_take && retire_valid;
  wire [SLOTS-1:0] fill_hot = accept ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << trig_slot) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] clear_hot = retire_now ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << retire_slot) :
      {SLOTS{1'b0}};

  // Count updates from the record pipeline
  wire [NBK_SUM_DROPS_W:0] run_add = {{(NBK_SUM_DROPS_W + 1 - NBK_RUN_COUNT_W) {1'b0}}, run_count};

  integer other;

  // Saturating drop sums and retirement comparisons, one per slot
  wire [SLOTS*NBK_SUM_DROPS_W-1:0] drops_next;
  wire [SLOTS-1:0] passed_next;

  genvar lane;
  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_slot
      wire [NBK_SUM_DROPS_W:0] drops_sum = {1'b0, drops_reg[lane]} + run_add;
      wire [   NBK_TIME_W-1:0] past_end = decided - hi_reg[lane];

      assign drops_next[lane*NBK_SUM_DROPS_W+:NBK_SUM_DROPS_W] = (drops_sum > DROPS_MAX) ?
          DROPS_MAX[NBK_SUM_DROPS_W-1:0] : drops_sum[NBK_SUM_DROPS_W-1:0];
      assign passed_next[lane] = window_valid_reg[lane] && !past_end[NBK_TIME_W-1] &&
          (past_end != {NBK_TIME_W{1'b0}});
      assign window_lo[lane*NBK_TIME_W+:NBK_TIME_W] = lo_reg[lane];
      assign window_hi[lane*NBK_TIME_W+:NBK_TIME_W] = hi_reg[lane];
    end
  endgenerate

  always @(posedge clk) begin : slot_registers
    integer slot;
    if (rst) begin
      valid_reg     <= {SLOTS{1'b0}};
      older_reg     <= {SLOTS * SLOTS{1'b0}};
      have_last_reg <= 1'b0;
      last_reg      <= {NBK_TRIG_ID_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        id_reg[slot]    <= {NBK_TRIG_ID_W{1'b0}};
        time_reg[slot]  <= {NBK_TIME_W{1'b0}};
        hits_reg[slot]  <= {NBK_SUM_HITS_W{1'b0}};
        drops_reg[slot] <= {NBK_SUM_DROPS_W{1'b0}};
      end
    end else begin
      if (trig_new) begin
        have_last_reg <= 1'b1;
        last_reg      <= s_trig_id;
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (fill_hot[slot]) begin
          valid_reg[slot] <= 1'b1;
          id_reg[slot]    <= s_trig_id;
          // A trigger shown with the load pulse is already in the new base
          time_reg[slot]  <= s_trig_time;
          hits_reg[slot]  <= {NBK_SUM_HITS_W{1'b0}};
          drops_reg[slot] <= {NBK_SUM_DROPS_W{1'b0}};
          for (other = 0; other < SLOTS; other = other + 1) begin
            older_reg[SLOTS*slot+other] <= 1'b0;
            if (other != slot) begin
              older_reg[SLOTS*other+slot] <= 1'b1;
            end
          end
        end else begin
          if (clear_hot[slot]) begin
            valid_reg[slot] <= 1'b0;
          end
          if (sync_load) begin
            time_reg[slot] <= time_reg[slot] + sync_delta;
          end
          if (hit_valid && (hit_slot == slot[SLOT_W-1:0]) && (hits_reg[slot] != HITS_MAX)) begin
            hits_reg[slot] <= hits_reg[slot] + 1'b1;
          end
          if (run_valid && run_mask[slot]) begin
            drops_reg[slot] <= drops_next[slot*NBK_SUM_DROPS_W+:NBK_SUM_DROPS_W];
          end
        end
      end
    end
  end

  // Window edges and retirement comparisons

  always @(posedge clk) begin : slot_counts
    integer slot;
    if (rst) begin
      window_valid_reg <= {SLOTS{1'b0}};
      passed_reg       <= {SLOTS{1'b0}};
      changed_reg      <= {SLOTS{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        lo_reg[slot] <= {NBK_TIME_W{1'b0}};
        hi_reg[slot] <= {NBK_TIME_W{1'b0}};
      end
    end else begin
      changed_reg <= fill_hot | clear_hot;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        lo_reg[slot] <= time_reg[slot] - {{(NBK_TIME_W - NBK_PRE_W) {1'b0}}, pre};
        hi_reg[slot] <= time_reg[slot] + {{(NBK_TIME_W - NBK_POST_W) {1'b0}}, post};
        window_valid_reg[slot] <= valid_reg[slot] && !fill_hot[slot] && !clear_hot[slot] &&
            !sync_load;
        passed_reg[slot] <= passed_next[slot];
      end
    end
  end

  // id_below[SLOTS*i+j]: the ID in slot i is below the ID in slot j. The
  // IDs of occupied slots differ, so one flop serves each pair.
  genvar row;
  genvar column;
  generate
    for (row = 0; row < SLOTS; row = row + 1) begin : g_order_row
      for (column = 0; column < SLOTS; column = column + 1) begin : g_order
        if (row < column) begin : g_pair
          reg below_reg;

          always @(posedge clk) begin
            if (rst) begin
              below_reg <= 1'b0;
            end else begin
              below_reg <= id_reg[row] < id_reg[column];
            end
          end

          assign id_below[SLOTS*row+column] = below_reg;
          assign id_below[SLOTS*column+row] = !below_reg;
        end else if (row == column) begin : g_self
          assign id_below[SLOTS*row+column] = 1'b0;
        end
      end
    end
  endgenerate

  // Missed IDs are counted one a cycle, well inside the trigger spacing
  reg  [MISSED_LEFT_W-1:0] missed_left_reg;
  reg                      accepted_event_reg;
  reg                      late_event_reg;
  reg                      busy_event_reg;

  wire                     missed_busy = missed_left_reg != {MISSED_LEFT_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      missed_left_reg    <= {MISSED_LEFT_W{1'b0}};
      accepted_event_reg <= 1'b0;
      late_event_reg     <= 1'b0;
      busy_event_reg     <= 1'b0;
    end else begin
      missed_left_reg <= missed_left_reg - {{(MISSED_LEFT_W - 1) {1'b0}}, missed_busy} +
          (trig_counted ? {{(MISSED_LEFT_W - MISSED_W) {1'b0}}, missed_count} :
           {MISSED_LEFT_W{1'b0}});
      accepted_event_reg <= accept;
      late_event_reg <= refuse_late;
      busy_event_reg <= refuse_busy;
    end
  end

  assign window_valid        = window_valid_reg;
  assign older               = older_reg;

  assign retire_valid        = retire_enable && (retire_ready != {SLOTS{1'b0}});
  assign retire_id           = id_reg[retire_slot];
  assign retire_hits         = hits_reg[retire_slot];
  assign retire_drops        = drops_reg[retire_slot];

  // In streaming mode the write only clears old flags
  assign request_valid       = trig_new;
  assign request_first       = have_last_reg ? last_reg + 1'b1 : s_trig_id;
  assign request_id          = s_trig_id;
  assign request_missed      = judging;
  assign request_late        = refuse_late;
  assign request_busy        = refuse_busy;

  assign trig_accepted_event = accepted_event_reg;
  assign trig_late_event     = late_event_reg;
  assign trig_busy_event     = busy_event_reg;
  assign trig_missed_event   = missed_busy;

endmodule
