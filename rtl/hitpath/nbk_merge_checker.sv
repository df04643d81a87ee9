// Assertions for nbk_merge, bound into every instance
module nbk_merge_checker #(
    parameter int NUM_CHANNELS = 64,
    parameter int ENTRY_W = 1
) (
    input logic                            clk,
    input logic                            rst,
    input logic [        NUM_CHANNELS-1:0] s_head_valid,
    input logic [        NUM_CHANNELS-1:0] s_head_ready,
    input logic [NUM_CHANNELS*ENTRY_W-1:0] s_head_data,
    input logic [                    31:0] now,
    input logic [                     1:0] epoch,
    input logic [                    15:0] horizon,
    input logic                            sync_load,
    input logic                            s_tmark_valid,
    input logic                            s_smark_valid,
    input logic [                     1:0] s_smark_epoch,
    input logic                            tmark_ready,
    input logic                            smark_ready,
    input logic                            m_rec_valid,
    input logic [                    63:0] m_rec_data,
    input logic [                    31:0] low_water,
    input logic [                     1:0] low_water_epoch
);

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  `include "nbk_defs.vh"

  localparam int AGES = 1 << NBK_EPOCH_W;

  // a strictly older than b, both read against the current epoch
  function automatic bit older(logic [1:0] epoch_a, logic [31:0] stamp_a, logic [1:0] epoch_b,
                               logic [31:0] stamp_b);
    logic        [ 1:0] age_a = epoch - epoch_a;
    logic        [ 1:0] age_b = epoch - epoch_b;
    logic signed [31:0] difference = stamp_a - stamp_b;
    if (age_a != age_b) return age_a > age_b;
    return difference < 0;
  endfunction

  // Interface assumptions of the timing unit
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_smark_valid == sync_load)
  else $error("nbk_merge: sync marker and sync_load not in the same cycle");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) sync_load |-> epoch == $past(
      epoch
  ) + 2'd1 && s_smark_epoch == epoch)
  else $error("nbk_merge: epoch %0d at a sync after %0d", epoch, $past(epoch));

  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_tmark_valid |-> tmark_ready)
  else $error("nbk_merge: time marker lost at a full queue");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_smark_valid |-> smark_ready)
  else $error("nbk_merge: sync marker lost at a full queue");

  // Heads are taken only when offered
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (s_head_ready & ~s_head_valid) == '0)
  else $error("nbk_merge: ready %h on a head that is not valid", s_head_ready & ~s_head_valid);

  // Own release rule: the tile time of each ended epoch carried on, and the
  // cycles since the sync that ended it
  logic        [31:0] carried_now  [AGES];
  int unsigned        since_end    [AGES];
  logic        [31:0] previous_now;

  always_ff @(posedge clk) begin
    previous_now <= now;
    if (rst) begin
      for (int a = 0; a < AGES; a++) begin
        carried_now[a] <= '0;
        since_end[a]   <= 32'hFFFF_FFFF;
      end
    end else begin
      carried_now[0] <= now + 32'd1;
      for (int a = 1; a < AGES; a++) begin
        if (sync_load) begin
          carried_now[a] <= (a == 1) ? previous_now + 32'd2 : carried_now[a-1] + 32'd1;
          since_end[a]   <= (a == 1) ? 32'd1 : since_end[a-1] + (since_end[a-1] != 32'hFFFF_FFFF);
        end else begin
          carried_now[a] <= carried_now[a] + 32'd1;
          if (since_end[a] != 32'hFFFF_FFFF) since_end[a] <= since_end[a] + 32'd1;
        end
      end
    end
  end

  // The merge may hold a smaller HORIZON back, and takes a larger one a cycle
  // late, so a head is releasable at least under the smaller of the last two
  logic [15:0] previous_horizon;
  logic [15:0] least_horizon;
  always_ff @(posedge clk) previous_horizon <= horizon;
  assign least_horizon = (previous_horizon < horizon) ? previous_horizon : horizon;

  function automatic bit releasable(logic [ENTRY_W-1:0] entry);
    logic        [ 1:0] age = epoch - entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
    logic        [31:0] stamp = entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
    logic        [31:0] base;
    int unsigned        since;
    logic signed [31:0] margin;
    if (age == 0) begin
      if (sync_load) return 0;
      margin = now - 32'(least_horizon) - stamp;
      return margin > 0;
    end
    base = sync_load ? ((age == 1) ? previous_now + 32'd1 : carried_now[age-1]) : carried_now[age];
    since = sync_load ? ((age == 1) ? 0 : since_end[age-1]) : since_end[age];
    margin = base - 32'(least_horizon) - stamp;
    return margin > 0 || since >= least_horizon;
  endfunction

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_release
    assert property (@(posedge clk) disable iff (rst || !reset_seen) s_head_ready[c] |-> releasable(
        s_head_data[c*NBK_ENT_W+:NBK_ENT_W]
    ))
    else $error("nbk_merge: channel %0d head taken before it was releasable", c);
  end

  // Output order
  logic [ 1:0] kind;
  logic [ 1:0] record_epoch;
  logic [31:0] record_stamp;
  assign kind         = m_rec_data[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  assign record_epoch = m_rec_data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
  assign record_stamp = m_rec_data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];

  logic        stream_valid;
  logic [ 1:0] stream_epoch;
  logic        last_valid;
  logic [31:0] last_stamp;
  logic        last_is_marker;

  always_ff @(posedge clk) begin
    if (rst) begin
      stream_valid   <= 1'b0;
      stream_epoch   <= '0;
      last_valid     <= 1'b0;
      last_stamp     <= '0;
      last_is_marker <= 1'b0;
    end else if (reset_seen && m_rec_valid) begin
      if (kind == NBK_REC_SYNC_MARKER) begin
        assert (!stream_valid || record_epoch == stream_epoch + 2'd1)
        else
          $error(
              "nbk_merge: sync marker of epoch %0d after records of %0d", record_epoch, stream_epoch
          );
        stream_valid <= 1'b1;
        stream_epoch <= record_epoch;
        last_valid   <= 1'b0;
      end else begin
        assert (!stream_valid || record_epoch == stream_epoch)
        else
          $error(
              "nbk_merge: record of epoch %0d in the stream of epoch %0d",
              record_epoch,
              stream_epoch
          );
        if (last_valid && record_epoch == stream_epoch) begin
          assert (!older(record_epoch, record_stamp, record_epoch, last_stamp))
          else $error("nbk_merge: stamp %h after %h", record_stamp, last_stamp);
          assert (kind != NBK_REC_TIME_MARKER || last_is_marker || older(
              record_epoch, last_stamp, record_epoch, record_stamp
          ))
          else $error("nbk_merge: time marker %h after a record of the same stamp", record_stamp);
        end
        stream_valid   <= 1'b1;
        stream_epoch   <= record_epoch;
        last_valid     <= 1'b1;
        last_stamp     <= record_stamp;
        last_is_marker <= (kind == NBK_REC_TIME_MARKER);
      end
    end
  end

  // Samples of a hit on consecutive clocks
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_rec_valid && kind == NBK_REC_HIT && m_rec_data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] != 0
      |-> $past(
      m_rec_valid
  ) && $past(
      m_rec_data[NBK_REC_KIND_HI:NBK_REC_KIND_LO]
  ) == NBK_REC_HIT && $past(
      m_rec_data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO]
  ) == record_stamp && $past(
      m_rec_data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO]
  ) == m_rec_data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO] && $past(
      m_rec_data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO]
  ) + 2'd1 == m_rec_data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO])
  else
    $error(
        "nbk_merge: sample %0d of a hit not right after its predecessor",
        m_rec_data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO]
    );

  // Low-water mark: no record leaves older than any mark shown before
  logic        water_seen;
  logic [ 1:0] water_epoch;
  logic [31:0] water_stamp;
  logic        water_newer;

  assign water_newer = !water_seen || older(water_epoch, water_stamp, low_water_epoch, low_water);

  always_ff @(posedge clk) begin
    if (rst) begin
      water_seen <= 1'b0;
    end else if (water_newer) begin
      water_seen  <= 1'b1;
      water_epoch <= low_water_epoch;
      water_stamp <= low_water;
    end
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_rec_valid && (kind == NBK_REC_HIT || kind == NBK_REC_RUN)
      |-> !older(
      record_epoch, record_stamp, low_water_epoch, low_water
  ) && (!water_seen || !older(
      record_epoch, record_stamp, water_epoch, water_stamp
  )))
  else $error("nbk_merge: record %h older than a low-water mark shown before", m_rec_data);

endmodule

bind nbk_merge nbk_merge_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ENTRY_W     (NBK_ENT_W)
) u_merge_checker (
    .clk            (clk),
    .rst            (rst),
    .s_head_valid   (s_head_valid),
    .s_head_ready   (s_head_ready),
    .s_head_data    (s_head_data),
    .now            (now),
    .epoch          (epoch),
    .horizon        (horizon),
    .sync_load      (sync_load),
    .s_tmark_valid  (s_tmark_valid),
    .s_smark_valid  (s_smark_valid),
    .s_smark_epoch  (s_smark_epoch),
    .tmark_ready    (tmark_ready),
    .smark_ready    (smark_ready),
    .m_rec_valid    (m_rec_valid),
    .m_rec_data     (m_rec_data),
    .low_water      (low_water),
    .low_water_epoch(low_water_epoch)
);
