// Hit buffer: a 2,048-record circular buffer in two single-port banks split by
// address bit 0, read into a three-entry output queue through whichever bank
// the write of the cycle leaves free. With four or fewer entries free we stop
// taking hits and fold them into a pending buffer run, which is written at its
// place in the stream once RUN_ROOM entries are free or just ahead of a marker.
// A sync marker that finds no entry free is dropped, and up to four places
// keep the count and the sum of the Δs of those markers, which leave with the
// record at the place.
module nbk_hit_buffer (
    clk,
    rst,
    s_rec_valid,
    s_rec_data,
    run_room,
    m_rec_valid,
    m_rec_ready,
    m_rec_data,
    m_rec_lost,
    m_rec_lost_delta,
    oldest_valid,
    buf_drop_event,
    run_saturated_event,
    level
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PTR_W = NBK_BUFFER_ADDR_W + 1;
  localparam integer LEVEL_W = NBK_BUFFER_ADDR_W + 1;
  localparam integer OUT_DEPTH = 3;
  localparam integer OUT_COUNT_W = 2;
  localparam integer OUT_W = NBK_REC_W + NBK_LOST_W + NBK_TIME_W;
  localparam integer PLACES = NBK_LOST_PLACES;
  localparam integer PLACE_COUNT_W = $clog2(PLACES + 1);
  localparam integer PLACE_SLOT_W = $clog2(PLACES);

  // The buffer-run flag shares its bit with the record's span field, so a
  // buffer run keeps its span below the flag and saturates earlier than a
  // channel run.
  localparam integer RUN_SPAN_W = ((NBK_REC_BUFFER_RUN >= NBK_REC_SPAN_LO) &&
      (NBK_REC_BUFFER_RUN <= NBK_REC_SPAN_HI)) ? (NBK_REC_BUFFER_RUN - NBK_REC_SPAN_LO) :
      NBK_RUN_SPAN_W;
  localparam integer CHANNEL_SPAN_W = NBK_REC_SPAN_HI - NBK_REC_SPAN_LO + 1;
  localparam integer OFFSET_W = NBK_TIME_W + 1;
  localparam integer COUNT_SUM_W = NBK_RUN_COUNT_W + 1;

  localparam [LEVEL_W-1:0] DEPTH = NBK_BUFFER_DEPTH[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] RESERVED = NBK_BUFFER_RESERVED[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] ONE_ENTRY = 1;
  localparam [LEVEL_W-1:0] TWO_ENTRIES = 2;
  localparam [OFFSET_W-1:0] SPAN_MAX = {{(OFFSET_W - RUN_SPAN_W) {1'b0}}, {RUN_SPAN_W{1'b1}}};
  localparam [COUNT_SUM_W-1:0] COUNT_MAX = {1'b0, {NBK_RUN_COUNT_W{1'b1}}};
  localparam [OUT_COUNT_W-1:0] OUT_ROOM_BUSY = OUT_DEPTH[OUT_COUNT_W-1:0] - 1'b1;
  localparam [PLACE_COUNT_W-1:0] PLACES_FULL = PLACES[PLACE_COUNT_W-1:0];
  localparam [NBK_LOST_W-1:0] LOST_ONE = 1;

  input wire clk;
  input wire rst;

  input wire s_rec_valid;
  input wire [NBK_REC_W-1:0] s_rec_data;
  input wire [NBK_BUFFER_ADDR_W-1:0] run_room;

  output wire m_rec_valid;
  input wire m_rec_ready;
  output wire [NBK_REC_W-1:0] m_rec_data;
  output wire [NBK_LOST_W-1:0] m_rec_lost;
  output wire [NBK_TIME_W-1:0] m_rec_lost_delta;

  output wire oldest_valid;

  output wire buf_drop_event;
  output wire run_saturated_event;
  output wire [LEVEL_W-1:0] level;

  // Input register
  reg                 in_valid_reg;
  reg [NBK_REC_W-1:0] in_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
      in_data_reg  <= {NBK_REC_W{1'b0}};
    end else begin
      in_valid_reg <= s_rec_valid;
      in_data_reg  <= s_rec_data;
    end
  end

  wire [NBK_REC_KIND_HI-NBK_REC_KIND_LO:0] in_kind = in_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO];
  wire [NBK_TIME_W-1:0] in_stamp = in_data_reg[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO];
  wire [NBK_EPOCH_W-1:0] in_epoch = in_data_reg[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO];
  wire [NBK_SAMPLE_W-1:0] in_sample = in_data_reg[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO];
  wire [CHANNEL_SPAN_W-1:0] in_span = in_data_reg[NBK_REC_SPAN_HI:NBK_REC_SPAN_LO];
  wire [NBK_RUN_COUNT_W-1:0] in_count = in_data_reg[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO];

  wire in_is_hit = (in_kind == NBK_REC_HIT);
  wire in_is_run = (in_kind == NBK_REC_RUN);
  wire in_is_marker = (in_kind == NBK_REC_TIME_MARKER) || (in_kind == NBK_REC_SYNC_MARKER);
  wire in_hit_start = (in_is_hit && (in_sample == {NBK_SAMPLE_W{1'b0}})) || in_is_run;
  wire in_hit_more = in_is_hit && (in_sample != {NBK_SAMPLE_W{1'b0}});
  wire in_stamped = in_valid_reg && (in_kind != NBK_REC_SYNC_MARKER);

  // Occupancy
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg spill_valid_reg;
  reg [NBK_REC_W-1:0] spill_data_reg;

  wire [LEVEL_W-1:0] stored = wr_ptr_reg - rd_ptr_reg;
  wire [LEVEL_W-1:0] free = DEPTH - stored - {{(LEVEL_W - 1) {1'b0}}, spill_valid_reg};
  wire [LEVEL_W-1:0] room_needed = (run_room == {NBK_BUFFER_ADDR_W{1'b0}}) ? ONE_ENTRY :
      {1'b0, run_room};

  // Pending buffer run
  reg run_pending_reg;
  reg [NBK_TIME_W-1:0] run_first_reg;
  reg [NBK_EPOCH_W-1:0] run_epoch_reg;
  reg [RUN_SPAN_W-1:0] run_span_reg;
  reg [NBK_RUN_COUNT_W-1:0] run_count_reg;
  reg run_saturated_reg;
  reg run_crossed_reg;
  reg dropping_reg;

  reg [NBK_REC_W-1:0] run_record;

  always @* begin
    run_record                                    = {NBK_REC_W{1'b0}};
    run_record[NBK_REC_KIND_HI:NBK_REC_KIND_LO]   = NBK_REC_RUN;
    run_record[NBK_REC_EPOCH_HI:NBK_REC_EPOCH_LO] = run_epoch_reg;
    run_record[NBK_REC_STAMP_HI:NBK_REC_STAMP_LO] = run_first_reg;
    run_record[NBK_REC_SPAN_LO+:RUN_SPAN_W]       = run_span_reg;
    run_record[NBK_REC_COUNT_HI:NBK_REC_COUNT_LO] = run_count_reg;
    run_record[NBK_REC_BUFFER_RUN]                = 1'b1;
  end

  // Where the arriving record goes
  reg               room_write;
  reg               marker_run_write;
  reg               run_discard;
  reg               take;
  reg               fold;
  reg               open;
  reg               drop_record;
  reg               dropping_next;
  reg [LEVEL_W-1:0] free_left;

  always @* begin
    room_write       = run_pending_reg && (free >= room_needed) && !(in_valid_reg && in_is_marker);
    free_left        = free - {{(LEVEL_W - 1) {1'b0}}, room_write};
    marker_run_write = 1'b0;
    run_discard      = 1'b0;
    take             = 1'b0;
    fold             = 1'b0;
    open             = 1'b0;
    drop_record      = 1'b0;
    dropping_next    = dropping_reg;

    if (in_valid_reg) begin
      if (in_is_marker) begin
        dropping_next = 1'b0;
        if (run_pending_reg && (free >= TWO_ENTRIES)) begin
          marker_run_write = 1'b1;
          take             = 1'b1;
        end else if (run_pending_reg && (free == ONE_ENTRY)) begin
          // The marker wins the last entry and the run is lost
          run_discard = 1'b1;
          take        = 1'b1;
        end else if (free != {LEVEL_W{1'b0}}) begin
          take = 1'b1;
        end else begin
          drop_record = 1'b1;
        end
      end else if (in_hit_start) begin
        if (run_pending_reg && !room_write) begin
          fold          = 1'b1;
          drop_record   = 1'b1;
          dropping_next = 1'b1;
        end else if (free_left > RESERVED) begin
          take          = 1'b1;
          dropping_next = 1'b0;
        end else begin
          open          = 1'b1;
          drop_record   = 1'b1;
          dropping_next = 1'b1;
        end
      end else if (in_hit_more && !dropping_reg) begin
        if (free_left != {LEVEL_W{1'b0}}) begin
          take = 1'b1;
        end else begin
          drop_record = 1'b1;
        end
      end
    end
  end

  wire sync_drop = drop_record && (in_kind == NBK_REC_SYNC_MARKER);

  // Run update
  wire [  OFFSET_W-1:0] in_offset = {1'b0, in_stamp - run_first_reg} +
      (in_is_run ? {{(OFFSET_W - CHANNEL_SPAN_W) {1'b0}}, in_span} : {OFFSET_W{1'b0}});
  wire [  OFFSET_W-1:0] open_offset = in_is_run ?
      {{(OFFSET_W - CHANNEL_SPAN_W) {1'b0}}, in_span} : {OFFSET_W{1'b0}};
  wire [COUNT_SUM_W-1:0] in_add = in_is_run ? {1'b0, in_count} : {{(COUNT_SUM_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_SUM_W-1:0] count_sum = {1'b0, run_count_reg} + in_add;
  wire [OFFSET_W-1:0] span_now = {{(OFFSET_W - RUN_SPAN_W) {1'b0}}, run_span_reg};
  // A record that follows a dropped sync marker is stamped in a later time
  // base. Epoch bits repeat after four syncs, so we flag the crossing rather
  // than compare them.
  wire fold_span_over = (in_offset > SPAN_MAX) || run_crossed_reg;
  wire fold_count_over = count_sum > COUNT_MAX;
  wire open_span_over = open_offset > SPAN_MAX;
  wire fold_over = fold_span_over || fold_count_over;

  always @(posedge clk) begin
    if (rst) begin
      run_pending_reg   <= 1'b0;
      run_first_reg     <= {NBK_TIME_W{1'b0}};
      run_epoch_reg     <= {NBK_EPOCH_W{1'b0}};
      run_span_reg      <= {RUN_SPAN_W{1'b0}};
      run_count_reg     <= {NBK_RUN_COUNT_W{1'b0}};
      run_saturated_reg <= 1'b0;
      run_crossed_reg   <= 1'b0;
      dropping_reg      <= 1'b0;
    end else begin
      dropping_reg <= dropping_next;
      if (open) begin
        run_pending_reg <= 1'b1;
        run_first_reg <= in_stamp;
        run_epoch_reg <= in_epoch;
        run_span_reg <= open_span_over ? SPAN_MAX[RUN_SPAN_W-1:0] : open_offset[RUN_SPAN_W-1:0];
        run_count_reg <= in_is_run ? in_count : {{(NBK_RUN_COUNT_W - 1) {1'b0}}, 1'b1};
        run_saturated_reg <= open_span_over;
        run_crossed_reg <= 1'b0;
      end else if (fold) begin
        if (fold_span_over) begin
          run_span_reg <= SPAN_MAX[RUN_SPAN_W-1:0];
        end else if (in_offset > span_now) begin
          run_span_reg <= in_offset[RUN_SPAN_W-1:0];
        end
        run_count_reg <= fold_count_over ? COUNT_MAX[NBK_RUN_COUNT_W-1:0] :
            count_sum[NBK_RUN_COUNT_W-1:0];
        run_saturated_reg <= run_saturated_reg || fold_over;
      end else if (room_write || marker_run_write || run_discard) begin
        run_pending_reg <= 1'b0;
      end else if (sync_drop && run_pending_reg) begin
        run_crossed_reg <= 1'b1;
      end
    end
  end

  // Write order: spill first, then the run, then the arriving record
  wire run_write = room_write || marker_run_write;
  wire sram_write = spill_valid_reg || run_write || take;
  wire [NBK_REC_W-1:0] first_new = run_write ? run_record : in_data_reg;
  wire [NBK_REC_W-1:0] write_data = spill_valid_reg ? spill_data_reg : first_new;
  wire spill_next = spill_valid_reg ? (run_write || take) : (run_write && take);
  wire [NBK_REC_W-1:0] spill_data_next = (spill_valid_reg && run_write) ? run_record : in_data_reg;

  // Read side
  wire [OUT_COUNT_W-1:0] out_count;
  wire out_ready;
  reg inflight_reg;
  reg inflight_bank_reg;

  wire write_bank = wr_ptr_reg[0];
  wire read_bank = rd_ptr_reg[0];
  // A read is issued only when its word will find a place in the queue
  wire out_credit = inflight_reg ? (out_count < OUT_ROOM_BUSY) : out_ready;
  wire read_issue = (stored != {LEVEL_W{1'b0}}) && !(sram_write && (write_bank == read_bank)) &&
      out_credit;

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg        <= {PTR_W{1'b0}};
      rd_ptr_reg        <= {PTR_W{1'b0}};
      spill_valid_reg   <= 1'b0;
      spill_data_reg    <= {NBK_REC_W{1'b0}};
      inflight_reg      <= 1'b0;
      inflight_bank_reg <= 1'b0;
    end else begin
      if (sram_write) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      spill_valid_reg <= spill_next;
      if (spill_next) begin
        spill_data_reg <= spill_data_next;
      end
      inflight_reg      <= read_issue;
      inflight_bank_reg <= read_bank;
    end
  end

  // Places of dropped sync markers, oldest first
  reg [PTR_W-1:0] place_index_reg[0:PLACES-1];
  reg [NBK_LOST_W-1:0] place_lost_reg[0:PLACES-1];
  reg [NBK_TIME_W-1:0] place_delta_reg[0:PLACES-1];
  reg [PLACE_COUNT_W-1:0] places_used_reg;
  reg [NBK_LOST_W-1:0] inflight_lost_reg;
  reg [NBK_TIME_W-1:0] inflight_delta_reg;

  // The spill register is never full while a run is pending, so the place is
  // the entry the spill or the pending run takes, or else the last one written
  wire [PTR_W-1:0] drop_place = (spill_valid_reg || run_pending_reg) ? wr_ptr_reg :
      wr_ptr_reg - 1'b1;
  wire [PTR_W-1:0] before_run = wr_ptr_reg - 1'b1;

  wire places_empty = (places_used_reg == {PLACE_COUNT_W{1'b0}});
  wire places_two = (places_used_reg >= 2);
  wire [PLACE_SLOT_W-1:0] newest_slot = places_used_reg[PLACE_SLOT_W-1:0] - 1'b1;
  wire [PLACE_SLOT_W-1:0] previous_slot = places_used_reg[PLACE_SLOT_W-1:0] - 2'd2;
  wire [PTR_W-1:0] newest_index = place_index_reg[newest_slot];
  wire at_newest = !places_empty && (newest_index == drop_place);
  wire place_pop = read_issue && !places_empty && (place_index_reg[0] == rd_ptr_reg);
  wire [PLACE_COUNT_W-1:0] places_left = places_used_reg - {{(PLACE_COUNT_W - 1) {1'b0}}, place_pop};

  // A sync drop and a discard both need the arriving marker, so at most one of
  // them edits the places in a cycle. Neither touches the head place: a drop
  // or the run's place is far ahead of the read, and so is the entry before
  // the run because the buffer is full at a discard. The edit is made on the
  // places as they stand after a head read in the same cycle.
  wire place_bump = sync_drop && (at_newest || (places_left == PLACES_FULL));
  wire place_push = sync_drop && !place_bump;
  wire discard_move = run_discard && !places_empty && (newest_index == wr_ptr_reg);
  wire discard_merge = discard_move && places_two && (place_index_reg[previous_slot] == before_run);

  // One adder serves both: the newest place plus the dropped marker, or plus
  // the place it merges into
  wire [NBK_LOST_W-1:0] newest_lost = place_lost_reg[newest_slot];
  wire [NBK_TIME_W-1:0] newest_delta = place_delta_reg[newest_slot];
  wire [NBK_LOST_W-1:0] lost_addend = run_discard ? place_lost_reg[previous_slot] : LOST_ONE;
  wire [NBK_TIME_W-1:0] delta_addend = run_discard ? place_delta_reg[previous_slot] : in_stamp;
  wire [NBK_LOST_W-1:0] lost_sum = newest_lost + lost_addend;
  wire [NBK_TIME_W-1:0] delta_sum = newest_delta + delta_addend;

  wire [PLACE_SLOT_W-1:0] left_newest = places_left[PLACE_SLOT_W-1:0] - 1'b1;
  wire [PLACE_SLOT_W-1:0] left_previous = places_left[PLACE_SLOT_W-1:0] - 2'd2;
  wire [PLACE_COUNT_W-1:0] places_next = places_left +
      {{(PLACE_COUNT_W - 1) {1'b0}}, place_push} - {{(PLACE_COUNT_W - 1) {1'b0}}, discard_merge};

  integer slot;

  always @(posedge clk) begin
    if (rst) begin
      for (slot = 0; slot < PLACES; slot = slot + 1) begin
        place_index_reg[slot] <= {PTR_W{1'b0}};
        place_lost_reg[slot]  <= {NBK_LOST_W{1'b0}};
        place_delta_reg[slot] <= {NBK_TIME_W{1'b0}};
      end
      places_used_reg    <= {PLACE_COUNT_W{1'b0}};
      inflight_lost_reg  <= {NBK_LOST_W{1'b0}};
      inflight_delta_reg <= {NBK_TIME_W{1'b0}};
    end else begin
      // Head read
      if (place_pop) begin
        for (slot = 0; slot < PLACES - 1; slot = slot + 1) begin
          place_index_reg[slot] <= place_index_reg[slot+1];
          place_lost_reg[slot]  <= place_lost_reg[slot+1];
          place_delta_reg[slot] <= place_delta_reg[slot+1];
        end
      end

      // Edit after the shift
      if (place_push) begin
        place_index_reg[places_left[PLACE_SLOT_W-1:0]] <= drop_place;
        place_lost_reg[places_left[PLACE_SLOT_W-1:0]]  <= LOST_ONE;
        place_delta_reg[places_left[PLACE_SLOT_W-1:0]] <= in_stamp;
      end
      if (place_bump) begin
        place_lost_reg[left_newest]  <= lost_sum;
        place_delta_reg[left_newest] <= delta_sum;
      end
      if (discard_merge) begin
        place_lost_reg[left_previous]  <= lost_sum;
        place_delta_reg[left_previous] <= delta_sum;
      end else if (discard_move) begin
        place_index_reg[left_newest] <= before_run;
      end

      places_used_reg    <= places_next;
      inflight_lost_reg  <= place_pop ? place_lost_reg[0] : {NBK_LOST_W{1'b0}};
      inflight_delta_reg <= place_pop ? place_delta_reg[0] : {NBK_TIME_W{1'b0}};
    end
  end

  // Banks
  wire [NBK_REC_W-1:0] bank_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_write = sram_write && (write_bank == bank);
      wire bank_read = read_issue && (read_bank == bank);

      nbk_sram_sp_1024x64 u_sram (
          .clk  (clk),
          .ce   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_write ? wr_ptr_reg[NBK_BANK_ADDR_W:1] : rd_ptr_reg[NBK_BANK_ADDR_W:1]),
          .wdata(write_data),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // Output queue, sized so a read is only issued when its word has a place
  wire [OUT_W-1:0] out_word;

  nbk_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(inflight_reg),
      .s_ready(out_ready),
      .s_data ({inflight_delta_reg, inflight_lost_reg, bank_rdata[inflight_bank_reg]}),
      .m_valid(m_rec_valid),
      .m_ready(m_rec_ready),
      .m_data (out_word),
      .count  (out_count)
  );

  assign m_rec_data       = out_word[NBK_REC_W-1:0];
  assign m_rec_lost       = out_word[NBK_REC_W+:NBK_LOST_W];
  assign m_rec_lost_delta = out_word[OUT_W-1-:NBK_TIME_W];

  // Oldest record not yet read out
  wire out_stamped = m_rec_data[NBK_REC_KIND_HI:NBK_REC_KIND_LO] != NBK_REC_SYNC_MARKER;
  wire s_rec_stamped = s_rec_valid &&
      (s_rec_data[NBK_REC_KIND_HI:NBK_REC_KIND_LO] != NBK_REC_SYNC_MARKER);
  wire held_inside = inflight_reg || (stored != {LEVEL_W{1'b0}}) || spill_valid_reg;

  // The matcher needs to know only whether a stamped record is still unread,
  // because its own read floor is no newer than any of them. Words in the
  // banks are invisible until read, so once a stamped record has come in we
  // count everything held inside as stamped.
  reg floor_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      floor_valid_reg <= 1'b0;
    end else if (in_stamped) begin
      floor_valid_reg <= 1'b1;
    end
  end

  wire oldest_valid_next = m_rec_valid ? (out_stamped || floor_valid_reg) :
      held_inside ? floor_valid_reg : (run_pending_reg || in_stamped || s_rec_stamped);

  reg oldest_valid_reg;
  reg drop_event_reg;
  reg saturated_event_reg;

  always @(posedge clk) begin
    if (rst) begin
      oldest_valid_reg    <= 1'b0;
      drop_event_reg      <= 1'b0;
      saturated_event_reg <= 1'b0;
    end else begin
      oldest_valid_reg <= oldest_valid_next;
      drop_event_reg <= drop_record;
      saturated_event_reg <= run_discard || (open && open_span_over) ||
          (fold && fold_over && !run_saturated_reg);
    end
  end

  assign oldest_valid        = oldest_valid_reg;
  assign buf_drop_event      = drop_event_reg;
  assign run_saturated_event = saturated_event_reg;
  assign level               = stored;

endmodule
