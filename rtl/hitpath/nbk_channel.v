// Channel controller: turns a discriminator edge, a cross, periodic or
// injection trigger into one FIFO entry holding up to four ADC codes. A hit
// sequence runs its conversions back to back and ends early at the conversion
// timeout or at the deadline, so every entry is in the FIFO within
// HORIZON - 1 ticks of its stamp. Hits that find the FIFO full are folded into
// a drop run, which is written once two entries are free and ordered by its
// first stamp.
module nbk_channel (
    clk,
    rst,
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
    now,
    edge_time,
    edge_epoch,
    cross_fire,
    cross_time,
    cross_epoch,
    force_fire,
    force_time,
    force_epoch,
    inject_fire,
    inject_time,
    inject_epoch,
    inject_code,
    edge_seen,
    m_head_valid,
    m_head_ready,
    m_head_data,
    hit_event,
    drop_event,
    timeout_event,
    late_done_event,
    run_saturated_event
);

  // Channel number, read by the bound checker only
  // verilator lint_off UNUSEDPARAM
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-parameter"
  parameter integer CHANNEL = 0;
`pragma diagnostic pop

  // Most shared constants go unused here
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst;

  // Front end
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

  // Time
  input wire [NBK_TIME_W-1:0] now;
  input wire [NBK_TIME_W-1:0] edge_time;
  input wire [NBK_EPOCH_W-1:0] edge_epoch;

  // Other trigger sources
  input wire cross_fire;
  input wire [NBK_TIME_W-1:0] cross_time;
  input wire [NBK_EPOCH_W-1:0] cross_epoch;
  input wire force_fire;
  input wire [NBK_TIME_W-1:0] force_time;
  input wire [NBK_EPOCH_W-1:0] force_epoch;
  input wire inject_fire;
  input wire [NBK_TIME_W-1:0] inject_time;
  input wire [NBK_EPOCH_W-1:0] inject_epoch;
  input wire [NBK_CODE_W-1:0] inject_code;

  output wire edge_seen;

  // FIFO head to the merge
  output wire m_head_valid;
  input wire m_head_ready;
  output wire [NBK_ENT_W-1:0] m_head_data;

  // Counter events
  output wire hit_event;
  output wire drop_event;
  output wire timeout_event;
  output wire late_done_event;
  output wire run_saturated_event;

  // Tile age of the stamp in the cycle a sequence is started
  localparam integer SELF_AGE = NBK_SYNC_STAGES;
  localparam integer CROSS_AGE = NBK_SYNC_STAGES + 1;

  // The deadline is the cycle whose tile time is stamp + HORIZON - 3, counted
  // here from the adc_start cycle, one after the start decision.
  localparam integer DEADLINE_BEFORE_HORIZON = 3;
  localparam integer DEADLINE_OFFSET = DEADLINE_BEFORE_HORIZON + 1;
  localparam [NBK_TIME_W:0] DEADLINE_MARGIN = {1'b0, DEADLINE_OFFSET[NBK_TIME_W-1:0]};

  localparam integer FIFO_COUNT_W = $clog2(NBK_CHANNEL_FIFO_DEPTH + 1);
  localparam integer RUN_WRITE_COUNT = NBK_CHANNEL_FIFO_DEPTH - 2;
  localparam [FIFO_COUNT_W-1:0] RUN_WRITE_LEVEL = RUN_WRITE_COUNT[FIFO_COUNT_W-1:0];
  localparam integer PAYLOAD_W = NBK_ENT_PAYLOAD_HI - NBK_ENT_PAYLOAD_LO + 1;
  localparam [NBK_RUN_COUNT_W-1:0] RUN_COUNT_MAX = {NBK_RUN_COUNT_W{1'b1}};
  localparam [NBK_RUN_SPAN_W-1:0] RUN_SPAN_MAX = {NBK_RUN_SPAN_W{1'b1}};
  localparam [1:0] INJECT_RIPE_AGE = 2'd1;
  localparam integer DEADLINE_W = NBK_H_W;
  localparam integer SAMPLE_COUNT_W = NBK_SAMPLE_W + 1;

  // Wrap-aware stamp order with the epoch first: a is newer than b
  function automatic newer_than;
    input [NBK_TIME_W-1:0] stamp_a;
    input [NBK_EPOCH_W-1:0] epoch_a;
    input [NBK_TIME_W-1:0] stamp_b;
    input [NBK_EPOCH_W-1:0] epoch_b;
    reg [NBK_TIME_W-1:0] difference;
    begin
      difference = stamp_b - stamp_a;
      if (epoch_a == epoch_b) begin
        newer_than = difference[NBK_TIME_W-1];
      end else begin
        newer_than = (epoch_a == epoch_b + 1'b1);
      end
    end
  endfunction

  // Discriminator edge
  wire disc_sync;
  reg  disc_prev_reg;

  nbk_sync_2ff #(
      .WIDTH(1)
  ) disc_sync_2ff (
      .clk     (clk),
      .async_in(disc),
      .sync_out(disc_sync)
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

  // Sequence state
  reg                       busy_reg;
  reg                       adc_start_reg;
  reg  [               7:0] conv_count_reg;
  reg  [    DEADLINE_W-1:0] deadline_reg;
  reg  [               7:0] holdoff_reg;
  reg  [    NBK_TIME_W-1:0] seq_stamp_reg;
  reg  [   NBK_EPOCH_W-1:0] seq_epoch_reg;
  reg  [  NBK_SAMPLE_W-1:0] seq_last_reg;
  reg  [SAMPLE_COUNT_W-1:0] seq_taken_reg;
  reg  [     PAYLOAD_W-1:0] seq_codes_reg;

  wire                      idle = !busy_reg && (holdoff_reg == 8'd0);

  // Start decision, oldest stamp first when sources coincide
  wire                      cross_start = idle && enable && src_cross && cross_fire;
  wire                      self_start = idle && enable && src_self && disc_rise;
  wire                      force_start = idle && enable && src_periodic && force_fire;
  wire                      start = cross_start || self_start || force_start;

  reg  [    NBK_TIME_W-1:0] start_stamp;
  reg  [   NBK_EPOCH_W-1:0] start_epoch;
  reg  [    NBK_TIME_W-1:0] start_age;
  wire [    NBK_TIME_W-1:0] force_age = now - force_time;

  always @* begin
    if (cross_start) begin
      start_stamp = cross_time;
      start_epoch = cross_epoch;
      start_age   = CROSS_AGE;
    end else if (self_start) begin
      start_stamp = edge_time;
      start_epoch = edge_epoch;
      start_age   = SELF_AGE;
    end else begin
      start_stamp = force_time;
      start_epoch = force_epoch;
      start_age   = force_age;
    end
  end

  // Cycles from adc_start to the deadline cycle, 0 when it has already passed
  wire [NBK_TIME_W:0] deadline_span = {{(NBK_TIME_W + 1 - NBK_H_W) {1'b0}}, horizon} -
      {1'b0, start_age} - DEADLINE_MARGIN;
  wire [DEADLINE_W-1:0] start_deadline = deadline_span[NBK_TIME_W] ? {DEADLINE_W{1'b0}} :
      deadline_span[DEADLINE_W-1:0];

  // Conversion outcome this cycle
  wire converting = busy_reg && !adc_start_reg;
  wire sample_done = converting && adc_done;
  wire late_done = adc_done && !sample_done;
  wire abort = busy_reg && !sample_done &&
      ((conv_count_reg >= conv_timeout) || (deadline_reg == {DEADLINE_W{1'b0}}));
  wire last_sample = sample_done && (seq_taken_reg[NBK_SAMPLE_W-1:0] == seq_last_reg);
  wire seq_end = last_sample || abort;

  wire [SAMPLE_COUNT_W-1:0] taken_now = seq_taken_reg + {{(SAMPLE_COUNT_W - 1) {1'b0}}, sample_done};
  reg [PAYLOAD_W-1:0] codes_now;

  always @* begin
    codes_now = seq_codes_reg;
    if (sample_done) begin
      case (seq_taken_reg[1:0])
        2'd0:    codes_now[0*NBK_CODE_W+:NBK_CODE_W] = adc_code;
        2'd1:    codes_now[1*NBK_CODE_W+:NBK_CODE_W] = adc_code;
        2'd2:    codes_now[2*NBK_CODE_W+:NBK_CODE_W] = adc_code;
        default: codes_now[3*NBK_CODE_W+:NBK_CODE_W] = adc_code;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg       <= 1'b0;
      adc_start_reg  <= 1'b0;
      conv_count_reg <= 8'd0;
      deadline_reg   <= {DEADLINE_W{1'b0}};
      holdoff_reg    <= 8'd0;
      seq_stamp_reg  <= {NBK_TIME_W{1'b0}};
      seq_epoch_reg  <= {NBK_EPOCH_W{1'b0}};
      seq_last_reg   <= {NBK_SAMPLE_W{1'b0}};
      seq_taken_reg  <= {SAMPLE_COUNT_W{1'b0}};
      seq_codes_reg  <= {PAYLOAD_W{1'b0}};
    end else begin
      adc_start_reg <= 1'b0;

      if (holdoff_reg != 8'd0) begin
        holdoff_reg <= holdoff_reg - 8'd1;
      end

      if (start) begin
        busy_reg       <= 1'b1;
        adc_start_reg  <= 1'b1;
        conv_count_reg <= 8'd0;
        deadline_reg   <= start_deadline;
        seq_stamp_reg  <= start_stamp;
        seq_epoch_reg  <= start_epoch;
        seq_last_reg   <= samples;
        seq_taken_reg  <= {SAMPLE_COUNT_W{1'b0}};
        seq_codes_reg  <= {PAYLOAD_W{1'b0}};
      end else if (busy_reg) begin
        if (deadline_reg != {DEADLINE_W{1'b0}}) begin
          deadline_reg <= deadline_reg - 1'b1;
        end
        if (conv_count_reg != 8'hFF) begin
          conv_count_reg <= conv_count_reg + 8'd1;
        end
        seq_taken_reg <= taken_now;
        seq_codes_reg <= codes_now;

        if (seq_end) begin
          busy_reg    <= 1'b0;
          holdoff_reg <= holdoff;
        end else if (sample_done) begin
          adc_start_reg  <= 1'b1;
          conv_count_reg <= 8'd0;
        end
      end
    end
  end

  assign adc_start = adc_start_reg;

  wire hit_complete = seq_end && (taken_now != {SAMPLE_COUNT_W{1'b0}});

  // Injection waits until every sequence with an older or equal stamp has
  // written its entry. Such a sequence has started by the second cycle after
  // inject_fire (cross trigger of the cycle before), and a sequence with a
  // newer stamp cannot complete before that cycle's write.
  reg inject_pending_reg;
  reg [1:0] inject_age_reg;
  reg [NBK_TIME_W-1:0] inject_stamp_reg;
  reg [NBK_EPOCH_W-1:0] inject_epoch_reg;
  reg [NBK_CODE_W-1:0] inject_code_reg;

  wire busy_older = busy_reg && !newer_than(
      seq_stamp_reg, seq_epoch_reg, inject_stamp_reg, inject_epoch_reg
  );
  wire start_older = start && !newer_than(
      start_stamp, start_epoch, inject_stamp_reg, inject_epoch_reg
  );
  wire inject_go = inject_pending_reg && (inject_age_reg >= INJECT_RIPE_AGE) &&
      !busy_older && !start_older && !hit_complete;

  always @(posedge clk) begin
    if (rst) begin
      inject_pending_reg <= 1'b0;
      inject_age_reg     <= 2'd0;
      inject_stamp_reg   <= {NBK_TIME_W{1'b0}};
      inject_epoch_reg   <= {NBK_EPOCH_W{1'b0}};
      inject_code_reg    <= {NBK_CODE_W{1'b0}};
    end else begin
      if (inject_fire && inject_enable) begin
        inject_pending_reg <= 1'b1;
        inject_age_reg     <= 2'd0;
        inject_stamp_reg   <= inject_time;
        inject_epoch_reg   <= inject_epoch;
        inject_code_reg    <= inject_code;
      end else if (inject_go) begin
        inject_pending_reg <= 1'b0;
      end else if (inject_pending_reg && (inject_age_reg != 2'd3)) begin
        inject_age_reg <= inject_age_reg + 2'd1;
      end
    end
  end

  // Completed item: a hit or an injection, never both in one cycle
  wire                   item_valid = hit_complete || inject_go;
  wire [ NBK_TIME_W-1:0] item_stamp = hit_complete ? seq_stamp_reg : inject_stamp_reg;
  wire [NBK_EPOCH_W-1:0] item_epoch = hit_complete ? seq_epoch_reg : inject_epoch_reg;

  reg  [  NBK_ENT_W-1:0] item_entry;

  always @* begin
    item_entry                                    = {NBK_ENT_W{1'b0}};
    item_entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO] = item_epoch;
    item_entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO] = item_stamp;
    if (hit_complete) begin
      item_entry[NBK_ENT_NSAMP_HI:NBK_ENT_NSAMP_LO]     = taken_now[1:0] - 2'd1;
      item_entry[NBK_ENT_PAYLOAD_HI:NBK_ENT_PAYLOAD_LO] = codes_now;
    end else begin
      item_entry[NBK_ENT_PAYLOAD_LO+:NBK_CODE_W] = inject_code_reg;
    end
  end

  // FIFO
  wire                    fifo_ready;
  wire [FIFO_COUNT_W-1:0] fifo_count;
  reg                     fifo_push;
  reg  [   NBK_ENT_W-1:0] fifo_entry;

  nbk_fifo #(
      .WIDTH(NBK_ENT_W),
      .DEPTH(NBK_CHANNEL_FIFO_DEPTH)
  ) entry_fifo (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(fifo_push),
      .s_ready(fifo_ready),
      .s_data (fifo_entry),
      .m_valid(m_head_valid),
      .m_ready(m_head_ready),
      .m_data (m_head_data),
      .count  (fifo_count)
  );

  // Drop run
  reg run_open_reg;
  reg [NBK_TIME_W-1:0] run_stamp_reg;
  reg [NBK_EPOCH_W-1:0] run_epoch_reg;
  reg [NBK_RUN_COUNT_W-1:0] run_count_reg;
  reg [NBK_RUN_SPAN_W-1:0] run_span_reg;

  wire run_write = run_open_reg && (fifo_count <= RUN_WRITE_LEVEL);
  wire item_drop = item_valid && (run_open_reg || !fifo_ready);
  wire run_join = item_valid && run_open_reg;

  wire [NBK_TIME_W-1:0] join_offset = item_stamp - run_stamp_reg;
  wire span_clip = (item_epoch != run_epoch_reg) ||
      (join_offset[NBK_TIME_W-1:NBK_RUN_SPAN_W] != {(NBK_TIME_W - NBK_RUN_SPAN_W) {1'b0}});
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

  reg [NBK_ENT_W-1:0] run_entry;

  always @* begin
    run_entry                                     = {NBK_ENT_W{1'b0}};
    run_entry[NBK_ENT_RUN]                        = 1'b1;
    run_entry[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO]  = run_epoch_reg;
    run_entry[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO]  = run_stamp_reg;
    run_entry[NBK_ENT_PAYLOAD_LO+:NBK_RUN_SPAN_W] = run_span_now;
    run_entry[NBK_ENT_COUNT_HI:NBK_ENT_COUNT_LO]  = run_count_now;
  end

  // FIFO write: the run (with a hit joining it this cycle), else the item
  always @* begin
    fifo_push  = 1'b0;
    fifo_entry = item_entry;
    if (run_write) begin
      fifo_push  = 1'b1;
      fifo_entry = run_entry;
    end else if (item_valid && !item_drop) begin
      fifo_push = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      run_open_reg  <= 1'b0;
      run_stamp_reg <= {NBK_TIME_W{1'b0}};
      run_epoch_reg <= {NBK_EPOCH_W{1'b0}};
      run_count_reg <= {NBK_RUN_COUNT_W{1'b0}};
      run_span_reg  <= {NBK_RUN_SPAN_W{1'b0}};
    end else if (run_write) begin
      run_open_reg <= 1'b0;
    end else if (run_join) begin
      run_count_reg <= run_count_now;
      run_span_reg  <= run_span_now;
    end else if (item_drop) begin
      run_open_reg  <= 1'b1;
      run_stamp_reg <= item_stamp;
      run_epoch_reg <= item_epoch;
      run_count_reg <= {{(NBK_RUN_COUNT_W - 1) {1'b0}}, 1'b1};
      run_span_reg  <= {NBK_RUN_SPAN_W{1'b0}};
    end
  end

  // Events
  assign hit_event           = item_valid && !item_drop;
  assign drop_event          = item_drop;
  assign timeout_event       = abort;
  assign late_done_event     = late_done;
  assign run_saturated_event = run_join && (count_clip || span_clip);

endmodule
