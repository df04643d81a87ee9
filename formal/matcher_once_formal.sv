// Formal harness of the trigger matcher: two hits picked by the solver leave
// at most once each and in order, and in streaming and combined modes the
// later one never leaves before the earlier one
module matcher_once_formal (
    input logic        clk,
    input logic        rst,
    input logic        trig_valid,
    input logic [ 6:0] trig_id,
    input logic [31:0] trig_time,
    input logic [15:0] trig_age,
    input logic        rec_valid,
    input logic [63:0] rec_fields,
    input logic [ 3:0] rec_lost,
    input logic [31:0] rec_lost_delta,
    input logic        watch,
    input logic        oldest_valid,
    input logic [31:0] low_water,
    input logic        evt_ready
);

  `include "nbk_defs.vh"

  localparam int TW = NBK_TIME_W;
  localparam int OUT_DEPTH = 4;
  localparam int PLACES = OUT_DEPTH + 5;
  localparam int EVT_W = NBK_KIND_W + NBK_BODY_W;
  localparam int QUEUE_W = 1 + NBK_FINE_W + EVT_W;
  localparam int MARK_LO = NBK_REC_CODE_LO;
  localparam int EVT_MARK_LO = NBK_HIT_CODE_LO - 8;
  localparam logic [1:0] MARK_NONE = 2'd0;
  localparam logic [1:0] MARK_FIRST = 2'd1;
  localparam logic [1:0] MARK_SECOND = 2'd2;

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

  wire        triggered = readout == NBK_READOUT_TRIGGERED;

  // Reset for the first two cycles
  logic [1:0] reset_count = 2'd0;
  always_ff @(posedge clk) reset_count <= reset_count + {1'b0, reset_count != 2'd2};
  always_comb assume (rst == (reset_count != 2'd2));

  // Tile time counts from any first value, with no sync
  logic [TW-1:0] now;
  always_ff @(posedge clk) now <= now + 1'b1;

  // Records in the current epoch: hits, drop runs and time markers. The code
  // field of a hit carries its mark, and the solver marks two hits of its
  // choice, first and second, in buffer order.
  logic        first_sent_reg;
  logic        second_sent_reg;
  logic        first_left_reg;
  logic        second_left_reg;
  logic        rec_ready;
  logic [ 1:0] rec_mark;
  logic [63:0] rec_data;
  wire  [ 1:0] rec_kind = rec_fields[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  wire         rec_hit = rec_kind == NBK_REC_HIT;

  always_comb begin
    rec_mark = MARK_NONE;
    if (watch) rec_mark = first_sent_reg ? (second_sent_reg ? MARK_NONE : MARK_SECOND) : MARK_FIRST;
    rec_data                                    = rec_fields;
    rec_data[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = epoch;
    if (rec_hit) rec_data[MARK_LO+:2] = rec_mark;
  end

  always_comb begin
    assume (rec_kind != NBK_REC_SYNC_MARKER);
    if (rst) assume (!rec_valid && !trig_valid);
  end

  // Matcher
  logic                  evt_valid;
  logic [NBK_KIND_W-1:0] evt_kind;
  logic [NBK_BODY_W-1:0] evt_body;
  logic                  evt_fine;
  logic [NBK_FINE_W-1:0] evt_q;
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
      .s_trig_id          (trig_id[NBK_TRIG_ID_W-1:0]),
      .s_trig_time        (trig_time[TW-1:0]),
      .s_trig_age         (trig_age),
      .sync_load          (1'b0),
      .sync_delta         ({TW{1'b0}}),
      .s_rec_valid        (rec_valid),
      .s_rec_ready        (rec_ready),
      .s_rec_data         (rec_data),
      .s_rec_lost         (rec_lost[NBK_LOST_W-1:0]),
      .s_rec_lost_delta   (rec_lost_delta[TW-1:0]),
      .oldest_valid       (oldest_valid),
      .low_water          (low_water[TW-1:0]),
      .low_water_epoch    (epoch),
      .m_evt_valid        (evt_valid),
      .m_evt_ready        (evt_ready),
      .m_evt_kind         (evt_kind),
      .m_evt_body         (evt_body),
      .m_evt_fine         (evt_fine),
      .m_evt_q            (evt_q),
      .trig_accepted_event(accepted_event),
      .trig_late_event    (late_event),
      .trig_busy_event    (busy_event),
      .trig_missed_event  (missed_event),
      .stale_event        (stale_event)
  );

  // Marked hits read and leaving
  wire rec_read = rec_valid && rec_ready && rec_hit;
  wire       evt_hit = evt_valid && evt_ready &&
      ((evt_kind == NBK_KIND_HIT) || (evt_kind == NBK_KIND_TAG));
  wire [1:0] evt_mark = evt_body[EVT_MARK_LO+:2];
  wire first_leaves = evt_hit && (evt_mark == MARK_FIRST);
  wire second_leaves = evt_hit && (evt_mark == MARK_SECOND);

  always_ff @(posedge clk) begin
    if (rst) begin
      first_sent_reg  <= 1'b0;
      second_sent_reg <= 1'b0;
      first_left_reg  <= 1'b0;
      second_left_reg <= 1'b0;
    end else begin
      if (rec_read && (rec_mark == MARK_FIRST)) first_sent_reg <= 1'b1;
      if (rec_read && (rec_mark == MARK_SECOND)) second_sent_reg <= 1'b1;
      if (first_leaves) first_left_reg <= 1'b1;
      if (second_leaves) second_left_reg <= 1'b1;
    end
  end

  // Properties: a marked hit leaves once, after it was read, and the first
  // never after the second. In streaming and combined modes every hit
  // leaves, so the second waits for the first.
  always_comb begin
    if (!rst && first_leaves) begin
      assert (first_sent_reg);
      assert (!first_left_reg);
      assert (!second_left_reg);
    end
    if (!rst && second_leaves) begin
      assert (second_sent_reg);
      assert (!second_left_reg);
      if (!triggered) assert (first_left_reg);
    end
  end

  // With no sync in the harness, the running sum and the passed epoch move
  // only when a record with dropped sync markers passes stage 1, and no hit
  // is stale before that
  logic lost_passed_reg;

  always_ff @(posedge clk) begin
    if (rst) lost_passed_reg <= 1'b0;
    else if (dut.s1_move && (dut.s1_lost_reg != '0 || dut.s1_lost_delta_reg != '0))
      lost_passed_reg <= 1'b1;
  end

  always_comb begin
    if (!rst && !lost_passed_reg) begin
      assert (dut.behind == '0);
      assert (dut.passed_epoch == epoch);
      assert (!(dut.s1_valid_reg && dut.s1_stale));
    end
  end

`ifndef NO_INVARIANTS
  // Invariants for the induction step

  // Harness
  always_comb begin
    assert (reset_count != 2'd3);
    if (!rst) begin
      if (second_sent_reg) assert (first_sent_reg);
      if (first_left_reg) assert (first_sent_reg);
      if (second_left_reg) assert (second_sent_reg);
      if (!triggered && second_left_reg) assert (first_left_reg);
    end
  end

  // Output queue
  wire [1:0] queue_head = dut.u_out_queue.head_reg;
  wire [1:0] queue_tail = dut.u_out_queue.tail_reg;
  wire [2:0] queue_count = dut.u_out_queue.count_reg;

  always_comb begin
    if (!rst) begin
      assert (queue_count <= 3'(OUT_DEPTH));
      assert (queue_tail == 2'(queue_head + queue_count));
      assert (dut.u_out_queue.ready_reg == (queue_count != 3'(OUT_DEPTH)));
      assert (dut.u_out_queue.valid_reg == (queue_count != 3'd0));
    end
  end

  // Stage 1 holds only records the harness sends: no sync marker, one epoch
  always_comb begin
    if (!rst && dut.s1_valid_reg) begin
      assert (dut.s1_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] != NBK_REC_SYNC_MARKER);
      assert (dut.s1_data_reg[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] == epoch);
    end
  end

  // Stages 3 to 5 carry the mode they were decided in
  always_comb begin
    if (!rst) begin
      if (dut.s3_valid_reg) assert (dut.s3_mode_reg == readout);
      if (dut.s4_valid_reg) assert (dut.s4_mode_reg == readout);
      if (dut.s5_valid_reg) assert (dut.s5_mode_reg == readout);
    end
  end

  // Hits held in the matcher, oldest first: the output queue from its head,
  // then stages 5 down to 1
  logic [PLACES-1:0] place_hit;
  logic [       1:0] place_mark[PLACES];

  always_comb begin
    for (int i = 0; i < OUT_DEPTH; i++) begin
      logic [QUEUE_W-1:0] entry;
      entry = dut.u_out_queue.slot_reg[2'(queue_head+2'(i))];
      place_hit[i] = (3'(i) < queue_count) && ((entry[EVT_W-1-:NBK_KIND_W] == NBK_KIND_HIT) ||
          (entry[EVT_W-1-:NBK_KIND_W] == NBK_KIND_TAG));
      place_mark[i] = entry[EVT_MARK_LO+:2];
    end
    place_hit[OUT_DEPTH+0] = dut.s5_valid_reg &&
        (dut.s5_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] == NBK_REC_HIT);
    place_hit[OUT_DEPTH+1] = dut.s4_valid_reg &&
        (dut.s4_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] == NBK_REC_HIT);
    place_hit[OUT_DEPTH+2] = dut.s3_valid_reg &&
        (dut.s3_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] == NBK_REC_HIT);
    place_hit[OUT_DEPTH+3] = dut.s2_valid_reg &&
        (dut.s2_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] == NBK_REC_HIT);
    place_hit[OUT_DEPTH+4] = dut.s1_valid_reg &&
        (dut.s1_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] == NBK_REC_HIT);
    place_mark[OUT_DEPTH+0] = dut.s5_data_reg[MARK_LO+:2];
    place_mark[OUT_DEPTH+1] = dut.s4_data_reg[MARK_LO+:2];
    place_mark[OUT_DEPTH+2] = dut.s3_data_reg[MARK_LO+:2];
    place_mark[OUT_DEPTH+3] = dut.s2_data_reg[MARK_LO+:2];
    place_mark[OUT_DEPTH+4] = dut.s1_data_reg[MARK_LO+:2];
  end

  // Each marked hit is held at most once, exactly once while it can still
  // leave in streaming and combined modes, and the first ahead of the second
  logic [3:0] first_places;
  logic [3:0] second_places;
  logic       second_ahead;

  always_comb begin
    first_places  = '0;
    second_places = '0;
    second_ahead  = 1'b0;
    for (int p = 0; p < PLACES; p++) begin
      if (place_hit[p] && (place_mark[p] == MARK_FIRST)) begin
        first_places = first_places + 1'b1;
        if (second_places != '0) second_ahead = 1'b1;
      end
      if (place_hit[p] && (place_mark[p] == MARK_SECOND)) second_places = second_places + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      assert (first_places <= 4'd1);
      assert (second_places <= 4'd1);
      assert (!second_ahead);
      if (!first_sent_reg || first_left_reg || second_left_reg) assert (first_places == 4'd0);
      if (!second_sent_reg || second_left_reg) assert (second_places == 4'd0);
      if (!triggered && first_sent_reg && !first_left_reg) assert (first_places == 4'd1);
      if (!triggered && second_sent_reg && !second_left_reg) assert (second_places == 4'd1);
    end
  end
`endif

`ifdef COVER
  // Reachability: the trigger table full, a hit stamped before the tile time
  // wrapped leaving after it, tagged, a hit tagged with the multi-match flag,
  // a later sample of a matched fine-time hit leaving untagged in triggered
  // mode, both marked hits leaving, and a stale hit or run leaving
  wire [TW-1:0] evt_stamp = evt_body[NBK_HIT_STAMP_LO-8+:TW];
  wire          evt_tagged = evt_kind == NBK_KIND_TAG;
  wire          evt_multi = evt_body[NBK_HIT_MULTI-8];

  always_comb begin
    if (!rst) cover (dut.u_table.valid_reg == {NBK_TRIG_SLOTS{1'b1}});
    if (!rst && evt_hit) begin
      cover (evt_tagged && evt_stamp > now);
      cover (evt_tagged && evt_multi);
      cover (triggered && evt_fine && !evt_tagged);
    end
    if (!rst && second_leaves) cover (first_left_reg);
    if (!rst) cover (stale_event);
  end
`endif

endmodule
