// Formal harness of the time-order merge: channel heads that keep the horizon
// contract, time and sync markers from the timing unit, and the output order
module merge_order_formal #(
    parameter int NUM_CHANNELS = 16,
    parameter logic [NUM_CHANNELS-1:0] LIVE = '1
) (
    input logic                            clk,
    input logic                            rst,
    input logic [        NUM_CHANNELS-1:0] head_offer,
    input logic [NUM_CHANNELS*82-1:0]      head_fields,
    input logic                            sync_request,
    input logic [                    31:0] sync_jump,
    input logic [                     6:0] sync_seq,
    input logic                            tmark_request
);

  `include "nbk_defs.vh"

  localparam int ENT_W = NBK_ENT_FINE_W;
  localparam int SYNC_GAP_W = 8;

  localparam int TW = NBK_TIME_W;

  // HORIZON, held at its first value
  logic [NBK_H_W-1:0] horizon;
  always_ff @(posedge clk) horizon <= horizon;

  // Reset for the first two cycles. The thresholds are computed from the
  // horizon register a cycle before it is reset, so after a one-cycle reset
  // the first cycle would release early. The channel FIFOs are empty in that
  // cycle, so no head can see it.
  logic [1:0] reset_count = 2'd0;
  logic       initialized;
  always_ff @(posedge clk) reset_count <= reset_count + {1'b0, reset_count != 2'd2};
  assign initialized = reset_count != 2'd0;
  always_comb assume (rst == (reset_count != 2'd2));

  // Tile time and epoch, from any first value. The tile time counts through
  // reset. With the timing unit's sync convention the jump, the new epoch and
  // the sync marker all appear in the load cycle. The time base of the epoch
  // before is carried on as if no sync had happened.
  logic [          TW-1:0] now;
  logic [          TW-1:0] old_now;
  logic [           1:0] epoch;
  logic [SYNC_GAP_W-1:0] since_sync;
  logic                  sync_load;
  logic [          TW-1:0] sync_delta;
  logic [           6:0] sync_number;
  logic                  synced;
  logic [          TW-1:0] old_end;

  always_ff @(posedge clk) begin
    now         <= now + 1'b1 + (sync_request ? sync_jump[TW-1:0] : {TW{1'b0}});
    old_now     <= (sync_request ? now : old_now) + 1'b1;
    if (sync_request) old_end <= now + 1'b1;
    epoch       <= epoch + {1'b0, sync_request};
    if (!initialized) begin
      since_sync <= '0;
      sync_load  <= 1'b0;
      synced     <= 1'b0;
    end else begin
      synced      <= synced || sync_request;
      since_sync  <= sync_request ? '0 : since_sync + {{(SYNC_GAP_W - 1) {1'b0}}, since_sync != '1};
      sync_load   <= sync_request;
      sync_delta  <= sync_jump[TW-1:0];
      sync_number <= sync_seq;
    end
  end

  // Syncs at least HORIZON + 1 cycles apart. Within the proof depth this
  // allows no more than three, so the epoch field cannot wrap.
  always_comb begin
    assume (horizon != '0);
    if (sync_request) begin
      assume (!rst && 32'(since_sync) > 32'(horizon));
    end
  end

  // Merge. Channels outside LIVE stay empty, which keeps the compare network
  // small enough for the solver while both groups still meet at the top.
  wire  [NUM_CHANNELS-1:0] head_valid = head_offer & LIVE;

  // Only the run flag, epoch, stamp, fine time and sample count of an entry
  // matter to the order. The codes are zero and the stamp is kept to the
  // time width. A drop run has fine time 0 and carries its channel number in
  // its count, so that the output shows which channel it came from.
  logic [NUM_CHANNELS*ENT_W-1:0] head_data;
  always_comb begin
    head_data = '0;
    for (int k = 0; k < NUM_CHANNELS; k++) begin
      if (LIVE[k]) begin
        head_data[k*ENT_W+NBK_ENT_RUN] = head_fields[k*ENT_W+NBK_ENT_RUN];
        head_data[k*ENT_W+NBK_ENT_EPOCH_LO+:2] = head_fields[k*ENT_W+NBK_ENT_EPOCH_LO+:2];
        head_data[k*ENT_W+NBK_ENT_STAMP_LO+:TW] = head_fields[k*ENT_W+NBK_ENT_STAMP_LO+:TW];
        head_data[k*ENT_W+NBK_ENT_NSAMP_LO+:2] = head_fields[k*ENT_W+NBK_ENT_NSAMP_LO+:2];
        if (head_fields[k*ENT_W+NBK_ENT_RUN]) begin
          head_data[k*ENT_W+NBK_ENT_COUNT_LO+:6] = 6'(k);
        end else begin
          head_data[k*ENT_W+NBK_ENT_Q_LO+:2] = head_fields[k*ENT_W+NBK_ENT_Q_LO+:2];
          head_data[k*ENT_W+NBK_ENT_FINE]    = head_fields[k*ENT_W+NBK_ENT_FINE];
        end
      end
    end
  end
  logic [NUM_CHANNELS-1:0] head_ready;
  logic                    rec_valid;
  logic [   NBK_REC_W-1:0] rec_data;
  logic [          TW-1:0] low_water;
  logic [             1:0] low_water_epoch;

  // The timing unit sends a time marker at the edge it stamps
  wire                     tmark_valid = tmark_request && !rst;

  nbk_merge #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .s_head_valid   (head_valid),
      .s_head_ready   (head_ready),
      .s_head_data    (head_data),
      .now            (now),
      .epoch          (epoch),
      .horizon        (horizon),
      .sync_load      (sync_load),
      .s_tmark_valid  (tmark_valid),
      .s_tmark_stamp  (now),
      .s_tmark_epoch  (epoch),
      .s_smark_valid  (sync_load),
      .s_smark_delta  (sync_delta),
      .s_smark_seq    (sync_number),
      .s_smark_epoch  (epoch),
      .m_rec_valid    (rec_valid),
      .m_rec_data     (rec_data),
      .low_water      (low_water),
      .low_water_epoch(low_water_epoch)
  );

  // Key order: a larger epoch age first, then a sync marker, then the stamp
  function automatic logic key_older(logic [1:0] age_a, logic first_a, logic [TW-1:0] stamp_a,
                                     logic [1:0] age_b, logic first_b, logic [TW-1:0] stamp_b);
    logic [TW-1:0] difference;
    difference = stamp_a - stamp_b;
    if (age_a != age_b) return age_a > age_b;
    if (first_a != first_b) return first_a;
    if (first_a) return 1'b0;
    return difference[TW-1];
  endfunction

  // Channel heads. A new head belongs to the current epoch or the one before
  // and is not newer than the time base of its epoch. A head that follows a
  // taken one is not older than it in stamp and fine time, except a drop run
  // right after an entry of the same stamp and a larger fine time, which
  // leaves that entry as the one to compare with. A head that appears on an
  // empty channel is at most HORIZON - 1 ticks old, because the channel
  // writes every hit by then. A head that is not taken stays. Every new head
  // is less than a quarter of the reduced time range old, because at this
  // width a stamp half the range away compares older both ways, which the
  // 32-bit time of the chip never comes near.
  genvar c;
  generate
    for (c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      wire [ENT_W-1:0] entry = head_data[c*ENT_W+:ENT_W];
      wire [1:0] entry_epoch = entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
      wire [TW-1:0] entry_stamp = entry[NBK_ENT_STAMP_LO+:TW];
      wire [1:0] entry_q = entry[NBK_ENT_Q_HI:NBK_ENT_Q_LO];
      wire entry_run = entry[NBK_ENT_RUN];
      wire [TW-1:0] entry_age_ticks = now - entry_stamp;
      wire [TW-1:0] entry_old_ticks = old_now - entry_stamp;
      wire [TW-1:0] entry_old_margin = old_end - entry_stamp - 1'b1;

      logic             shown_reg;
      logic             taken_reg;
      logic [ENT_W-1:0] shown_data_reg;
      logic             popped_valid_reg;
      logic [      1:0] popped_epoch_reg;
      logic [   TW-1:0] popped_stamp_reg;
      logic [      1:0] popped_q_reg;
      logic             behind_reg;
      wire              entry_behind = entry_run && popped_valid_reg && !behind_reg &&
          popped_q_reg != 2'd0 && entry_epoch == popped_epoch_reg &&
          entry_stamp == popped_stamp_reg;

      always_ff @(posedge clk) begin
        if (rst) begin
          shown_reg        <= 1'b0;
          taken_reg        <= 1'b0;
          popped_valid_reg <= 1'b0;
          behind_reg       <= 1'b0;
        end else begin
          shown_reg      <= head_valid[c];
          taken_reg      <= head_valid[c] && head_ready[c];
          shown_data_reg <= entry;
          if (head_valid[c] && head_ready[c]) behind_reg <= entry_behind;
          if (head_valid[c] && head_ready[c] && !entry_behind) begin
            popped_valid_reg <= 1'b1;
            popped_epoch_reg <= entry_epoch;
            popped_stamp_reg <= entry_stamp;
            popped_q_reg     <= entry_q;
          end
        end
      end

      // Release rule: a head of the current epoch is taken from tile time
      // stamp + HORIZON + 1 on
      always_comb begin
        if (!rst && head_valid[c] && head_ready[c] && entry_epoch == epoch) begin
          assert (entry_age_ticks > TW'(horizon) && !entry_age_ticks[TW-1]);
        end
      end

      always_comb begin
        if (rst) assume (!head_valid[c]);
        if (!rst && shown_reg && !taken_reg) begin
          assume (head_valid[c]);
          assume (entry == shown_data_reg);
        end
        if (!rst && head_valid[c] && !(shown_reg && !taken_reg)) begin
          // No stamp lies in the future of its own epoch, and a stamp of the
          // epoch before comes from an edge before the sync
          assume ((entry_epoch == epoch && !entry_age_ticks[TW-1]) ||
                  (synced && entry_epoch == epoch - 2'd1 && !entry_old_margin[TW-1]));
          assume ((entry_epoch == epoch && entry_age_ticks[TW-1:TW-2] == 2'b00) ||
                  (entry_epoch != epoch && entry_old_ticks[TW-1:TW-2] == 2'b00));
          if (popped_valid_reg) begin
            assume (!key_older(epoch - entry_epoch, 1'b0, entry_stamp, epoch - popped_epoch_reg,
                               1'b0, popped_stamp_reg));
            assume (entry_behind || entry_epoch != popped_epoch_reg ||
                    entry_stamp != popped_stamp_reg || entry_q >= popped_q_reg);
          end
          if (!taken_reg) begin
            assume (!sync_load);
            assume ((entry_epoch == epoch && entry_age_ticks < TW'(horizon)) ||
                    (synced && entry_epoch == epoch - 2'd1 && entry_old_ticks < TW'(horizon)));
          end
        end
      end
    end
  endgenerate

  // Output key of the record that left last. A drop run shows its channel
  // in its count. The bound is the fine time and channel that the next
  // record of the same stamp must not go below: those of the last record,
  // except after a drop run that came back in fine time right behind an
  // entry of its own channel.
  wire [ 1:0] kind = rec_data[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  wire [ 1:0] rec_epoch = rec_data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
  wire [TW-1:0] rec_stamp = rec_data[NBK_REC_STAMP_LO+:TW];
  wire [ 5:0] rec_channel = (kind == NBK_REC_RUN) ? rec_data[NBK_REC_COUNT_LO+:6] :
      rec_data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO];
  wire [ 1:0] rec_q = (kind == NBK_REC_HIT) ? rec_data[NBK_REC_Q_HI:NBK_REC_Q_LO] : 2'd0;
  wire        rec_first = kind == NBK_REC_SYNC_MARKER;

  logic        last_valid;
  logic [ 1:0] last_kind;
  logic [ 1:0] last_epoch;
  logic [TW-1:0] last_stamp;
  logic [ 5:0] last_channel;
  logic [ 1:0] last_q;
  logic [ 1:0] bound_q;
  logic [ 5:0] bound_channel;

  wire last_first = last_kind == NBK_REC_SYNC_MARKER;
  wire same_key = (rec_epoch == last_epoch) && !rec_first && !last_first &&
      (rec_stamp == last_stamp);
  wire last_counted = (last_kind == NBK_REC_HIT) || (last_kind == NBK_REC_RUN);
  wire behind = same_key && kind == NBK_REC_RUN && last_kind == NBK_REC_HIT &&
      last_q != 2'd0 && rec_channel == last_channel;
  wire keeps_order = rec_q > bound_q || (rec_q == bound_q && rec_channel >= bound_channel);

  always_ff @(posedge clk) begin
    if (rst) begin
      last_valid <= 1'b0;
    end else if (rec_valid) begin
      last_valid   <= 1'b1;
      last_kind    <= kind;
      last_epoch   <= rec_epoch;
      last_stamp   <= rec_stamp;
      last_channel <= rec_channel;
      last_q       <= rec_q;
      if (!(last_valid && behind)) begin
        bound_q       <= rec_q;
        bound_channel <= (kind == NBK_REC_HIT || kind == NBK_REC_RUN) ? rec_channel : 6'd0;
      end
    end
  end

`ifdef COVER
  // Reachability: records on both sides of a tile time wrap, a time marker
  // and a sync marker after a hit, two hits of equal stamp, two of equal
  // stamp where the fine time puts the higher channel first, and a drop run
  // right behind a hit of its own channel with a larger fine time
  always_comb begin
    if (!rst && rec_valid && last_valid) begin
      cover (rec_epoch == last_epoch && rec_stamp < last_stamp);
      cover (kind == NBK_REC_TIME_MARKER && last_counted);
      cover (kind == NBK_REC_SYNC_MARKER && last_counted);
      cover (same_key && kind == NBK_REC_HIT && last_kind == NBK_REC_HIT);
      cover (same_key && kind == NBK_REC_HIT && last_kind == NBK_REC_HIT &&
             rec_q > last_q && rec_channel < last_channel);
      cover (behind);
    end
  end
`endif

  // Properties
  always_comb begin
    if (!rst && rec_valid && last_valid) begin
      assert (!key_older(epoch - rec_epoch, rec_first, rec_stamp, epoch - last_epoch, last_first,
                         last_stamp));
      assert (!(same_key && kind == NBK_REC_TIME_MARKER && last_counted));
      assert (!(same_key && last_counted && kind != NBK_REC_TIME_MARKER) || keeps_order ||
              behind);
    end
  end

endmodule
