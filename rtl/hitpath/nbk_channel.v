// Channel controller. A discriminator edge, a cross or periodic trigger starts
// a hit sequence of one to four conversions, and the hit is written to a
// four-entry FIFO, while an injection writes an entry without the ADC. Time
// limits are small down counters loaded at the start, so no stamp is ever
// compared with the tile time. Hits that find the FIFO full are folded into a
// drop run, which is written once two entries are free.
module nbk_channel (
    clk,
    rst,
    clk_phase,
    disc,
    adc_start,
    adc_done,
    adc_code,
    enable,
    src_self,
    src_cross,
    src_periodic,
    inject_enable,
    samples,
    holdoff,
    conv_timeout,
    horizon,
    edge_time,
    edge_epoch,
    edge_fine,
    cross_fire,
    cross_time,
    cross_epoch,
    cross_q,
    cross_fine,
    force_fire,
    force_time,
    force_epoch,
    force_fine,
    inject_fire,
    inject_time,
    inject_epoch,
    inject_fine,
    inject_code,
    inject_q,
    edge_seen,
    edge_q,
    m_head_valid,
    m_head_ready,
    m_head_data,
    hit_event,
    drop_event,
    timeout_event,
    late_done_event,
    run_saturated_event,
    fine_event,
    fine_event_q
);

  // Most shared constants go unused here
  `include "nbk_defs.vh"

  input wire clk;
  input wire rst;

  // Front end
  input wire [NBK_CLK_PHASE_W-1:0] clk_phase;
  input wire disc;
  output wire adc_start;
  input wire adc_done;
  input wire [NBK_CODE_W-1:0] adc_code;

  // Configuration
  input wire enable;
  input wire src_self;
  input wire src_cross;
  input wire src_periodic;
  input wire inject_enable;
  input wire [NBK_SAMPLE_W-1:0] samples;
  input wire [7:0] holdoff;
  input wire [7:0] conv_timeout;
  input wire [NBK_H_W-1:0] horizon;

  // Tile time and fine-time mode of two cycles back
  input wire [NBK_TIME_W-1:0] edge_time;
  input wire [NBK_EPOCH_W-1:0] edge_epoch;
  input wire edge_fine;

  // Trigger sources. A cross trigger carries the tile time of three cycles
  // back and a periodic firing that of its own cycle, each with the fine-time
  // mode of that cycle. The injection stamp, code and fine time are those of
  // the last inject_fire, held from the cycle after it.
  input wire cross_fire;
  input wire [NBK_TIME_W-1:0] cross_time;
  input wire [NBK_EPOCH_W-1:0] cross_epoch;
  input wire [NBK_FINE_W-1:0] cross_q;
  input wire cross_fine;
  input wire force_fire;
  input wire [NBK_TIME_W-1:0] force_time;
  input wire [NBK_EPOCH_W-1:0] force_epoch;
  input wire force_fine;
  input wire inject_fire;
  input wire [NBK_TIME_W-1:0] inject_time;
  input wire [NBK_EPOCH_W-1:0] inject_epoch;
  input wire inject_fine;
  input wire [NBK_CODE_W-1:0] inject_code;
  input wire [NBK_FINE_W-1:0] inject_q;

  // Own edge for the cross fan-out, q valid with edge_seen
  output wire edge_seen;
  output wire [NBK_FINE_W-1:0] edge_q;

  // FIFO head to the merge
  output wire m_head_valid;
  input wire m_head_ready;
  output wire [NBK_ENT_FINE_W-1:0] m_head_data;

  // Counter events
  output wire hit_event;
  output wire drop_event;
  output wire timeout_event;
  output wire late_done_event;
  output wire run_saturated_event;
  output wire fine_event;
  output wire [NBK_FINE_W-1:0] fine_event_q;

  // The deadline cycle has tile time stamp + HORIZON - 3. The deadline
  // counter holds HORIZON in the adc_start cycle and counts down, so the
  // deadline is where it reaches these values, by source.
  localparam integer LEAD_W = 3;
  localparam [LEAD_W-1:0] FORCE_LEAD = 3'd4;
  localparam [LEAD_W-1:0] SELF_LEAD = 3'd6;
  localparam [LEAD_W-1:0] CROSS_LEAD = 3'd7;

  localparam integer STAMP_W = NBK_EPOCH_W + NBK_TIME_W;
  localparam integer PAYLOAD_W = NBK_ENT_PAYLOAD_HI - NBK_ENT_PAYLOAD_LO + 1;
  localparam integer CODE_SLOTS = NBK_MAX_SAMPLES - 1;
  localparam integer FIFO_COUNT_W = $clog2(NBK_CHANNEL_FIFO_DEPTH + 1);
  localparam integer RUN_WRITE_COUNT = NBK_CHANNEL_FIFO_DEPTH - 2;
  localparam [FIFO_COUNT_W-1:0] RUN_WRITE_LEVEL = RUN_WRITE_COUNT[FIFO_COUNT_W-1:0];
  localparam [NBK_RUN_COUNT_W-1:0] RUN_COUNT_MAX = {NBK_RUN_COUNT_W{1'b1}};
  localparam [NBK_RUN_SPAN_W-1:0] RUN_SPAN_MAX = {NBK_RUN_SPAN_W{1'b1}};

  // A stored entry leaves out the count field, which only a run uses. A run
  // keeps its count in payload bits above the span, which a run leaves zero.
  localparam integer STORE_W = NBK_ENT_FINE_W - NBK_ENT_PAYLOAD_LO;
  localparam integer STORE_RUN = NBK_ENT_RUN - NBK_ENT_PAYLOAD_LO;
  localparam integer STORE_STAMP_LO = NBK_ENT_STAMP_LO - NBK_ENT_PAYLOAD_LO;
  localparam integer STORE_NSAMP_LO = NBK_ENT_NSAMP_LO - NBK_ENT_PAYLOAD_LO;
  localparam integer STORE_Q_LO = NBK_ENT_Q_LO - NBK_ENT_PAYLOAD_LO;
  localparam integer STORE_FINE = NBK_ENT_FINE - NBK_ENT_PAYLOAD_LO;
  localparam integer STORE_RUN_COUNT_LO = NBK_ENT_PAYLOAD_LO + NBK_RUN_SPAN_W;
  localparam integer STORE_RUN_COUNT_HI = STORE_RUN_COUNT_LO + NBK_RUN_COUNT_W - 1;

  // Injection phase, the cycles since inject_fire
  localparam [1:0] INJECT_PHASE_1 = 2'd0;
  localparam [1:0] INJECT_PHASE_2 = 2'd1;
  localparam [1:0] INJECT_PHASE_3 = 2'd2;
  localparam [1:0] INJECT_PHASE_LATER = 2'd3;

  // Discriminator edge. The sampler's level is the plain two-flop
  // synchronizer on clk, and its q belongs to the window that level closes,
  // so it is read in the cycle of the rising edge. With edge_fine low the
  // sampler gives q = 0.
  wire                  disc_sync;
  wire [NBK_FINE_W-1:0] disc_q;
  reg                   disc_prev_reg;

  nbk_fine_sampler disc_sampler (
      .clk        (clk),
      .rst        (rst),
      .clk_phase  (clk_phase),
      .disc       (disc),
      .fine_enable(edge_fine),
      .level      (disc_sync),
      .fine       (disc_q)
  );

  always @(posedge clk) begin
    if (rst) begin
      disc_prev_reg <= 1'b1;
    end else begin
      disc_prev_reg <= disc_sync;
    end
  end

  wire disc_rise = disc_sync && !disc_prev_reg;
  assign edge_seen = disc_rise && enable;
  assign edge_q    = disc_q;

  // Sequence state. One counter times the conversion while busy and the
  // hold-off after it.
  reg busy_reg;
  reg adc_start_reg;
  reg [7:0] timer_reg;
  reg [NBK_H_W-1:0] deadline_reg;
  reg [LEAD_W-1:0] lead_reg;
  reg [STAMP_W-1:0] seq_stamp_reg;
  reg [NBK_FINE_W-1:0] seq_q_reg;
  reg seq_fine_reg;
  reg [NBK_SAMPLE_W-1:0] seq_last_reg;
  reg [NBK_SAMPLE_W-1:0] seq_taken_reg;
  reg [CODE_SLOTS*NBK_CODE_W-1:0] seq_codes_reg;

  wire timer_zero = (timer_reg == 8'd0);
  wire deadline_due = (deadline_reg[NBK_H_W-1:LEAD_W] == {(NBK_H_W - LEAD_W) {1'b0}}) &&
      (deadline_reg[LEAD_W-1:0] <= lead_reg);
  wire idle = !busy_reg && timer_zero;

  // Start decision, cross first, then self, then periodic
  wire cross_start = idle && enable && src_cross && cross_fire;
  wire self_start = idle && enable && src_self && disc_rise;
  wire force_start = idle && enable && src_periodic && force_fire;
  wire start = cross_start || self_start || force_start;

  reg [STAMP_W-1:0] start_stamp;
  reg [NBK_FINE_W-1:0] start_q;
  reg start_fine;
  reg [LEAD_W-1:0] start_lead;

  always @* begin
    if (cross_start) begin
      start_stamp = {cross_epoch, cross_time};
      start_q     = cross_q;
      start_fine  = cross_fine;
      start_lead  = CROSS_LEAD;
    end else if (self_start) begin
      start_stamp = {edge_epoch, edge_time};
      start_q     = disc_q;
      start_fine  = edge_fine;
      start_lead  = SELF_LEAD;
    end else begin
      start_stamp = {force_epoch, force_time};
      start_q     = {NBK_FINE_W{1'b0}};
      start_fine  = force_fine;
      start_lead  = FORCE_LEAD;
    end
  end

  // Conversion outcome this cycle
  wire converting = busy_reg && !adc_start_reg;
  wire sample_done = converting && adc_done;
  wire late_done = adc_done && !sample_done;
  wire abort = busy_reg && !sample_done && (timer_zero || deadline_due);
  wire last_sample = sample_done && (seq_taken_reg == seq_last_reg);
  wire seq_end = last_sample || abort;
  wire hit_complete = seq_end && (sample_done || (seq_taken_reg != {NBK_SAMPLE_W{1'b0}}));

  always @(posedge clk) begin
    if (rst) begin
      busy_reg      <= 1'b0;
      adc_start_reg <= 1'b0;
      timer_reg     <= 8'd0;
    end else begin
      adc_start_reg <= 1'b0;

      if (start) begin
        busy_reg      <= 1'b1;
        adc_start_reg <= 1'b1;
        timer_reg     <= conv_timeout;
      end else if (seq_end) begin
        busy_reg  <= 1'b0;
        timer_reg <= holdoff;
      end else if (sample_done) begin
        adc_start_reg <= 1'b1;
        timer_reg     <= conv_timeout;
      end else if (!timer_zero) begin
        timer_reg <= timer_reg - 8'd1;
      end
    end
  end

  // Sequence data
  always @(posedge clk) begin
    if (start) begin
      deadline_reg  <= horizon;
      lead_reg      <= start_lead;
      seq_stamp_reg <= start_stamp;
      seq_q_reg     <= start_q;
      seq_fine_reg  <= start_fine;
      seq_last_reg  <= samples;
      seq_taken_reg <= {NBK_SAMPLE_W{1'b0}};
      seq_codes_reg <= {(CODE_SLOTS * NBK_CODE_W) {1'b0}};
    end else if (busy_reg) begin
      if (!deadline_due) begin
        deadline_reg <= deadline_reg - 1'b1;
      end
      if (sample_done) begin
        seq_taken_reg <= seq_taken_reg + 1'b1;
        case (seq_taken_reg)
          2'd0:    seq_codes_reg[0*NBK_CODE_W+:NBK_CODE_W] <= adc_code;
          2'd1:    seq_codes_reg[1*NBK_CODE_W+:NBK_CODE_W] <= adc_code;
          2'd2:    seq_codes_reg[2*NBK_CODE_W+:NBK_CODE_W] <= adc_code;
          default: ;
        endcase
      end
    end
  end

  assign adc_start = adc_start_reg;

  // Codes of a completed hit, the last one straight from the ADC
  reg     [PAYLOAD_W-1:0] hit_codes;
  integer                 slot;

  always @* begin
    hit_codes = {{NBK_CODE_W{1'b0}}, seq_codes_reg};
    for (slot = 0; slot < NBK_MAX_SAMPLES; slot = slot + 1) begin
      if (sample_done && (seq_taken_reg == slot[NBK_SAMPLE_W-1:0])) begin
        hit_codes[slot*NBK_CODE_W+:NBK_CODE_W] = adc_code;
      end
    end
  end

  wire [NBK_SAMPLE_W-1:0] hit_samples = sample_done ? seq_taken_reg : seq_taken_reg - 1'b1;

  // Injection. The entry must follow every sequence with an older or equal
  // (stamp, q), and we tell those apart by when they start rather than by
  // comparing stamps. Counted from the inject_fire cycle, any start up to
  // that cycle is older, a cross or self start in the next two cycles is
  // too, and so is a cross start in the third. Of these, a self start in the
  // second cycle and a cross start in the third carry the injection's own
  // stamp, so only their q decides. The entry goes from the third cycle on,
  // or in the second if the channel stays busy into the third or a newer
  // sequence starts, so that no cross start with the injection's stamp can
  // follow it.
  reg                     inject_pending_reg;
  reg  [             1:0] inject_phase_reg;
  reg                     seq_older_reg;

  wire                    inject_take = inject_fire && inject_enable;

  // Whether a sequence starting this cycle is older than the pending
  // injection. The q compares depend on flops alone and run beside the start
  // decision.
  wire                    self_q_later = (disc_q > inject_q);
  wire                    cross_q_later = (cross_q > inject_q);
  reg                     start_before_inject;

  always @* begin
    case (inject_phase_reg)
      INJECT_PHASE_1: start_before_inject = cross_start || self_start;
      INJECT_PHASE_2: start_before_inject = cross_start || (self_start && !self_q_later);
      INJECT_PHASE_3: start_before_inject = cross_start && !cross_q_later;
      default:        start_before_inject = 1'b0;
    endcase
  end

  // In the second cycle a start counts as a running sequence only when its
  // stamp is newer, which leaves the periodic source. A self start with the
  // injection's stamp and a larger q does not, so the entry then waits for
  // the third cycle like one on an idle channel.
  wire start_older = start && inject_pending_reg && start_before_inject;
  wire busy_older = busy_reg && seq_older_reg;
  wire start_newer = force_start && !cross_start && !self_start;
  wire inject_ripe = (inject_phase_reg == INJECT_PHASE_3) ||
      (inject_phase_reg == INJECT_PHASE_LATER) ||
      ((inject_phase_reg == INJECT_PHASE_2) && ((busy_reg && !seq_end) || start_newer));
  wire inject_go = inject_pending_reg && inject_ripe && !busy_older && !start_older &&
      !hit_complete;

  always @(posedge clk) begin
    if (rst) begin
      inject_pending_reg <= 1'b0;
      inject_phase_reg   <= INJECT_PHASE_1;
      seq_older_reg      <= 1'b0;
    end else begin
      if (inject_fire) begin
        inject_pending_reg <= inject_enable;
        inject_phase_reg   <= INJECT_PHASE_1;
      end else if (inject_go) begin
        inject_pending_reg <= 1'b0;
      end else if (inject_pending_reg && (inject_phase_reg != INJECT_PHASE_LATER)) begin
        inject_phase_reg <= inject_phase_reg + 1'b1;
      end

      // A sequence running or starting at a new injection is older than it
      if (inject_take) begin
        seq_older_reg <= 1'b1;
      end else if (start) begin
        seq_older_reg <= start_before_inject;
      end
    end
  end

  // Completed item: a hit or an injection, never both in one cycle
  wire item_valid = hit_complete || inject_go;
  wire [STAMP_W-1:0] item_stamp = hit_complete ? seq_stamp_reg : {inject_epoch, inject_time};
  wire [PAYLOAD_W-1:0] item_payload = hit_complete ? hit_codes :
      {{(PAYLOAD_W - NBK_CODE_W) {1'b0}}, inject_code};
  wire [NBK_SAMPLE_W-1:0] item_samples = hit_complete ? hit_samples : {NBK_SAMPLE_W{1'b0}};
  wire [NBK_FINE_W-1:0] item_q = hit_complete ? seq_q_reg : inject_q;
  wire item_fine = hit_complete ? seq_fine_reg : inject_fine;

  // FIFO. The oldest entry waits in a head register, already in the entry
  // layout, and the others in a ring of DEPTH - 1 slots behind it, so the
  // merge sees flops on m_head_data. The count covers both.
  localparam integer BODY_DEPTH = NBK_CHANNEL_FIFO_DEPTH - 1;
  localparam integer BODY_PTR_W = (BODY_DEPTH > 1) ? $clog2(BODY_DEPTH) : 1;
  localparam integer BODY_LAST = BODY_DEPTH - 1;
  localparam [BODY_PTR_W-1:0] BODY_LAST_SLOT = BODY_LAST[BODY_PTR_W-1:0];
  localparam [FIFO_COUNT_W-1:0] FIFO_FULL = NBK_CHANNEL_FIFO_DEPTH[FIFO_COUNT_W-1:0];
  localparam [FIFO_COUNT_W-1:0] FIFO_ONE = {{(FIFO_COUNT_W - 1) {1'b0}}, 1'b1};

  wire fifo_ready;
  wire [FIFO_COUNT_W-1:0] fifo_count;
  wire fifo_push;
  reg [STORE_W-1:0] fifo_entry;

  reg [FIFO_COUNT_W-1:0] count_reg;
  reg [FIFO_COUNT_W-1:0] count_next;
  reg ready_reg;
  reg head_valid_reg;
  reg [NBK_ENT_FINE_W-1:0] head_reg;
  reg [STORE_W-1:0] body_reg[0:BODY_DEPTH-1];
  reg [BODY_PTR_W-1:0] body_read_reg;
  reg [BODY_PTR_W-1:0] body_write_reg;

  wire push = fifo_push && ready_reg;
  wire pop = head_valid_reg && m_head_ready;
  wire body_empty = (count_reg <= FIFO_ONE);
  wire head_free = !head_valid_reg || pop;
  wire head_load = head_free && (push || !body_empty);
  wire body_push = push && !(head_free && body_empty);
  wire body_pop = pop && !body_empty;

  // Next head in the entry layout
  wire [STORE_W-1:0] head_source = body_empty ? fifo_entry : body_reg[body_read_reg];
  wire head_run = head_source[STORE_RUN];
  reg [NBK_ENT_FINE_W-1:0] head_next;

  always @* begin
    head_next = {head_source, {NBK_ENT_PAYLOAD_LO{1'b0}}};
    if (head_run) begin
      head_next[STORE_RUN_COUNT_HI:STORE_RUN_COUNT_LO] = {NBK_RUN_COUNT_W{1'b0}};
      head_next[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO] =
          head_source[STORE_RUN_COUNT_HI-NBK_ENT_PAYLOAD_LO:STORE_RUN_COUNT_LO-NBK_ENT_PAYLOAD_LO];
    end
  end

  // Occupancy
  always @* begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg      <= {FIFO_COUNT_W{1'b0}};
      ready_reg      <= 1'b1;
      head_valid_reg <= 1'b0;
      body_read_reg  <= {BODY_PTR_W{1'b0}};
      body_write_reg <= {BODY_PTR_W{1'b0}};
    end else begin
      count_reg      <= count_next;
      ready_reg      <= (count_next != FIFO_FULL);
      head_valid_reg <= (count_next != {FIFO_COUNT_W{1'b0}});
      if (body_pop) begin
        body_read_reg <= (body_read_reg == BODY_LAST_SLOT) ? {BODY_PTR_W{1'b0}} :
            body_read_reg + 1'b1;
      end
      if (body_push) begin
        body_write_reg <= (body_write_reg == BODY_LAST_SLOT) ? {BODY_PTR_W{1'b0}} :
            body_write_reg + 1'b1;
      end
    end
  end

  // Storage, not reset. Every push writes the slot at the write pointer,
  // which is free when the entry goes to the head instead, so m_head_ready
  // stays off the slot enables.
  always @(posedge clk) begin
    if (push) begin
      body_reg[body_write_reg] <= fifo_entry;
    end
    if (head_load) begin
      head_reg <= head_next;
    end
  end

  assign fifo_ready   = ready_reg && !rst;
  assign fifo_count   = count_reg;
  assign m_head_valid = head_valid_reg;
  assign m_head_data  = head_reg;

  // Drop run
  reg run_open_reg;
  reg [STAMP_W-1:0] run_stamp_reg;
  reg [NBK_RUN_COUNT_W-1:0] run_count_reg;
  reg [NBK_RUN_SPAN_W-1:0] run_span_reg;

  wire run_write = run_open_reg && (fifo_count <= RUN_WRITE_LEVEL);
  wire item_drop = item_valid && (run_open_reg || !fifo_ready);
  wire run_join = item_valid && run_open_reg;

  // Span from the low stamp bits. Items join in stamp order, so the span is
  // short exactly when the high bits differ by the borrow out of the low ones.
  wire [NBK_RUN_SPAN_W:0] join_offset = {1'b0, item_stamp[NBK_RUN_SPAN_W-1:0]} -
      {1'b0, run_stamp_reg[NBK_RUN_SPAN_W-1:0]};
  wire join_borrow = join_offset[NBK_RUN_SPAN_W];
  wire [NBK_TIME_W-1:NBK_RUN_SPAN_W] run_high_at_item =
      run_stamp_reg[NBK_TIME_W-1:NBK_RUN_SPAN_W] +
      {{(NBK_TIME_W - NBK_RUN_SPAN_W - 1) {1'b0}}, join_borrow};
  wire span_clip = (item_stamp[STAMP_W-1:NBK_TIME_W] != run_stamp_reg[STAMP_W-1:NBK_TIME_W]) ||
      (item_stamp[NBK_TIME_W-1:NBK_RUN_SPAN_W] != run_high_at_item);
  wire count_clip = (run_count_reg == RUN_COUNT_MAX);

  reg [NBK_RUN_COUNT_W-1:0] run_count_now;
  reg [NBK_RUN_SPAN_W-1:0] run_span_now;

  always @* begin
    run_count_now = run_count_reg;
    run_span_now  = run_span_reg;
    if (run_join) begin
      if (!count_clip) begin
        run_count_now = run_count_reg + 1'b1;
      end
      run_span_now = span_clip ? RUN_SPAN_MAX : join_offset[NBK_RUN_SPAN_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      run_open_reg <= 1'b0;
    end else if (run_write) begin
      run_open_reg <= 1'b0;
    end else if (item_drop) begin
      run_open_reg <= 1'b1;
    end
  end

  // One saturation event per run
  reg  run_saturated_reg;
  wire run_clip = run_join && (count_clip || span_clip);

  always @(posedge clk) begin
    if (rst) begin
      run_saturated_reg <= 1'b0;
    end else if (run_write || !run_open_reg) begin
      run_saturated_reg <= 1'b0;
    end else if (run_clip) begin
      run_saturated_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (run_join) begin
      run_count_reg <= run_count_now;
      run_span_reg  <= run_span_now;
    end else if (item_drop) begin
      run_stamp_reg <= item_stamp;
      run_count_reg <= {{(NBK_RUN_COUNT_W - 1) {1'b0}}, 1'b1};
      run_span_reg  <= {NBK_RUN_SPAN_W{1'b0}};
    end
  end

  // FIFO write: the run (with an item joining it this cycle), else the item
  assign fifo_push = run_write || (item_valid && !item_drop);

  always @* begin
    fifo_entry = {STORE_W{1'b0}};
    if (run_write) begin
      fifo_entry[STORE_RUN]                       = 1'b1;
      fifo_entry[STORE_STAMP_LO+:STAMP_W]         = run_stamp_reg;
      fifo_entry[0+:NBK_RUN_SPAN_W]               = run_span_now;
      fifo_entry[NBK_RUN_SPAN_W+:NBK_RUN_COUNT_W] = run_count_now;
    end else begin
      fifo_entry[STORE_STAMP_LO+:STAMP_W]      = item_stamp;
      fifo_entry[STORE_NSAMP_LO+:NBK_SAMPLE_W] = item_samples;
      fifo_entry[0+:PAYLOAD_W]                 = item_payload;
      fifo_entry[STORE_Q_LO+:NBK_FINE_W]       = item_q;
      fifo_entry[STORE_FINE]                   = item_fine;
    end
  end

  // Events
  assign hit_event           = item_valid && !item_drop;
  assign drop_event          = item_drop;
  assign timeout_event       = abort;
  assign late_done_event     = late_done;
  assign run_saturated_event = run_clip && !run_saturated_reg;

  // Code density: own-edge hits stamped with fine time, counted at the start
  assign fine_event          = self_start && !cross_start && edge_fine;
  assign fine_event_q        = disc_q;

endmodule
