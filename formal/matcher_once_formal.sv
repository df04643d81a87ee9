// Formal harness of the trigger matcher: every hit record read from the
// buffer leaves at most once and in order, and exactly once where the mode
// sends every hit
module matcher_once_formal (
    input logic        clk,
    input logic        rst,
    input logic        trig_valid,
    input logic [ 6:0] trig_id,
    input logic [31:0] trig_time,
    input logic [15:0] trig_age,
    input logic        rec_valid,
    input logic [63:0] rec_fields,
    input logic        oldest_valid,
    input logic [31:0] oldest_stamp,
    input logic [31:0] low_water,
    input logic        evt_ready
);

  `include "nbk_defs.vh"

  localparam int TW = NBK_TIME_W;
  localparam int SEQ_W = 6;

  // Configuration held at its first value
  logic [            1:0] readout;
  logic [    NBK_L_W-1:0] latency;
  logic [  NBK_PRE_W-1:0] pre;
  logic [ NBK_POST_W-1:0] post;
  logic [NBK_EPOCH_W-1:0] epoch;

  always_ff @(posedge clk) begin
    readout <= readout;
    latency <= latency;
    pre     <= pre;
    post    <= post;
    epoch   <= epoch;
  end

  always_comb assume (readout != 2'd3);

  // Reset for the first two cycles
  logic [1:0] reset_count = 2'd0;
  always_ff @(posedge clk) reset_count <= reset_count + {1'b0, reset_count != 2'd2};
  always_comb assume (rst == (reset_count != 2'd2));

  // Tile time counts from any first value, with no sync
  logic [TW-1:0] now;
  always_ff @(posedge clk) now <= now + 1'b1;

  // Records in the current epoch: hits, drop runs and time markers. A hit
  // carries its sequence number among the hits in its code field.
  logic [SEQ_W-1:0] sent_reg;
  logic [SEQ_W-1:0] landed_reg;
  logic             rec_ready;
  logic [     63:0] rec_data;
  wire  [      1:0] rec_kind = rec_fields[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  wire              rec_hit = rec_kind == NBK_REC_HIT;

  always_comb begin
    rec_data = rec_fields;
    rec_data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = epoch;
    if (rec_hit) rec_data[NBK_REC_CODE_LO+:SEQ_W] = sent_reg;
  end

  always_comb begin
    assume (rec_kind != NBK_REC_SYNC_MARKER);
    if (rst) assume (!rec_valid && !trig_valid);
  end

  // Matcher
  logic                  evt_valid;
  logic [NBK_KIND_W-1:0] evt_kind;
  logic [NBK_BODY_W-1:0] evt_body;
  logic                  accepted_event;
  logic                  late_event;
  logic                  busy_event;
  logic                  missed_event;
  logic                  stale_event;

  nbk_matcher dut (
      .clk                (clk),
      .rst                (rst),
      .readout            (readout),
      .latency            (latency),
      .pre                (pre),
      .post               (post),
      .now                (now),
      .epoch              (epoch),
      .s_trig_valid       (trig_valid),
      .s_trig_id          (trig_id),
      .s_trig_time        (trig_time[TW-1:0]),
      .s_trig_age         (trig_age),
      .sync_load          (1'b0),
      .sync_delta         ({TW{1'b0}}),
      .s_rec_valid        (rec_valid),
      .s_rec_ready        (rec_ready),
      .s_rec_data         (rec_data),
      .oldest_valid       (oldest_valid),
      .oldest_stamp       (oldest_stamp[TW-1:0]),
      .oldest_epoch       (epoch),
      .low_water          (low_water[TW-1:0]),
      .low_water_epoch    (epoch),
      .m_evt_valid        (evt_valid),
      .m_evt_ready        (evt_ready),
      .m_evt_kind         (evt_kind),
      .m_evt_body         (evt_body),
      .trig_accepted_event(accepted_event),
      .trig_late_event    (late_event),
      .trig_busy_event    (busy_event),
      .trig_missed_event  (missed_event),
      .stale_event        (stale_event)
  );

  // Hit events leaving, by the sequence number in their code field
  wire             evt_hit = evt_valid && evt_ready &&
      ((evt_kind == NBK_KIND_HIT) || (evt_kind == NBK_KIND_TAG));
  wire [SEQ_W-1:0] number = evt_body[NBK_HIT_CODE_LO-8+:SEQ_W];
  wire [SEQ_W-1:0] ahead = number - landed_reg;
  wire [SEQ_W-1:0] waiting = sent_reg - landed_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      sent_reg   <= '0;
      landed_reg <= '0;
    end else begin
      if (rec_valid && rec_ready && rec_hit) sent_reg <= sent_reg + 1'b1;
      if (evt_hit) landed_reg <= number + 1'b1;
    end
  end

  // Properties: a hit leaves only after every earlier hit has been passed,
  // and in streaming and combined modes it is the very next one
  always_comb begin
    if (!rst && evt_hit) begin
      assert (ahead < waiting);
      if (readout != NBK_READOUT_TRIGGERED) assert (ahead == '0);
    end
  end

endmodule
