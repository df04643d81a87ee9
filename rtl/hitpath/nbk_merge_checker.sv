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
        s_head_data[c*ENTRY_W+:ENTRY_W]
    ))
    else $error("nbk_merge: channel %0d head taken before it was releasable", c);
  end

  // Channel FIFO order: each channel's heads in order of epoch, stamp and
  // fine time, except a drop run with the stamp of the entry before it. Such
  // a run is kept until it leaves, with its span and count. Epochs are
  // counted from the syncs seen here, so that a channel idle for several
  // syncs cannot alias. The count starts at 4 so that the three epochs
  // before the first sync seen stay positive, and it includes a sync in its
  // load cycle, when the epoch input has already moved on.
  int          sync_count;
  int          epoch_count;
  logic        behind_valid [NUM_CHANNELS];
  logic [ 1:0] behind_epoch [NUM_CHANNELS];
  logic [31:0] behind_stamp [NUM_CHANNELS];
  logic [26:0] behind_fields[NUM_CHANNELS];
  logic        behind_match;
  logic [ 5:0] last_channel;

  assign epoch_count = sync_count + int'(sync_load);

  always_ff @(posedge clk) begin
    if (rst) sync_count <= 4;
    else sync_count <= epoch_count;
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_order
    wire         [ENTRY_W-1:0] entry = s_head_data[c*ENTRY_W+:ENTRY_W];
    wire                       pop = reset_seen && s_head_valid[c] && s_head_ready[c];
    wire                       run = entry[NBK_ENT_RUN];
    wire         [        1:0] q = entry[NBK_ENT_Q_HI:NBK_ENT_Q_LO];
    wire         [       31:0] stamp = entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO];
    wire         [        1:0] age = epoch - entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];

    logic                      popped_valid;
    int                        popped_count;
    logic        [       31:0] popped_stamp;
    logic        [        1:0] popped_q;
    int                        count;
    logic signed [       31:0] ahead;
    logic                      same;
    logic                      newer;

    assign count = epoch_count - int'(age);
    assign ahead = stamp - popped_stamp;
    assign same = popped_valid && count == popped_count && ahead == 0;
    assign newer = !popped_valid || count > popped_count ||
        (count == popped_count && (ahead > 0 || (ahead == 0 && q >= popped_q)));

    always_ff @(posedge clk) begin
      if (rst) begin
        popped_valid    <= 1'b0;
        behind_valid[c] <= 1'b0;
      end else begin
        if (m_rec_valid && behind_match && last_channel == 6'(c)) behind_valid[c] <= 1'b0;
        if (pop && newer) begin
          popped_valid <= 1'b1;
          popped_count <= count;
          popped_stamp <= stamp;
          popped_q     <= q;
        end else if (pop && run) begin
          behind_valid[c] <= 1'b1;
          behind_epoch[c] <= entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
          behind_stamp[c] <= stamp;
          behind_fields[c] <= {
            entry[NBK_ENT_PAYLOAD_LO+:NBK_RUN_SPAN_W], entry[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO]
          };
        end
      end
    end

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        pop && run |-> q == 2'd0 && !entry[NBK_ENT_FINE])
    else $error("nbk_merge: channel %0d drop run with fine time", c);

    assert property (@(posedge clk) disable iff (rst || !reset_seen) pop |-> newer || (run && same))
    else
      $error(
          "nbk_merge: channel %0d head %h:%0d after %h:%0d", c, stamp, q, popped_stamp, popped_q
      );
  end

  // Output order: within an epoch by stamp, then fine time, then channel. A
  // time marker goes ahead of every record of its stamp. The order bound is
  // the key of the last record, except after a drop run that came back in
  // fine time behind an entry of its own channel, which leaves the bound as
  // it was. A drop run carries no channel, so after one the bound keeps the
  // channel before it when the stamp and fine time are the same.
  logic [ 1:0] kind;
  logic [ 1:0] record_epoch;
  logic [31:0] record_stamp;
  logic [ 1:0] record_q;
  logic [ 5:0] record_channel;
  assign kind           = m_rec_data[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  assign record_epoch   = m_rec_data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
  assign record_stamp   = m_rec_data[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
  assign record_q       = (kind == NBK_REC_HIT) ? m_rec_data[NBK_REC_Q_HI:NBK_REC_Q_LO] : 2'd0;
  assign record_channel = m_rec_data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO];

  logic        stream_valid;
  logic [ 1:0] stream_epoch;
  logic        last_valid;
  logic [31:0] last_stamp;
  logic        last_is_marker;
  logic        last_is_hit;
  logic [ 1:0] last_q;
  logic [ 1:0] bound_q;
  logic [ 5:0] bound_channel;
  logic        same_stamp;
  logic        comes_back;

  assign same_stamp = last_valid && record_epoch == stream_epoch && record_stamp == last_stamp;
  assign behind_match = kind == NBK_REC_RUN && same_stamp && last_is_hit && last_q != 2'd0 &&
      behind_valid[last_channel] && behind_epoch[last_channel] == record_epoch &&
      behind_stamp[last_channel] == record_stamp &&
      behind_fields[last_channel] == m_rec_data[NBK_REC_SPAN_HI:NBK_REC_COUNT_LO];
  assign comes_back = same_stamp && !last_is_marker && kind != NBK_REC_TIME_MARKER &&
      (record_q < bound_q || (record_q == bound_q && kind == NBK_REC_HIT &&
                              record_channel < bound_channel));

  always_ff @(posedge clk) begin
    if (rst) begin
      stream_valid   <= 1'b0;
      stream_epoch   <= '0;
      last_valid     <= 1'b0;
      last_stamp     <= '0;
      last_is_marker <= 1'b0;
      last_is_hit    <= 1'b0;
      last_q         <= '0;
      last_channel   <= '0;
      bound_q        <= '0;
      bound_channel  <= '0;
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
          assert (!comes_back || behind_match)
          else
            $error(
                "nbk_merge: record %h after fine time %0d channel %0d of the same stamp",
                m_rec_data,
                bound_q,
                bound_channel
            );
        end
        stream_valid   <= 1'b1;
        stream_epoch   <= record_epoch;
        last_valid     <= 1'b1;
        last_stamp     <= record_stamp;
        last_is_marker <= (kind == NBK_REC_TIME_MARKER);
        last_is_hit    <= (kind == NBK_REC_HIT);
        last_q         <= record_q;
        last_channel   <= record_channel;
        if (!behind_match) begin
          bound_q <= record_q;
          bound_channel <= (kind == NBK_REC_HIT) ? record_channel :
              (kind == NBK_REC_RUN && same_stamp && record_q == bound_q) ? bound_channel : 6'd0;
        end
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
  ) + 2'd1 == m_rec_data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO] && $past(
      m_rec_data[NBK_REC_Q_HI:NBK_REC_FINE]
  ) == m_rec_data[NBK_REC_Q_HI:NBK_REC_FINE])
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
    .ENTRY_W     (NBK_ENT_FINE_W)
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
