// Output order and release rule of the time-order merge, as concurrent
// assertions
module nbk_merge_props #(
    parameter int NUM_CHANNELS = 64
) (
    input logic                       clk,
    input logic                       rst,
    input logic [                1:0] epoch,
    input logic [               31:0] now,
    input logic [               15:0] horizon_reg,
    input logic [   NUM_CHANNELS-1:0] s_head_valid,
    input logic [   NUM_CHANNELS-1:0] s_head_ready,
    input logic [NUM_CHANNELS*82-1:0] s_head_data,
    input logic                       m_rec_valid,
    input logic [               63:0] m_rec_data
);

  `include "nbk_defs.vh"

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam int ENT_W = NBK_ENT_FINE_W;

  // Key order: a larger epoch age first, then a sync marker, then the stamp
  function automatic logic key_older(logic [1:0] age_a, logic first_a, logic [31:0] stamp_a,
                                     logic [1:0] age_b, logic first_b, logic [31:0] stamp_b);
    logic [31:0] difference;
    difference = stamp_a - stamp_b;
    if (age_a != age_b) return age_a > age_b;
    if (first_a != first_b) return first_a;
    if (first_a) return 1'b0;
    return difference[31];
  endfunction

  wire [1:0] kind = m_rec_data[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  wire [1:0] record_epoch = m_rec_data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
  wire [31:0] stamp = m_rec_data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
  wire [5:0] channel = m_rec_data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO];
  wire [1:0] q = (kind == NBK_REC_HIT) ? m_rec_data[NBK_REC_Q_HI:NBK_REC_Q_LO] : 2'd0;
  wire first = kind == NBK_REC_SYNC_MARKER;

  // Record that left last, and the fine time and channel that the next
  // record of the same stamp must not go below
  logic last_valid;
  logic [1:0] last_kind;
  logic [1:0] last_epoch;
  logic [31:0] last_stamp;
  logic [5:0] last_channel;
  logic [1:0] last_q;
  logic [1:0] bound_q;
  logic [5:0] bound_channel;

  wire last_first = last_kind == NBK_REC_SYNC_MARKER;
  wire same_key = (record_epoch == last_epoch) && !first && !last_first && (stamp == last_stamp);
  wire last_counted = (last_kind == NBK_REC_HIT) || (last_kind == NBK_REC_RUN);
  wire ordered = !key_older(
      epoch - record_epoch, first, stamp, epoch - last_epoch, last_first, last_stamp
  );

  // Drop runs that a channel gave after an entry of the same stamp and a
  // larger fine time, one per channel, until they leave
  logic behind_valid[NUM_CHANNELS];
  logic [1:0] behind_epoch[NUM_CHANNELS];
  logic [31:0] behind_stamp[NUM_CHANNELS];
  logic [26:0] behind_fields[NUM_CHANNELS];

  wire behind = m_rec_valid && last_valid && same_key && kind == NBK_REC_RUN &&
      last_kind == NBK_REC_HIT && last_q != 2'd0 && behind_valid[last_channel] &&
      behind_epoch[last_channel] == record_epoch && behind_stamp[last_channel] == stamp &&
      behind_fields[last_channel] == m_rec_data[NBK_REC_SPAN_HI:NBK_REC_COUNT_LO];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_behind
    wire  [ENT_W-1:0] entry = s_head_data[c*ENT_W+:ENT_W];
    logic             taken_valid;
    logic [      1:0] taken_epoch;
    logic [     31:0] taken_stamp;
    logic [      1:0] taken_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        taken_valid     <= 1'b0;
        behind_valid[c] <= 1'b0;
      end else begin
        if (behind && last_channel == 6'(c)) behind_valid[c] <= 1'b0;
        if (s_head_valid[c] && s_head_ready[c]) begin
          if (entry[NBK_ENT_RUN] && taken_valid && taken_q != 2'd0 &&
              taken_epoch == entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO] &&
              taken_stamp == entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO]) begin
            behind_valid[c] <= 1'b1;
            behind_epoch[c] <= entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
            behind_stamp[c] <= entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
            behind_fields[c] <= {
              entry[NBK_ENT_PAYLOAD_LO+:NBK_RUN_SPAN_W], entry[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO]
            };
          end else begin
            taken_valid <= 1'b1;
            taken_epoch <= entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
            taken_stamp <= entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
            taken_q     <= entry[NBK_ENT_Q_HI:NBK_ENT_Q_LO];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      last_valid <= 1'b0;
    end else if (m_rec_valid) begin
      last_valid   <= 1'b1;
      last_kind    <= kind;
      last_epoch   <= record_epoch;
      last_stamp   <= stamp;
      last_channel <= channel;
      last_q       <= q;
      if (!behind) begin
        bound_q <= q;
        bound_channel <= (kind == NBK_REC_HIT) ? channel :
            (kind == NBK_REC_RUN && last_valid && same_key && q == bound_q) ? bound_channel : 6'd0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_rec_valid && last_valid |-> ordered)
  else $error("nbk_merge_props: record 'h%016h older than the one before it", m_rec_data);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_rec_valid && last_valid && same_key && kind == NBK_REC_TIME_MARKER |-> !last_counted)
  else $error("nbk_merge_props: time marker 'h%08h after a record of the same stamp", stamp);

  // At one stamp, fine time then channel, except a drop run right behind an
  // entry of its own channel
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_rec_valid && last_valid && same_key && last_counted && kind != NBK_REC_TIME_MARKER
      |-> q > bound_q || (q == bound_q && (kind != NBK_REC_HIT || channel >= bound_channel)) ||
      behind)
  else
    $error(
        "nbk_merge_props: fine time %0d channel %0d after fine time %0d channel %0d at stamp 'h%08h",
        q,
        channel,
        bound_q,
        bound_channel,
        stamp
    );

  // Release rule: a head of the current epoch is taken from tile time
  // stamp + HORIZON + 1 on. The release key is made a cycle ahead, so in the
  // cycle the HORIZON in use grows the smaller value still counts.
  logic [15:0] horizon_last;
  always_ff @(posedge clk) horizon_last <= horizon_reg;
  wire [15:0] horizon_floor = (horizon_last < horizon_reg) ? horizon_last : horizon_reg;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_release
    wire [ 1:0] head_epoch = s_head_data[c*ENT_W+NBK_ENT_EPOCH_LO+:2];
    wire [31:0] head_age = now - s_head_data[c*ENT_W+NBK_ENT_STAMP_LO+:32];

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        s_head_valid[c] && s_head_ready[c] && head_epoch == epoch
        |-> head_age > 32'(horizon_floor) && !head_age[31])
    else $error("nbk_merge_props: channel %0d head taken at age %0d", c, head_age);
  end

endmodule
