// Time-order merge of the channel FIFO heads and the time and sync markers,
// one record per clock. A head is released into a tree of registered
// two-input nodes once its stamp is older than the release key, the horizon
// threshold of the oldest epoch still open, and the nodes order by epoch,
// stamp, fine time and channel. A node without a released record passes that
// key up as a bound instead, so every token at the top is older than or
// equal to anything still below it, and the markers and the low-water mark
// are decided against the same token.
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
  localparam integer TOP_LEVELS = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 0;
  localparam integer ENT_W = NBK_ENT_FINE_W;
  localparam integer DATA_W = NBK_CHANNEL_W + ENT_W;
  localparam integer AGES = 1 << NBK_EPOCH_W;
  localparam integer SINCE_W = NBK_H_W + 1;
  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};
  localparam integer TMARK_W = NBK_EPOCH_W + NBK_TIME_W;
  localparam integer TMARK_DEPTH = 2;
  localparam integer SMARK_W = NBK_EPOCH_W + NBK_TRIG_ID_W + NBK_TIME_W;
  localparam integer SMARK_DEPTH = AGES;
  localparam integer SPAN_LO = NBK_ENT_PAYLOAD_LO;
  localparam integer REST_W = (NBK_MAX_SAMPLES - 1) * NBK_CODE_W;

  input wire clk;
  input wire rst;

  input wire [NUM_CHANNELS-1:0] s_head_valid;
  output wire [NUM_CHANNELS-1:0] s_head_ready;
  input wire [NUM_CHANNELS*ENT_W-1:0] s_head_data;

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
  reg [NBK_H_W-1:0] horizon_next;
  reg [NBK_H_W-1:0] horizon_seen_reg;
  reg [NBK_H_W-1:0] shrink_wait_reg;
  reg [NBK_H_W-1:0] shrink_wait_next;

  always @* begin
    horizon_next     = horizon_reg;
    shrink_wait_next = shrink_wait_reg + 1'b1;
    if (rst || horizon >= horizon_reg) begin
      horizon_next     = horizon;
      shrink_wait_next = {NBK_H_W{1'b0}};
    end else if (horizon != horizon_seen_reg) begin
      shrink_wait_next = {NBK_H_W{1'b0}};
    end else if (shrink_wait_reg == horizon_reg) begin
      horizon_next     = horizon;
      shrink_wait_next = {NBK_H_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    horizon_seen_reg <= horizon;
    horizon_reg      <= horizon_next;
    shrink_wait_reg  <= shrink_wait_next;
  end

  // Time bases, one per epoch age. The tile time of an ended epoch keeps
  // counting here as if no sync had happened, so its records keep the release
  // rule they had before the sync. since_reg counts the cycles from the sync
  // that ended the epoch.
  wire [NBK_TIME_W-1:0] horizon_wide = {{(NBK_TIME_W - NBK_H_W) {1'b0}}, horizon_reg};
  wire [NBK_TIME_W-1:0] threshold_nexts                                               [0:AGES-1];
  wire [      AGES-1:0] final_nexts;

  generate
    for (g = 0; g < AGES; g = g + 1) begin : g_base
      reg  [NBK_TIME_W-1:0] base_reg;
      wire [NBK_TIME_W-1:0] base_next;

      if (g == 0) begin : g_current
        assign base_next      = now + 1'b1;
        assign final_nexts[0] = 1'b0;
      end else begin : g_ended
        reg  [SINCE_W-1:0] since_reg;
        wire [SINCE_W-1:0] since_shifted;
        wire [SINCE_W-1:0] since_next;

        assign base_next = (sync_load ? g_base[g-1].base_reg : base_reg) + 1'b1;
        if (g == 1) begin : g_last
          assign since_shifted = sync_load ? {SINCE_W{1'b0}} : since_reg;
        end else begin : g_earlier
          assign since_shifted = sync_load ? g_base[g-1].g_ended.since_reg : since_reg;
        end

        assign since_next = rst ? SINCE_MAX :
            (since_shifted != SINCE_MAX) ? since_shifted + 1'b1 : SINCE_MAX;
        assign final_nexts[g] = (since_next >= {1'b0, horizon_next});

        always @(posedge clk) begin
          since_reg <= since_next;
        end
      end

      // Time values, not control state: they follow the tile time in reset
      // too, so the low-water mark is right from the first cycle after it
      always @(posedge clk) begin
        base_reg <= base_next;
      end

      assign threshold_nexts[g] = base_next - horizon_wide;
    end
  endgenerate

  // Release key, registered from the tables of the next cycle: the threshold
  // of the oldest epoch that is not yet final. A sync in the next cycle moves
  // every age up by one but leaves this key as it is.
  reg     [NBK_EPOCH_W-1:0] floor_next;
  integer                   age;

  always @* begin
    floor_next = {NBK_EPOCH_W{1'b0}};
    for (age = 1; age < AGES; age = age + 1) begin
      if (!final_nexts[age]) begin
        floor_next = age[NBK_EPOCH_W-1:0];
      end
    end
  end

  reg [NBK_EPOCH_W-1:0] release_epoch;
  reg [ NBK_TIME_W-1:0] release_stamp;

  always @(posedge clk) begin
    release_epoch <= epoch - floor_next;
    release_stamp <= threshold_nexts[floor_next];
  end

  // Groups
  wire [      PADDED_CHANNELS-1:0] head_valid;
  wire [PADDED_CHANNELS*ENT_W-1:0] head_data;
  // Ready of the padding channels of a reduced build goes nowhere
  // verilator lint_off UNUSEDSIGNAL
  wire [      PADDED_CHANNELS-1:0] head_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [           NUM_GROUPS-1:0] group_real;
  wire [    NUM_GROUPS*DATA_W-1:0] group_data;
  wire [           NUM_GROUPS-1:0] group_take;

  generate
    if (PADDED_CHANNELS > NUM_CHANNELS) begin : g_pad
      assign head_valid = {{(PADDED_CHANNELS - NUM_CHANNELS) {1'b0}}, s_head_valid};
      assign head_data  = {{((PADDED_CHANNELS - NUM_CHANNELS) * ENT_W) {1'b0}}, s_head_data};
    end else begin : g_full
      assign head_valid = s_head_valid;
      assign head_data  = s_head_data;
    end
  endgenerate

  assign s_head_ready = head_ready[NUM_CHANNELS-1:0];

  generate
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin : g_group
      nbk_merge_group #(
          .INDEX_W(NBK_CHANNEL_W)
      ) group (
          .clk          (clk),
          .rst          (rst),
          .epoch        (epoch),
          .release_epoch(release_epoch),
          .release_stamp(release_stamp),
          .s_head_valid (head_valid[g*GROUP_SIZE+:GROUP_SIZE]),
          .s_head_ready (head_ready[g*GROUP_SIZE+:GROUP_SIZE]),
          .s_head_data  (head_data[g*GROUP_SIZE*ENT_W+:GROUP_SIZE*ENT_W]),
          .m_real       (group_real[g]),
          .m_data       (group_data[g*DATA_W+:DATA_W]),
          .m_take       (group_take[g])
      );
    end
  endgenerate

  // Top of the tree, level by level in one slot array: the groups first,
  // then each level of nodes. The last level is registered and the ones below
  // alternate, so no cycle holds more than two compares. A level with an odd
  // count passes its last token up unregistered.
  function integer level_count;
    input integer level;
    begin
      level_count = (NUM_GROUPS + (1 << level) - 1) / (1 << level);
    end
  endfunction

  function integer level_offset;
    input integer level;
    integer below;
    begin
      level_offset = 0;
      for (below = 0; below < level; below = below + 1) begin
        level_offset = level_offset + level_count(below);
      end
    end
  endfunction

  localparam integer SLOTS = level_offset(TOP_LEVELS + 1);
  localparam integer TOP_SLOT = SLOTS - 1;

  wire [       SLOTS-1:0] token_real;
  wire [SLOTS*DATA_W-1:0] token_data;
  wire [       SLOTS-1:0] token_take;

  assign token_real[NUM_GROUPS-1:0]        = group_real;
  assign token_data[NUM_GROUPS*DATA_W-1:0] = group_data;
  assign group_take                        = token_take[NUM_GROUPS-1:0];

  genvar node;

  generate
    for (g = 1; g <= TOP_LEVELS; g = g + 1) begin : g_level
      localparam integer BELOW = level_offset(g - 1);
      localparam integer HERE = level_offset(g);
      for (node = 0; node < level_count(g); node = node + 1) begin : g_node
        localparam integer LEFT = BELOW + 2 * node;
        localparam integer SLOT = HERE + node;
        if (2 * node + 1 < level_count(g - 1)) begin : g_min
          nbk_merge_min #(
              .INDEX_W   (NBK_CHANNEL_W),
              .CHOICE_BIT(GROUP_INDEX_W + g - 1),
              .REGISTERED(((TOP_LEVELS - g) % 2 == 0) ? 1 : 0)
          ) top_node (
              .clk         (clk),
              .rst         (rst),
              .epoch       (epoch),
              .s_left_real (token_real[LEFT]),
              .s_left_data (token_data[LEFT*DATA_W+:DATA_W]),
              .s_left_take (token_take[LEFT]),
              .s_right_real(token_real[LEFT+1]),
              .s_right_data(token_data[(LEFT+1)*DATA_W+:DATA_W]),
              .s_right_take(token_take[LEFT+1]),
              .m_real      (token_real[SLOT]),
              .m_data      (token_data[SLOT*DATA_W+:DATA_W]),
              .m_take      (token_take[SLOT])
          );
        end else begin : g_pass
          assign token_real[SLOT]                = token_real[LEFT];
          assign token_data[SLOT*DATA_W+:DATA_W] = token_data[LEFT*DATA_W+:DATA_W];
          assign token_take[LEFT]                = token_take[SLOT];
        end
      end
    end
  endgenerate

  wire                   top_real = token_real[TOP_SLOT];
  wire [     DATA_W-1:0] top_data = token_data[TOP_SLOT*DATA_W+:DATA_W];
  wire                   top_take;
  wire [NBK_EPOCH_W-1:0] top_epoch = top_data[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
  wire [ NBK_TIME_W-1:0] top_stamp = top_data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];

  assign token_take[TOP_SLOT] = top_take;

  // Marker queues
  // The ready and count of both marker queues are read only by the checker:
  // a marker never meets a full queue at the sync spacing the timing unit
  // keeps.
  // verilator lint_off UNUSEDSIGNAL
  wire                             tmark_ready;
  wire [$clog2(TMARK_DEPTH+1)-1:0] tmark_count;
  wire                             smark_ready;
  wire [$clog2(SMARK_DEPTH+1)-1:0] smark_count;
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

  // Root. A time marker goes ahead of a top token of its own stamp, whatever
  // its fine time, and a sync marker ahead of every token of its epoch, so
  // each waits until the bound at the top has passed it. Equal keys cannot
  // meet between the markers.
  wire [NBK_EPOCH_W-1:0] top_age = epoch - top_epoch;
  wire [NBK_EPOCH_W-1:0] tmark_age = epoch - tmark_epoch;
  wire [NBK_EPOCH_W-1:0] smark_age = epoch - smark_epoch;
  wire [NBK_TIME_W-1:0] tmark_difference = top_stamp - tmark_stamp;

  wire top_before_tmark =
      (top_age != tmark_age) ? (top_age > tmark_age) : tmark_difference[NBK_TIME_W-1];
  wire top_before_smark = (top_age > smark_age);
  wire smark_before_tmark = (smark_age >= tmark_age);

  wire tmark_grant = tmark_valid && !(smark_valid && smark_before_tmark) && !top_before_tmark;
  wire smark_grant = smark_valid && !(tmark_valid && !smark_before_tmark) && !top_before_smark;
  wire top_grant = top_real && !(tmark_valid && !top_before_tmark) &&
      !(smark_valid && !top_before_smark);

  // First record of the winner, and what is left of a multi-sample hit
  wire [ENT_W-1:0] entry = top_data[ENT_W-1:0];
  wire [NBK_CHANNEL_W-1:0] channel = top_data[ENT_W+:NBK_CHANNEL_W];
  reg [NBK_REC_W-1:0] first_record;
  reg [NBK_SAMPLE_W-1:0] first_more;
  wire [REST_W-1:0] first_rest = entry[NBK_ENT_PAYLOAD_LO+NBK_CODE_W+:REST_W];

  always @* begin
    first_record = {NBK_REC_W{1'b0}};
    first_more   = {NBK_SAMPLE_W{1'b0}};
    if (tmark_grant) begin
      first_record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_TIME_MARKER;
      first_record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = tmark_epoch;
      first_record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = tmark_stamp;
    end else if (smark_grant) begin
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
      first_record[NBK_REC_Q_HI:NBK_REC_Q_LO] = entry[NBK_ENT_Q_HI:NBK_ENT_Q_LO];
      first_record[NBK_REC_FINE] = entry[NBK_ENT_FINE];
      first_more = entry[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO];
    end
  end

  // Nothing leaves until every tree register has been loaded from a settled
  // release key after reset, because until then a bound can hold any value
  // and would let a marker pass records. The low-water mark takes the
  // release key alone for the same cycles.
  // The release key settles in the second cycle after reset begins, and then
  // each registered level takes one more cycle: the pair, the group and every
  // second level of the top.
  localparam integer SETTLE_CYCLES = 1 + 2 + (TOP_LEVELS + 1) / 2;
  localparam integer SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  reg [SETTLE_W-1:0] settle_reg;

  always @(posedge clk) begin
    if (rst) begin
      settle_reg <= SETTLE_CYCLES[SETTLE_W-1:0];
    end else if (settle_reg != {SETTLE_W{1'b0}}) begin
      settle_reg <= settle_reg - 1'b1;
    end
  end

  wire settled = (settle_reg == {SETTLE_W{1'b0}});

  // Output and sample expansion. While later samples of a hit are leaving,
  // nothing is taken from the tree or the marker queues.
  reg expand_active_reg;
  reg [NBK_SAMPLE_W-1:0] expand_left_reg;
  reg [NBK_SAMPLE_W-1:0] expand_index_reg;
  reg [NBK_REC_W-1:0] expand_record_reg;
  reg [REST_W-1:0] expand_rest_reg;
  reg rec_valid_reg;
  reg [NBK_REC_W-1:0] rec_data_reg;

  wire take = settled && !expand_active_reg && (tmark_grant || smark_grant || top_grant);

  assign tmark_take = take && tmark_grant;
  assign smark_take = take && smark_grant;
  assign top_take   = take && top_grant;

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

  // Low-water mark: the hit being expanded, or else the older of the top
  // token and the release key
  wire [NBK_EPOCH_W-1:0] expand_epoch = expand_record_reg[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
  wire [NBK_TIME_W-1:0] expand_stamp = expand_record_reg[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
  wire [NBK_EPOCH_W-1:0] release_age = epoch - release_epoch;
  wire [NBK_TIME_W-1:0] water_difference = release_stamp - top_stamp;
  wire release_before_top =
      (release_age != top_age) ? (release_age > top_age) : water_difference[NBK_TIME_W-1];

  reg [NBK_TIME_W-1:0] low_water_reg;
  reg [NBK_EPOCH_W-1:0] low_water_epoch_reg;

  always @(posedge clk) begin
    if (expand_active_reg) begin
      low_water_reg       <= expand_stamp;
      low_water_epoch_reg <= expand_epoch;
    end else if (release_before_top || !settled) begin
      low_water_reg       <= release_stamp;
      low_water_epoch_reg <= release_epoch;
    end else begin
      low_water_reg       <= top_stamp;
      low_water_epoch_reg <= top_epoch;
    end
  end

  assign low_water       = low_water_reg;
  assign low_water_epoch = low_water_epoch_reg;

endmodule
