// Trigger matcher: takes records from the hit buffer in order, moves each stamp
// into the current time base with the running sum of pending sync jumps, and
// decides one record a cycle. A record waits in stage 2 until its last stamp is
// older than D = now - L - PRE - G, stage 3 compares it with all eight windows
// at once, stage 4 picks the matching trigger whose ID is the fewest steps after
// that of the oldest live trigger, and stage 5 counts it and writes the output
// event. Triggers retire once the decided time, the oldest of D, the oldest
// undecided record and the merge's low-water mark, is past their window, so a
// summary always follows the hits it counts.
module nbk_matcher (
    clk,
    rst,
    readout,
    latency,
    pre,
    post,
    now,
    epoch,
    s_trig_valid,
    s_trig_id,
    s_trig_time,
    s_trig_age,
    sync_load,
    sync_delta,
    s_rec_valid,
    s_rec_ready,
    s_rec_data,
    s_rec_lost,
    s_rec_lost_delta,
    oldest_valid,
    low_water,
    low_water_epoch,
    m_evt_valid,
    m_evt_ready,
    m_evt_kind,
    m_evt_body,
    m_evt_fine,
    m_evt_q,
    trig_accepted_event,
    trig_late_event,
    trig_busy_event,
    trig_missed_event,
    stale_event
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SLOTS = NBK_TRIG_SLOTS;
  localparam integer SLOT_W = 3;
  localparam integer EVT_W = 1 + NBK_FINE_W + NBK_KIND_W + NBK_BODY_W;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_COUNT_W = 3;
  localparam integer KIND_W = NBK_REC_KIND_HI - NBK_REC_KIND_LO + 1;
  localparam integer CHANNEL_SPAN_W = NBK_REC_SPAN_HI - NBK_REC_SPAN_LO + 1;
  localparam integer PACKET_TOP = NBK_PKT_SUB_HI;
  localparam integer BODY_LO = NBK_PKT_CRC_HI + 1;

  // A buffer run keeps its span below the flag bit (see the hit buffer)
  localparam integer RUN_SPAN_W = ((NBK_REC_BUFFER_RUN >= NBK_REC_SPAN_LO) &&
      (NBK_REC_BUFFER_RUN <= NBK_REC_SPAN_HI)) ? (NBK_REC_BUFFER_RUN - NBK_REC_SPAN_LO) :
      NBK_RUN_SPAN_W;

  localparam [NBK_TIME_W-1:0] G_TICKS = NBK_G_CYCLES[NBK_TIME_W-1:0];

  input wire clk;
  input wire rst;
  input wire [1:0] readout;
  input wire [NBK_L_W-1:0] latency;
  input wire [NBK_PRE_W-1:0] pre;
  input wire [NBK_POST_W-1:0] post;
  input wire [NBK_TIME_W-1:0] now;
  input wire [NBK_EPOCH_W-1:0] epoch;

  input wire s_trig_valid;
  input wire [NBK_TRIG_ID_W-1:0] s_trig_id;
  input wire [NBK_TIME_W-1:0] s_trig_time;
  input wire [NBK_RES_W-1:0] s_trig_age;

  input wire sync_load;
  input wire [NBK_TIME_W-1:0] sync_delta;

  input wire s_rec_valid;
  output wire s_rec_ready;
  input wire [NBK_REC_W-1:0] s_rec_data;
  input wire [NBK_LOST_W-1:0] s_rec_lost;
  input wire [NBK_TIME_W-1:0] s_rec_lost_delta;

  input wire oldest_valid;
  input wire [NBK_TIME_W-1:0] low_water;
  input wire [NBK_EPOCH_W-1:0] low_water_epoch;

  output wire m_evt_valid;
  input wire m_evt_ready;
  output wire [NBK_KIND_W-1:0] m_evt_kind;
  output wire [NBK_BODY_W-1:0] m_evt_body;
  output wire m_evt_fine;
  output wire [NBK_FINE_W-1:0] m_evt_q;

  output wire trig_accepted_event;
  output wire trig_late_event;
  output wire trig_busy_event;
  output wire trig_missed_event;
  output wire stale_event;

  // Stage 1 registers, declared here for the epoch bookkeeping
  reg                    s1_valid_reg;
  reg  [  NBK_REC_W-1:0] s1_data_reg;
  reg  [ NBK_LOST_W-1:0] s1_lost_reg;
  reg  [ NBK_TIME_W-1:0] s1_lost_delta_reg;
  wire                   s1_move;

  // Epochs
  wire                   freeze;
  wire [NBK_EPOCH_W-1:0] current_epoch = epoch;
  wire [ NBK_TIME_W-1:0] behind;
  wire [NBK_EPOCH_W-1:0] passed_epoch;
  wire [ NBK_TIME_W-1:0] shift_one;
  wire [ NBK_TIME_W-1:0] shift_two;
  wire [ NBK_TIME_W-1:0] shift_three;

  nbk_matcher_epochs u_epochs (
      .clk            (clk),
      .rst            (rst),
      .epoch          (epoch),
      .sync_load      (sync_load),
      .sync_delta     (sync_delta),
      .pass           (s1_move),
      .pass_marker    (s1_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] == NBK_REC_SYNC_MARKER),
      .pass_epoch     (s1_data_reg[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO]),
      .pass_stamp     (s1_data_reg[NBK_REC_STAMP_LO+:NBK_TIME_W]),
      .pass_lost      (s1_lost_reg),
      .pass_lost_delta(s1_lost_delta_reg),
      .behind         (behind),
      .passed_epoch   (passed_epoch),
      .shift_one      (shift_one),
      .shift_two      (shift_two),
      .shift_three    (shift_three),
      .freeze         (freeze)
  );

  // Shifts that bring a stamp from one, two or three loads back into the
  // current base, for the merge's low-water mark
  wire [NBK_TIME_W-1:0] shift_table[0:3];

  assign shift_table[0] = {NBK_TIME_W{1'b0}};
  assign shift_table[1] = shift_one;
  assign shift_table[2] = shift_two;
  assign shift_table[3] = shift_three;

  // Decision bound D, one cycle late and so never ahead of the true one
  reg [NBK_TIME_W-1:0] bound_reg;

  always @(posedge clk) begin
    if (rst) begin
      bound_reg <= {NBK_TIME_W{1'b0}};
    end else begin
      bound_reg <= now - {{(NBK_TIME_W - NBK_L_W) {1'b0}}, latency} -
          {{(NBK_TIME_W - NBK_PRE_W) {1'b0}}, pre} - G_TICKS;
    end
  end

  // Trigger table
  wire [           SLOTS-1:0] window_valid;
  wire [SLOTS*NBK_TIME_W-1:0] window_lo;
  wire [SLOTS*NBK_TIME_W-1:0] window_hi;
  wire [     SLOTS*SLOTS-1:0] older;
  wire [     SLOTS*SLOTS-1:0] id_below;
  wire                        retire_valid;
  wire                        retire_take;
  wire [   NBK_TRIG_ID_W-1:0] retire_id;
  wire [  NBK_SUM_HITS_W-1:0] retire_hits;
  wire [ NBK_SUM_DROPS_W-1:0] retire_drops;
  wire                        request_valid;
  wire [   NBK_TRIG_ID_W-1:0] request_first;
  wire [   NBK_TRIG_ID_W-1:0] request_id;
  wire                        request_missed;
  wire                        request_late;
  wire                        request_busy;
  wire                        count_hit;
  wire [          SLOT_W-1:0] count_slot;
  wire                        count_run;
  wire [           SLOTS-1:0] count_mask;
  wire [ NBK_RUN_COUNT_W-1:0] count_value;
  reg  [      NBK_TIME_W-1:0] decided_reg;

  nbk_matcher_table u_table (
      .clk                (clk),
      .rst                (rst),
      .readout            (readout),
      .latency            (latency),
      .pre                (pre),
      .post               (post),
      .s_trig_valid       (s_trig_valid),
      .s_trig_id          (s_trig_id),
      .s_trig_time        (s_trig_time),
      .s_trig_age         (s_trig_age),
      .sync_load          (sync_load),
      .sync_delta         (sync_delta),
      .decided            (decided_reg),
      .retire_enable      (!freeze),
      .retire_take        (retire_take),
      .hit_valid          (count_hit),
      .hit_slot           (count_slot),
      .run_valid          (count_run),
      .run_mask           (count_mask),
      .run_count          (count_value),
      .window_valid       (window_valid),
      .window_lo          (window_lo),
      .window_hi          (window_hi),
      .older              (older),
      .id_below           (id_below),
      .retire_valid       (retire_valid),
      .retire_id          (retire_id),
      .retire_hits        (retire_hits),
      .retire_drops       (retire_drops),
      .request_valid      (request_valid),
      .request_first      (request_first),
      .request_id         (request_id),
      .request_missed     (request_missed),
      .request_late       (request_late),
      .request_busy       (request_busy),
      .trig_accepted_event(trig_accepted_event),
      .trig_late_event    (trig_late_event),
      .trig_busy_event    (trig_busy_event),
      .trig_missed_event  (trig_missed_event)
  );

  // Late, busy and missed summaries, one flag per trigger ID
  wire                     quick_valid;
  wire                     quick_take;
  wire [NBK_TRIG_ID_W-1:0] quick_id;
  wire                     quick_late;
  wire                     quick_busy;
  wire                     quick_missed;

  nbk_matcher_summary u_summary (
      .clk     (clk),
      .rst     (rst),
      .s_valid (request_valid),
      .s_first (request_first),
      .s_id    (request_id),
      .s_missed(request_missed),
      .s_late  (request_late),
      .s_busy  (request_busy),
      .m_valid (quick_valid),
      .m_ready (quick_take),
      .m_id    (quick_id),
      .m_late  (quick_late),
      .m_busy  (quick_busy),
      .m_missed(quick_missed)
  );

  // Output queue
  wire                   out_ready;
  wire                   out_push;
  reg  [      EVT_W-1:0] out_data;
  wire [      EVT_W-1:0] out_head;

  // The queue's ready already tells whether it is full
  // verilator lint_off UNUSEDSIGNAL
  wire [OUT_COUNT_W-1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL

  nbk_fifo #(
      .WIDTH(EVT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data (out_data),
      .m_valid(m_evt_valid),
      .m_ready(m_evt_ready),
      .m_data (out_head),
      .count  (out_count)
  );

  assign m_evt_fine = out_head[EVT_W-1];
  assign m_evt_q    = out_head[NBK_KIND_W+NBK_BODY_W+:NBK_FINE_W];
  assign m_evt_kind = out_head[NBK_BODY_W+:NBK_KIND_W];
  assign m_evt_body = out_head[NBK_BODY_W-1:0];

  // Pipeline control. Stages 3 to 5 move together whenever the output can take
  // what stage 5 gives; a summary takes the output first.
  wire summary_emit = out_ready && (retire_valid || quick_valid);
  wire s5_emits;
  wire advance = out_ready && !freeze && !(summary_emit && s5_emits);

  assign retire_take = summary_emit && retire_valid;
  assign quick_take  = summary_emit && !retire_valid;

  // Stage 1: record as read
  wire [KIND_W-1:0] s1_kind = s1_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  wire s1_sync_marker = s1_kind == NBK_REC_SYNC_MARKER;
  wire s1_consistent = s1_data_reg[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] == passed_epoch;

  // A record whose epoch differs from the passed markers' lies before a sync
  // marker the buffer counted early, so its time is off by that marker's jump.
  // Time markers are flagged as well, only to keep them out of the decided time.
  wire s1_stale = !s1_sync_marker && !s1_consistent;
  wire [NBK_TIME_W-1:0] s1_first = s1_data_reg[NBK_REC_STAMP_LO+:NBK_TIME_W] + behind;
  wire [CHANNEL_SPAN_W-1:0] s1_span = (s1_kind != NBK_REC_RUN) ? {CHANNEL_SPAN_W{1'b0}} :
      s1_data_reg[NBK_REC_BUFFER_RUN] ?
      {{(CHANNEL_SPAN_W - RUN_SPAN_W) {1'b0}}, s1_data_reg[NBK_REC_SPAN_LO+:RUN_SPAN_W]} :
      s1_data_reg[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO];
  wire [NBK_TIME_W-1:0] s1_last = s1_first + {{(NBK_TIME_W - CHANNEL_SPAN_W) {1'b0}}, s1_span};
  wire [NBK_TIME_W-1:0] s1_lead = bound_reg - s1_last;
  wire s1_ripe = !s1_lead[NBK_TIME_W-1] && (s1_lead != {NBK_TIME_W{1'b0}});

  // Stage 2: wait until decidable
  reg s2_valid_reg;
  reg [NBK_REC_W-1:0] s2_data_reg;
  reg [NBK_TIME_W-1:0] s2_first_reg;
  reg [NBK_TIME_W-1:0] s2_last_reg;
  reg s2_stale_reg;
  reg s2_ripe_reg;

  wire [KIND_W-1:0] s2_kind = s2_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  wire s2_counted = (s2_kind == NBK_REC_HIT) || (s2_kind == NBK_REC_RUN);
  wire s2_judged = (readout != NBK_READOUT_STREAM) && s2_counted && !s2_stale_reg;
  wire s2_go = !s2_judged || s2_ripe_reg;
  wire [NBK_TIME_W-1:0] s2_lead = bound_reg - s2_last_reg;
  wire s2_ripe = !s2_lead[NBK_TIME_W-1] && (s2_lead != {NBK_TIME_W{1'b0}});
  wire s2_move = advance && s2_valid_reg && s2_go;
  wire s2_free = !s2_valid_reg || s2_move;

  // The record's own sync marker and those the buffer dropped right after it
  // pass as the record moves on, so its own conversion above still counts them
  assign s1_move     = s1_valid_reg && s2_free && !freeze;

  assign s_rec_ready = !s1_valid_reg || s1_move;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg      <= 1'b0;
      s1_data_reg       <= {NBK_REC_W{1'b0}};
      s1_lost_reg       <= {NBK_LOST_W{1'b0}};
      s1_lost_delta_reg <= {NBK_TIME_W{1'b0}};
    end else if (s_rec_ready) begin
      s1_valid_reg      <= s_rec_valid;
      s1_data_reg       <= s_rec_data;
      s1_lost_reg       <= s_rec_lost;
      s1_lost_delta_reg <= s_rec_lost_delta;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
      s2_data_reg  <= {NBK_REC_W{1'b0}};
      s2_first_reg <= {NBK_TIME_W{1'b0}};
      s2_last_reg  <= {NBK_TIME_W{1'b0}};
      s2_stale_reg <= 1'b0;
      s2_ripe_reg  <= 1'b0;
    end else if (s2_free) begin
      s2_valid_reg <= s1_move;
      s2_data_reg  <= s1_data_reg;
      s2_first_reg <= s1_first;
      s2_last_reg  <= s1_last;
      s2_stale_reg <= s1_stale;
      s2_ripe_reg  <= s1_ripe;
    end else begin
      if (sync_load) begin
        s2_first_reg <= s2_first_reg + sync_delta;
        s2_last_reg  <= s2_last_reg + sync_delta;
      end
      s2_ripe_reg <= s2_ripe;
    end
  end

  // Stage 3: every window compared at once
  reg                  s3_valid_reg;
  reg [ NBK_REC_W-1:0] s3_data_reg;
  reg [NBK_TIME_W-1:0] s3_first_reg;
  reg [NBK_TIME_W-1:0] s3_last_reg;
  reg                  s3_stale_reg;
  reg [           1:0] s3_mode_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
      s3_data_reg  <= {NBK_REC_W{1'b0}};
      s3_first_reg <= {NBK_TIME_W{1'b0}};
      s3_last_reg  <= {NBK_TIME_W{1'b0}};
      s3_stale_reg <= 1'b0;
      s3_mode_reg  <= NBK_READOUT_STREAM;
    end else if (advance) begin
      s3_valid_reg <= s2_move;
      s3_data_reg  <= s2_data_reg;
      s3_first_reg <= s2_first_reg;
      s3_last_reg  <= s2_last_reg;
      s3_stale_reg <= s2_stale_reg;
      s3_mode_reg  <= readout;
    end else begin
      if (sync_load) begin
        s3_first_reg <= s3_first_reg + sync_delta;
        s3_last_reg  <= s3_last_reg + sync_delta;
      end
    end
  end

  // A run overlaps a window when its first stamp is not after the window's end
  // and its last stamp not before the window's start; a hit is a run of one stamp
  wire [SLOTS-1:0] s3_reaches_end;
  wire [SLOTS-1:0] s3_reaches_start;

  genvar lane;
  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_compare
      wire [NBK_TIME_W-1:0] to_end = window_hi[lane*NBK_TIME_W+:NBK_TIME_W] - s3_first_reg;
      wire [NBK_TIME_W-1:0] from_start = s3_last_reg - window_lo[lane*NBK_TIME_W+:NBK_TIME_W];

      assign s3_reaches_end[lane]   = !to_end[NBK_TIME_W-1];
      assign s3_reaches_start[lane] = !from_start[NBK_TIME_W-1];
    end
  endgenerate

  wire [     SLOTS-1:0] s3_match = window_valid & s3_reaches_end & s3_reaches_start;
  wire [     SLOTS-1:0] s3_alive = window_valid & s3_reaches_end;

  // Stage 4: tag pick
  reg                   s4_valid_reg;
  reg  [ NBK_REC_W-1:0] s4_data_reg;
  reg  [NBK_TIME_W-1:0] s4_first_reg;
  reg                   s4_stale_reg;
  reg  [           1:0] s4_mode_reg;
  reg  [     SLOTS-1:0] s4_match_reg;
  reg  [     SLOTS-1:0] s4_alive_reg;

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
      s4_data_reg  <= {NBK_REC_W{1'b0}};
      s4_first_reg <= {NBK_TIME_W{1'b0}};
      s4_stale_reg <= 1'b0;
      s4_mode_reg  <= NBK_READOUT_STREAM;
      s4_match_reg <= {SLOTS{1'b0}};
      s4_alive_reg <= {SLOTS{1'b0}};
    end else if (advance) begin
      s4_valid_reg <= s3_valid_reg;
      s4_data_reg  <= s3_data_reg;
      s4_first_reg <= s3_first_reg;
      s4_stale_reg <= s3_stale_reg;
      s4_mode_reg  <= s3_mode_reg;
      s4_match_reg <= s3_match;
      s4_alive_reg <= s3_alive;
    end else if (sync_load) begin
      s4_first_reg <= s4_first_reg + sync_delta;
    end
  end

  // IDs are counted from that of the oldest slot whose window has not yet
  // ended before this record, which is the oldest occupied slot once every
  // trigger that ended earlier has retired
  reg     [ SLOTS-1:0] s4_oldest_hot;
  reg     [ SLOTS-1:0] s4_from_start;
  reg     [ SLOTS-1:0] s4_pick_hot;
  reg     [SLOT_W-1:0] s4_pick;

  integer              slot;
  integer              other;

  always @* begin
    s4_oldest_hot = s4_alive_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (other = 0; other < SLOTS; other = other + 1) begin
        if (s4_alive_reg[other] && older[SLOTS*other+slot]) begin
          s4_oldest_hot[slot] = 1'b0;
        end
      end
    end

    // Slots whose ID is not below the start's
    s4_from_start = {SLOTS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (other = 0; other < SLOTS; other = other + 1) begin
        if (s4_oldest_hot[other] && !id_below[SLOTS*slot+other]) begin
          s4_from_start[slot] = 1'b1;
        end
      end
    end

    // The tag goes by ID distance mod 128 and not by slot, because missed IDs
    // can spread the live IDs over more than eight, and then the two orders part.
    // Slot i comes before slot j when an odd number of these hold: i from the
    // start, j from the start, ID i below ID j.
    s4_pick_hot = s4_match_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (other = 0; other < SLOTS; other = other + 1) begin
        if ((other != slot) && s4_match_reg[other] &&
            (s4_from_start[other] ^ s4_from_start[slot] ^ id_below[SLOTS*other+slot])) begin
          s4_pick_hot[slot] = 1'b0;
        end
      end
    end

    s4_pick = {SLOT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (s4_pick_hot[slot]) begin
        s4_pick = s4_pick | slot[SLOT_W-1:0];
      end
    end
  end

  wire                  s4_multi = (s4_match_reg & (s4_match_reg - 1'b1)) != {SLOTS{1'b0}};

  // Stage 5: count and emit
  reg                   s5_valid_reg;
  reg  [ NBK_REC_W-1:0] s5_data_reg;
  reg  [NBK_TIME_W-1:0] s5_first_reg;
  reg                   s5_stale_reg;
  reg  [           1:0] s5_mode_reg;
  reg  [     SLOTS-1:0] s5_match_reg;
  reg  [    SLOT_W-1:0] s5_pick_reg;
  reg                   s5_multi_reg;

  always @(posedge clk) begin
    if (rst) begin
      s5_valid_reg <= 1'b0;
      s5_data_reg  <= {NBK_REC_W{1'b0}};
      s5_first_reg <= {NBK_TIME_W{1'b0}};
      s5_stale_reg <= 1'b0;
      s5_mode_reg  <= NBK_READOUT_STREAM;
      s5_match_reg <= {SLOTS{1'b0}};
      s5_pick_reg  <= {SLOT_W{1'b0}};
      s5_multi_reg <= 1'b0;
    end else if (advance) begin
      s5_valid_reg <= s4_valid_reg;
      s5_data_reg  <= s4_data_reg;
      s5_first_reg <= s4_first_reg;
      s5_stale_reg <= s4_stale_reg;
      s5_mode_reg  <= s4_mode_reg;
      s5_match_reg <= s4_match_reg;
      s5_pick_reg  <= s4_pick;
      s5_multi_reg <= s4_multi;
    end else if (sync_load) begin
      s5_first_reg <= s5_first_reg + sync_delta;
    end
  end

  wire [KIND_W-1:0] s5_kind = s5_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  wire              s5_hit = s5_kind == NBK_REC_HIT;
  wire              s5_run = s5_kind == NBK_REC_RUN;
  wire              s5_marker = !s5_hit && !s5_run;
  wire              s5_streaming = s5_mode_reg == NBK_READOUT_STREAM;
  wire              s5_triggered = s5_mode_reg == NBK_READOUT_TRIGGERED;
  wire              s5_judged = !s5_streaming && !s5_stale_reg;
  wire              s5_tagged = s5_judged && s5_hit && (s5_match_reg != {SLOTS{1'b0}});

  assign s5_emits = s5_valid_reg && (s5_marker || s5_tagged || !s5_triggered);

  wire s5_leave = advance && s5_valid_reg;

  // With fine time the later samples of a matched hit leave untagged
  wire [NBK_SAMPLE_W-1:0] s5_sample = s5_data_reg[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO];
  wire s5_fine = s5_hit && s5_data_reg[NBK_REC_FINE];
  wire s5_tag_packet = s5_tagged && !(s5_fine && s5_sample != {NBK_SAMPLE_W{1'b0}});

  // A summary counts hits, so only the first sample of a hit counts
  assign count_hit = s5_leave && s5_tagged &&
      (s5_data_reg[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] == {NBK_SAMPLE_W{1'b0}});
  assign count_slot = s5_pick_reg;
  assign count_run = s5_leave && s5_judged && s5_run;
  assign count_mask = s5_match_reg;
  assign count_value = s5_data_reg[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO];

  // Packet bodies
  reg [PACKET_TOP:BODY_LO] record_packet;
  reg [    NBK_KIND_W-1:0] record_kind;
  reg [PACKET_TOP:BODY_LO] summary_packet;

  always @* begin
    record_packet = {NBK_BODY_W{1'b0}};
    record_kind   = NBK_KIND_CTRL;
    case (s5_kind)
      NBK_REC_HIT: begin
        record_kind = s5_tag_packet ? NBK_KIND_TAG : NBK_KIND_HIT;
        record_packet[NBK_HIT_CHANNEL_HI:NBK_HIT_CHANNEL_LO] =
            s5_data_reg[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO];
        record_packet[NBK_HIT_STAMP_HI:NBK_HIT_STAMP_LO] =
            s5_data_reg[NBK_REC_STAMP_LO+:NBK_HIT_STAMP_HI-NBK_HIT_STAMP_LO+1];
        record_packet[NBK_HIT_CODE_HI:NBK_HIT_CODE_LO] =
            s5_data_reg[NBK_REC_CODE_HI:NBK_REC_CODE_LO];
        record_packet[NBK_HIT_SAMPLE_HI:NBK_HIT_SAMPLE_LO] = s5_sample;
        if (s5_tag_packet) begin
          record_packet[NBK_HIT_MULTI]                   = s5_multi_reg;
          record_packet[NBK_HIT_TRIG_HI:NBK_HIT_TRIG_LO] = s5_pick_reg;
        end
      end
      NBK_REC_RUN: begin
        record_packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = NBK_SUB_DROP_RUN;
        record_packet[NBK_RUN_FIRST_HI:NBK_RUN_FIRST_LO] =
            s5_data_reg[NBK_REC_STAMP_LO+:NBK_RUN_FIRST_HI-NBK_RUN_FIRST_LO+1];
        record_packet[NBK_RUN_COUNT_HI:NBK_RUN_COUNT_LO] =
            s5_data_reg[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO];
        record_packet[NBK_RUN_BUFFER] = s5_data_reg[NBK_REC_BUFFER_RUN];
      end
      NBK_REC_TIME_MARKER: begin
        record_packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = NBK_SUB_TIME_MARKER;
        record_packet[NBK_TMK_HIGH_HI:NBK_TMK_HIGH_LO] =
            s5_data_reg[NBK_REC_STAMP_HI-:NBK_TMK_HIGH_HI-NBK_TMK_HIGH_LO+1];
        record_packet[NBK_TMK_EPOCH_HI:NBK_TMK_EPOCH_LO] =
            s5_data_reg[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
      end
      default: begin
        record_packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = NBK_SUB_SYNC_MARKER;
        record_packet[NBK_SMK_DELTA_HI:NBK_SMK_DELTA_LO] =
            s5_data_reg[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
        record_packet[NBK_SMK_SEQ_HI:NBK_SMK_SEQ_LO] = s5_data_reg[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO];
        record_packet[NBK_SMK_EPOCH_HI:NBK_SMK_EPOCH_LO] =
            s5_data_reg[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
      end
    endcase

    summary_packet                                = {NBK_BODY_W{1'b0}};
    summary_packet[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = NBK_SUB_SUMMARY;
    if (retire_valid) begin
      summary_packet[NBK_SUM_ID_HI:NBK_SUM_ID_LO]       = retire_id;
      summary_packet[NBK_SUM_HITS_HI:NBK_SUM_HITS_LO]   = retire_hits;
      summary_packet[NBK_SUM_DROPS_HI:NBK_SUM_DROPS_LO] = retire_drops;
    end else begin
      summary_packet[NBK_SUM_ID_HI:NBK_SUM_ID_LO] = quick_id;
      summary_packet[NBK_SUM_LATE]                = quick_late;
      summary_packet[NBK_SUM_BUSY]                = quick_busy;
      summary_packet[NBK_SUM_MISSED]              = quick_missed;
    end

    if (summary_emit) begin
      out_data = {1'b0, {NBK_FINE_W{1'b0}}, NBK_KIND_CTRL, summary_packet};
    end else begin
      out_data = {
        s5_fine,
        s5_fine ? s5_data_reg[NBK_REC_Q_HI:NBK_REC_Q_LO] : {NBK_FINE_W{1'b0}},
        record_kind,
        record_packet
      };
    end
  end

  assign out_push = summary_emit || (advance && s5_emits);

  // Decided time. The candidates are sampled together, so the minimum is never
  // newer than the oldest record still undecided anywhere ahead of the matcher.
  wire [NBK_EPOCH_W-1:0] water_distance = current_epoch - low_water_epoch;

  reg own_valid;
  reg [NBK_TIME_W-1:0] own_time;

  wire s1_holds = s1_valid_reg && !s1_stale && !s1_sync_marker;
  wire s2_holds = s2_valid_reg && !s2_stale_reg && (s2_kind != NBK_REC_SYNC_MARKER);
  wire s3_holds = s3_valid_reg && !s3_stale_reg &&
      (s3_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] != NBK_REC_SYNC_MARKER);
  wire s4_holds = s4_valid_reg && !s4_stale_reg &&
      (s4_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] != NBK_REC_SYNC_MARKER);
  wire s5_holds = s5_valid_reg && !s5_stale_reg && (s5_kind != NBK_REC_SYNC_MARKER);

  // Records in the pipeline are in stream order, so the one nearest the output is oldest
  always @* begin
    own_valid = 1'b1;
    if (s5_holds) begin
      own_time = s5_first_reg;
    end else if (s4_holds) begin
      own_time = s4_first_reg;
    end else if (s3_holds) begin
      own_time = s3_first_reg;
    end else if (s2_holds) begin
      own_time = s2_first_reg;
    end else begin
      own_valid = s1_holds;
      own_time  = s1_first;
    end
  end

  reg  [NBK_TIME_W-1:0] sample_bound_reg;
  reg  [  NBK_TIME_W:0] sample_buffer_reg;
  reg  [  NBK_TIME_W:0] sample_water_reg;
  reg  [  NBK_TIME_W:0] sample_own_reg;
  reg  [NBK_TIME_W-1:0] pair_head_reg;
  reg  [  NBK_TIME_W:0] pair_tail_reg;

  // The bound D is always there, so the head pair and the result always are
  // verilator lint_off UNUSEDSIGNAL
  wire                  pick_head_valid;
  wire                  pick_final_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [NBK_TIME_W-1:0] pick_head;
  wire                  pick_tail_valid;
  wire [NBK_TIME_W-1:0] pick_tail;
  wire [NBK_TIME_W-1:0] pick_final;

  nbk_matcher_oldest u_pick_head (
      .a_valid(1'b1),
      .a      (sample_bound_reg),
      .b_valid(sample_buffer_reg[NBK_TIME_W]),
      .b      (sample_buffer_reg[NBK_TIME_W-1:0]),
      .y_valid(pick_head_valid),
      .y      (pick_head)
  );

  nbk_matcher_oldest u_pick_tail (
      .a_valid(sample_water_reg[NBK_TIME_W]),
      .a      (sample_water_reg[NBK_TIME_W-1:0]),
      .b_valid(sample_own_reg[NBK_TIME_W]),
      .b      (sample_own_reg[NBK_TIME_W-1:0]),
      .y_valid(pick_tail_valid),
      .y      (pick_tail)
  );

  nbk_matcher_oldest u_pick_final (
      .a_valid(1'b1),
      .a      (pair_head_reg),
      .b_valid(pair_tail_reg[NBK_TIME_W]),
      .b      (pair_tail_reg[NBK_TIME_W-1:0]),
      .y_valid(pick_final_valid),
      .y      (pick_final)
  );

  // Read floor: the current-base first stamp of the last record that left
  // stage 1 with a time of its own. Stream order is time order in the current
  // base, so no record still in the buffer is older, whatever its epoch. It
  // starts at the tile time of the reset, which no later stamp precedes.
  reg [NBK_TIME_W-1:0] read_floor_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_floor_reg <= now;
    end else if (sync_load) begin
      read_floor_reg <= read_floor_reg + sync_delta;
    end else if (s1_move && s1_holds) begin
      read_floor_reg <= s1_first;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sample_bound_reg  <= {NBK_TIME_W{1'b0}};
      sample_buffer_reg <= {(NBK_TIME_W + 1) {1'b0}};
      sample_water_reg  <= {(NBK_TIME_W + 1) {1'b0}};
      sample_own_reg    <= {(NBK_TIME_W + 1) {1'b0}};
      pair_head_reg     <= {NBK_TIME_W{1'b0}};
      pair_tail_reg     <= {(NBK_TIME_W + 1) {1'b0}};
      decided_reg       <= {NBK_TIME_W{1'b0}};
    end else begin
      sample_bound_reg  <= bound_reg;
      sample_buffer_reg <= {oldest_valid, read_floor_reg};
      sample_water_reg  <= {1'b1, low_water + shift_table[water_distance]};
      sample_own_reg    <= {own_valid, own_time};

      pair_head_reg     <= pick_head;
      pair_tail_reg     <= {pick_tail_valid, pick_tail};
      decided_reg       <= pick_final;
    end
  end

  // Events
  reg stale_event_reg;

  always @(posedge clk) begin
    if (rst) begin
      stale_event_reg <= 1'b0;
    end else begin
      stale_event_reg <= s5_leave && !s5_streaming && s5_stale_reg && !s5_marker;
    end
  end

  assign stale_event = stale_event_reg;

endmodule
