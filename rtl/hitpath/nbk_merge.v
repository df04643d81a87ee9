// Time-order merge of the channel FIFO heads and the time and sync markers,
// one record per clock. We release a head only once every older record must
// already sit in some channel FIFO: H ticks after its stamp, counted in the
// time base of its own epoch, or H cycles after the sync that ended that
// epoch. A releasable head moves into its group queue in the cycle it becomes
// releasable unless that queue is full, and then the queue head is older, so
// every group queue stays sorted and the top, which always takes the oldest
// queue head or marker, is never passed by an older record. Markers release
// one cycle after records of the same key, the cycle those records need to
// reach a group queue.
module nbk_merge (
    clk,
    rst,
    s_head_valid,
    s_head_ready,
    s_head_data,
    now,
    epoch,
    horizon,
    sync_load,
    s_tmark_valid,
    s_tmark_stamp,
    s_tmark_epoch,
    s_smark_valid,
    s_smark_delta,
    s_smark_seq,
    s_smark_epoch,
    m_rec_valid,
    m_rec_data,
    low_water,
    low_water_epoch
);

  parameter integer NUM_CHANNELS = 64;

  // Most shared constants go unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer GROUP_SIZE = 8;
  localparam integer GROUP_INDEX_W = 3;
  localparam integer NUM_GROUPS = (NUM_CHANNELS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam integer PADDED_CHANNELS = NUM_GROUPS * GROUP_SIZE;
  localparam integer QUEUE_W = GROUP_INDEX_W + NBK_ENT_W;
  localparam integer AGES = 1 << NBK_EPOCH_W;
  localparam integer SINCE_W = NBK_H_W + 1;
  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};
  localparam integer TMARK_W = NBK_EPOCH_W + NBK_TIME_W;
  localparam integer TMARK_DEPTH = 2;
  localparam integer SMARK_W = NBK_EPOCH_W + NBK_TRIG_ID_W + NBK_TIME_W;
  localparam integer SMARK_DEPTH = AGES;
  localparam integer SPAN_LO = NBK_ENT_PAYLOAD_LO;
  localparam integer REST_W = (NBK_MAX_SAMPLES - 1) * NBK_CODE_W;

  // Top candidates: time marker, sync marker, then the groups
  localparam integer TMARK_SLOT = 0;
  localparam integer SMARK_SLOT = 1;
  localparam integer GROUP_SLOT = 2;
  localparam integer CANDIDATES = GROUP_SLOT + NUM_GROUPS;

  // Low-water inputs: every group, the hit being expanded, the floor
  localparam integer WATER_INPUTS = NUM_GROUPS + 2;

  input wire clk;
  input wire rst;

  input wire [NUM_CHANNELS-1:0] s_head_valid;
  output wire [NUM_CHANNELS-1:0] s_head_ready;
  input wire [NUM_CHANNELS*NBK_ENT_W-1:0] s_head_data;

  input wire [NBK_TIME_W-1:0] now;
  input wire [NBK_EPOCH_W-1:0] epoch;
  input wire [NBK_H_W-1:0] horizon;
  input wire sync_load;

  input wire s_tmark_valid;
  input wire [NBK_TIME_W-1:0] s_tmark_stamp;
  input wire [NBK_EPOCH_W-1:0] s_tmark_epoch;

  input wire s_smark_valid;
  input wire [NBK_TIME_W-1:0] s_smark_delta;
  input wire [NBK_TRIG_ID_W-1:0] s_smark_seq;
  input wire [NBK_EPOCH_W-1:0] s_smark_epoch;

  output wire m_rec_valid;
  output wire [NBK_REC_W-1:0] m_rec_data;

  output wire [NBK_TIME_W-1:0] low_water;
  output wire [NBK_EPOCH_W-1:0] low_water_epoch;

  genvar g;

  // Horizon in use. A channel keeps the HORIZON of the cycle its sequence
  // started, so a larger value is taken at once and a smaller one only after
  // it has been stable for the old value's number of cycles.
  reg [NBK_H_W-1:0] horizon_reg;
  reg [NBK_H_W-1:0] horizon_seen_reg;
  reg [NBK_H_W-1:0] shrink_wait_reg;

  always @(posedge clk) begin
    horizon_seen_reg <= horizon;
    if (rst) begin
      horizon_reg     <= horizon;
      shrink_wait_reg <= {NBK_H_W{1'b0}};
    end else if (horizon >= horizon_reg) begin
      horizon_reg     <= horizon;
      shrink_wait_reg <= {NBK_H_W{1'b0}};
    end else if (horizon != horizon_seen_reg) begin
      shrink_wait_reg <= {NBK_H_W{1'b0}};
    end else if (shrink_wait_reg == horizon_reg) begin
      horizon_reg     <= horizon;
      shrink_wait_reg <= {NBK_H_W{1'b0}};
    end else begin
      shrink_wait_reg <= shrink_wait_reg + 1'b1;
    end
  end

  // Time bases, one per epoch age. The tile time of an ended epoch keeps
  // counting here as if no sync had happened, so its records keep the release
  // rule they had before the sync. since_reg counts the cycles from the sync
  // that ended the epoch.
  wire [     NBK_TIME_W-1:0] horizon_wide = {{(NBK_TIME_W - NBK_H_W) {1'b0}}, horizon_reg};
  wire [AGES*NBK_TIME_W-1:0] threshold_regs;
  wire [   AGES*SINCE_W-1:0] since_regs;

  generate
    for (g = 0; g < AGES; g = g + 1) begin : g_base
      reg  [NBK_TIME_W-1:0] base_reg;
      reg  [NBK_TIME_W-1:0] threshold_reg;
      wire [NBK_TIME_W-1:0] base_next;

      if (g == 0) begin : g_current
        assign base_next              = now + 1'b1;
        assign since_regs[0+:SINCE_W] = {SINCE_W{1'b0}};
      end else begin : g_ended
        reg  [SINCE_W-1:0] since_reg;
        wire [SINCE_W-1:0] since_shifted;

        assign base_next = (sync_load ? g_base[g-1].base_reg : base_reg) + 1'b1;
        if (g == 1) begin : g_last
          assign since_shifted = sync_load ? {SINCE_W{1'b0}} : since_reg;
        end else begin : g_earlier
          assign since_shifted = sync_load ? g_base[g-1].g_ended.since_reg : since_reg;
        end

        always @(posedge clk) begin
          if (rst) begin
            since_reg <= SINCE_MAX;
          end else if (since_shifted != SINCE_MAX) begin
            since_reg <= since_shifted + 1'b1;
          end else begin
            since_reg <= SINCE_MAX;
          end
        end

        assign since_regs[g*SINCE_W+:SINCE_W] = since_reg;
      end

      // Time values, not control state: they follow the tile time in reset
      // too, so the low-water mark is right from the first cycle after it
      always @(posedge clk) begin
        base_reg      <= base_next;
        threshold_reg <= base_next - horizon_wide;
      end

      assign threshold_regs[g*NBK_TIME_W+:NBK_TIME_W] = threshold_reg;
    end
  endgenerate

  // Release rule of this cycle. In the cycle of the load the tables have not
  // shifted yet, so every entry is read one age down, and the current epoch
  // has no threshold because its time base starts only now.
  reg     [AGES*NBK_TIME_W-1:0] threshold;
  reg     [           AGES-1:0] threshold_valid;
  reg     [   AGES*SINCE_W-1:0] since;
  reg     [           AGES-1:0] epoch_final;
  reg     [             AGES:0] marker_final;
  integer                       age;

  always @* begin
    threshold       = threshold_regs;
    since           = since_regs;
    threshold_valid = {AGES{1'b1}};
    if (sync_load) begin
      threshold          = {threshold_regs[0+:(AGES-1)*NBK_TIME_W], threshold_regs[0+:NBK_TIME_W]};
      since              = {since_regs[SINCE_W+:(AGES-2)*SINCE_W], {(2 * SINCE_W) {1'b0}}};
      threshold_valid[0] = 1'b0;
    end
    epoch_final[0]  = 1'b0;
    marker_final[0] = 1'b0;
    for (age = 1; age < AGES; age = age + 1) begin
      epoch_final[age]  = (since[age*SINCE_W+:SINCE_W] >= {1'b0, horizon_reg});
      marker_final[age] = (since[age*SINCE_W+:SINCE_W] > {1'b0, horizon_reg});
    end
    marker_final[AGES] = 1'b1;
  end

  wire [NBK_TIME_W-1:0] threshold_of_age[0:AGES-1];

  generate
    for (g = 0; g < AGES; g = g + 1) begin : g_age
      assign threshold_of_age[g] = threshold[g*NBK_TIME_W+:NBK_TIME_W];
    end
  endgenerate

  // Groups
  wire [          PADDED_CHANNELS-1:0] head_valid;
  wire [PADDED_CHANNELS*NBK_ENT_W-1:0] head_data;
  // Ready of the padding channels of a reduced build goes nowhere
  // verilator lint_off UNUSEDSIGNAL
  wire [          PADDED_CHANNELS-1:0] head_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [               NUM_GROUPS-1:0] queue_valid;
  wire [               NUM_GROUPS-1:0] queue_ready;
  wire [       NUM_GROUPS*QUEUE_W-1:0] queue_data;
  wire [               NUM_GROUPS-1:0] group_oldest_valid;
  wire [   NUM_GROUPS*NBK_EPOCH_W-1:0] group_oldest_epoch;
  wire [    NUM_GROUPS*NBK_TIME_W-1:0] group_oldest_stamp;

  generate
    if (PADDED_CHANNELS > NUM_CHANNELS) begin : g_pad
      assign head_valid = {{(PADDED_CHANNELS - NUM_CHANNELS) {1'b0}}, s_head_valid};
      assign head_data  = {{((PADDED_CHANNELS - NUM_CHANNELS) * NBK_ENT_W) {1'b0}}, s_head_data};
    end else begin : g_full
      assign head_valid = s_head_valid;
      assign head_data  = s_head_data;
    end
  endgenerate

  assign s_head_ready = head_ready[NUM_CHANNELS-1:0];

  generate
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin : g_group
      nbk_merge_group #(
          .SIZE(GROUP_SIZE)
      ) group (
          .clk            (clk),
          .rst            (rst),
          .epoch          (epoch),
          .threshold      (threshold),
          .threshold_valid(threshold_valid),
          .epoch_final    (epoch_final),
          .s_head_valid   (head_valid[g*GROUP_SIZE+:GROUP_SIZE]),
          .s_head_ready   (head_ready[g*GROUP_SIZE+:GROUP_SIZE]),
          .s_head_data    (head_data[g*GROUP_SIZE*NBK_ENT_W+:GROUP_SIZE*NBK_ENT_W]),
          .m_queue_valid  (queue_valid[g]),
          .m_queue_ready  (queue_ready[g]),
          .m_queue_data   (queue_data[g*QUEUE_W+:QUEUE_W]),
          .oldest_valid   (group_oldest_valid[g]),
          .oldest_epoch   (group_oldest_epoch[g*NBK_EPOCH_W+:NBK_EPOCH_W]),
          .oldest_stamp   (group_oldest_stamp[g*NBK_TIME_W+:NBK_TIME_W])
      );
    end
  endgenerate

  // Marker queues
  // The ready and count of both marker queues are read only by the checker:
  // a marker never meets a full queue at the sync spacing the timing unit
  // keeps.
  // verilator lint_off UNUSEDSIGNAL
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-net"
  wire                             tmark_ready;
  wire [$clog2(TMARK_DEPTH+1)-1:0] tmark_count;
  wire                             smark_ready;
  wire [$clog2(SMARK_DEPTH+1)-1:0] smark_count;
`pragma diagnostic pop
  // verilator lint_on UNUSEDSIGNAL
  wire                             tmark_valid;
  wire                             tmark_take;
  wire [              TMARK_W-1:0] tmark_data;
  wire [          NBK_EPOCH_W-1:0] tmark_epoch = tmark_data[NBK_TIME_W+:NBK_EPOCH_W];
  wire [           NBK_TIME_W-1:0] tmark_stamp = tmark_data[NBK_TIME_W-1:0];

  nbk_fifo #(
      .WIDTH(TMARK_W),
      .DEPTH(TMARK_DEPTH)
  ) tmark_queue (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(s_tmark_valid),
      .s_ready(tmark_ready),
      .s_data ({s_tmark_epoch, s_tmark_stamp}),
      .m_valid(tmark_valid),
      .m_ready(tmark_take),
      .m_data (tmark_data),
      .count  (tmark_count)
  );

  wire                     smark_valid;
  wire                     smark_take;
  wire [      SMARK_W-1:0] smark_data;
  wire [  NBK_EPOCH_W-1:0] smark_epoch = smark_data[NBK_TIME_W+NBK_TRIG_ID_W+:NBK_EPOCH_W];
  wire [NBK_TRIG_ID_W-1:0] smark_seq = smark_data[NBK_TIME_W+:NBK_TRIG_ID_W];
  wire [   NBK_TIME_W-1:0] smark_delta = smark_data[NBK_TIME_W-1:0];

  nbk_fifo #(
      .WIDTH(SMARK_W),
      .DEPTH(SMARK_DEPTH)
  ) smark_queue (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(s_smark_valid),
      .s_ready(smark_ready),
      .s_data ({s_smark_epoch, s_smark_seq, s_smark_delta}),
      .m_valid(smark_valid),
      .m_ready(smark_take),
      .m_data (smark_data),
      .count  (smark_count)
  );

  // A time marker releases a cycle after a record one tick older, and a sync
  // marker a cycle after the last records of the epoch before it.
  wire [NBK_EPOCH_W-1:0] tmark_age = epoch - tmark_epoch;
  wire [NBK_EPOCH_W-1:0] smark_age = epoch - smark_epoch;
  wire [NBK_TIME_W-1:0] tmark_limit = threshold_of_age[tmark_age];
  wire [NBK_TIME_W-1:0] tmark_difference = tmark_stamp - tmark_limit;
  wire tmark_release = tmark_valid &&
      ((threshold_valid[tmark_age] && tmark_difference[NBK_TIME_W-1]) ||
       marker_final[{1'b0, tmark_age}]);
  wire smark_release = smark_valid && marker_final[{1'b0, smark_age}+1'b1];

  // Top compare
  reg [CANDIDATES-1:0] candidate_valid;
  integer slot;
  reg [CANDIDATES-1:0] candidate_first;
  reg [CANDIDATES*NBK_EPOCH_W-1:0] candidate_epoch;
  reg [CANDIDATES*NBK_TIME_W-1:0] candidate_stamp;
  wire [CANDIDATES-1:0] grant;

  always @* begin
    candidate_valid                                      = {CANDIDATES{1'b0}};
    candidate_first                                      = {CANDIDATES{1'b0}};
    candidate_epoch                                      = {(CANDIDATES * NBK_EPOCH_W) {1'b0}};
    candidate_stamp                                      = {(CANDIDATES * NBK_TIME_W) {1'b0}};

    candidate_valid[TMARK_SLOT]                          = tmark_release;
    candidate_epoch[TMARK_SLOT*NBK_EPOCH_W+:NBK_EPOCH_W] = tmark_epoch;
    candidate_stamp[TMARK_SLOT*NBK_TIME_W+:NBK_TIME_W]   = tmark_stamp;

    candidate_valid[SMARK_SLOT]                          = smark_release;
    candidate_first[SMARK_SLOT]                          = 1'b1;
    candidate_epoch[SMARK_SLOT*NBK_EPOCH_W+:NBK_EPOCH_W] = smark_epoch;

    for (slot = 0; slot < NUM_GROUPS; slot = slot + 1) begin
      candidate_valid[GROUP_SLOT+slot] = queue_valid[slot];
      candidate_epoch[(GROUP_SLOT+slot)*NBK_EPOCH_W+:NBK_EPOCH_W] =
          queue_data[slot*QUEUE_W+NBK_ENT_EPOCH_LO+:NBK_EPOCH_W];
      candidate_stamp[(GROUP_SLOT+slot)*NBK_TIME_W+:NBK_TIME_W] =
          queue_data[slot*QUEUE_W+NBK_ENT_STAMP_LO+:NBK_TIME_W];
    end
  end

  nbk_merge_select #(
      .COUNT(CANDIDATES)
  ) top_select (
      .epoch          (epoch),
      .candidate_valid(candidate_valid),
      .candidate_epoch(candidate_epoch),
      .candidate_first(candidate_first),
      .candidate_stamp(candidate_stamp),
      .grant          (grant)
  );

  // First record of the winner, and what is left of a multi-sample hit
  reg     [    NBK_REC_W-1:0] first_record;
  integer                     winner;
  reg     [ NBK_SAMPLE_W-1:0] first_more;
  reg     [       REST_W-1:0] first_rest;
  reg     [      QUEUE_W-1:0] group_entry;
  reg     [    NBK_ENT_W-1:0] entry;
  reg     [NBK_CHANNEL_W-1:0] channel;

  always @* begin
    group_entry = {QUEUE_W{1'b0}};
    channel     = {NBK_CHANNEL_W{1'b0}};
    for (winner = 0; winner < NUM_GROUPS; winner = winner + 1) begin
      if (grant[GROUP_SLOT+winner]) begin
        group_entry = group_entry | queue_data[winner*QUEUE_W+:QUEUE_W];
        channel     = channel | {winner[NBK_CHANNEL_W-GROUP_INDEX_W-1:0], {GROUP_INDEX_W{1'b0}}};
      end
    end
    entry = group_entry[NBK_ENT_W-1:0];
    channel = channel | {{(NBK_CHANNEL_W - GROUP_INDEX_W) {1'b0}}, group_entry[NBK_ENT_W+:GROUP_INDEX_W]};

    first_record = {NBK_REC_W{1'b0}};
    first_more = {NBK_SAMPLE_W{1'b0}};
    first_rest = entry[NBK_ENT_PAYLOAD_LO+NBK_CODE_W+:REST_W];
    if (grant[TMARK_SLOT]) begin
      first_record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_TIME_MARKER;
      first_record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = tmark_epoch;
      first_record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = tmark_stamp;
    end else if (grant[SMARK_SLOT]) begin
      first_record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_SYNC_MARKER;
      first_record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = smark_epoch;
      first_record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = smark_delta;
      first_record[NBK_REC_SEQ_HI:NBK_REC_SEQ_LO]     = smark_seq;
    end else if (entry[NBK_ENT_RUN]) begin
      first_record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
      first_record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
      first_record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
      first_record[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO]   = entry[SPAN_LO+:NBK_RUN_SPAN_W];
      first_record[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = entry[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO];
    end else begin
      first_record[NBK_REC_KIND_HI:NBK_REC_KIND_LO] = NBK_REC_HIT;
      first_record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
      first_record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
      first_record[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] = channel;
      first_record[NBK_REC_CODE_HI:NBK_REC_CODE_LO] = entry[NBK_ENT_PAYLOAD_LO+:NBK_CODE_W];
      first_more = entry[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO];
    end
  end

  // Output and sample expansion. While later samples of a hit are leaving,
  // nothing is taken from the queues.
  reg                     expand_active_reg;
  reg  [NBK_SAMPLE_W-1:0] expand_left_reg;
  reg  [NBK_SAMPLE_W-1:0] expand_index_reg;
  reg  [   NBK_REC_W-1:0] expand_record_reg;
  reg  [      REST_W-1:0] expand_rest_reg;
  reg                     rec_valid_reg;
  reg  [   NBK_REC_W-1:0] rec_data_reg;

  wire                    take = !expand_active_reg && (|grant);

  assign tmark_take  = take && grant[TMARK_SLOT];
  assign smark_take  = take && grant[SMARK_SLOT];
  assign queue_ready = {NUM_GROUPS{take}} & grant[GROUP_SLOT+:NUM_GROUPS];

  reg [NBK_REC_W-1:0] expand_next_record;

  always @* begin
    expand_next_record                                      = expand_record_reg;
    expand_next_record[NBK_REC_CODE_HI:NBK_REC_CODE_LO]     = expand_rest_reg[NBK_CODE_W-1:0];
    expand_next_record[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] = expand_index_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      expand_active_reg <= 1'b0;
      expand_left_reg   <= {NBK_SAMPLE_W{1'b0}};
      expand_index_reg  <= {NBK_SAMPLE_W{1'b0}};
      expand_record_reg <= {NBK_REC_W{1'b0}};
      expand_rest_reg   <= {REST_W{1'b0}};
      rec_valid_reg     <= 1'b0;
      rec_data_reg      <= {NBK_REC_W{1'b0}};
    end else if (expand_active_reg) begin
      rec_valid_reg     <= 1'b1;
      rec_data_reg      <= expand_next_record;
      expand_active_reg <= (expand_left_reg != {{(NBK_SAMPLE_W - 1) {1'b0}}, 1'b1});
      expand_left_reg   <= expand_left_reg - 1'b1;
      expand_index_reg  <= expand_index_reg + 1'b1;
      expand_rest_reg   <= expand_rest_reg >> NBK_CODE_W;
    end else begin
      rec_valid_reg     <= take;
      rec_data_reg      <= first_record;
      expand_active_reg <= take && (first_more != {NBK_SAMPLE_W{1'b0}});
      expand_left_reg   <= first_more;
      expand_index_reg  <= {{(NBK_SAMPLE_W - 1) {1'b0}}, 1'b1};
      expand_record_reg <= first_record;
      expand_rest_reg   <= first_rest;
    end
  end

  assign m_rec_valid = rec_valid_reg;
  assign m_rec_data  = rec_data_reg;

  // Low-water mark, two cycles behind the heads it was taken from. The floor
  // is the threshold of the oldest epoch that can still receive records.
  reg     [NBK_EPOCH_W-1:0] floor_age;
  integer                   floor_index;

  always @* begin
    floor_age = {NBK_EPOCH_W{1'b0}};
    for (floor_index = 1; floor_index < AGES; floor_index = floor_index + 1) begin
      if (!epoch_final[floor_index]) begin
        floor_age = floor_index[NBK_EPOCH_W-1:0];
      end
    end
  end

  wire                                water_valid;
  wire [             NBK_EPOCH_W-1:0] water_epoch;
  wire [              NBK_TIME_W-1:0] water_stamp;
  wire [            WATER_INPUTS-1:0] water_in_valid;
  wire [WATER_INPUTS*NBK_EPOCH_W-1:0] water_in_epoch;
  wire [ WATER_INPUTS*NBK_TIME_W-1:0] water_in_stamp;

  assign water_in_valid = {1'b1, expand_active_reg, group_oldest_valid};
  assign water_in_epoch = {
    epoch - floor_age, expand_record_reg[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO], group_oldest_epoch
  };
  assign water_in_stamp = {
    threshold_of_age[floor_age],
    expand_record_reg[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO],
    group_oldest_stamp
  };

  nbk_merge_min #(
      .COUNT(WATER_INPUTS)
  ) water_min (
      .epoch    (epoch),
      .in_valid (water_in_valid),
      .in_epoch (water_in_epoch),
      .in_stamp (water_in_stamp),
      .out_valid(water_valid),
      .out_epoch(water_epoch),
      .out_stamp(water_stamp)
  );

  reg [ NBK_TIME_W-1:0] low_water_reg;
  reg [NBK_EPOCH_W-1:0] low_water_epoch_reg;

  always @(posedge clk) begin
    if (water_valid) begin
      low_water_reg       <= water_stamp;
      low_water_epoch_reg <= water_epoch;
    end
  end

  assign low_water       = low_water_reg;
  assign low_water_epoch = low_water_epoch_reg;

endmodule
