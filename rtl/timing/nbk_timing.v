// Timing unit: tile time t, residence counter r, edge_time (t(n - 2) in cycle
// n), probes, SYNC and TRIG arrival, markers and the periodic and injection
// triggers. A SYNC reported by a receiver in cycle e, with arrival edge a and
// age = correction + delay + drift at a clamped to 0..FFFF, loads the tile time
// at edge L = e + 3 with t(L) = base + age + (r(L) - a) mod 2^16, where base is
// the sync_base input of cycle e, and the new epoch,
// sync_load, the sync marker and delta = t(L) - (t(L-1) + 1) all show from
// cycle L. The mode_fine input of cycle e goes into force as fine_active at
// the same edge, and every time copy carries the value in force beside it.
// A TRIG reported in cycle e leaves on m_trig in cycle x = e + 3 with
// T = t(x) - age - (r(x) - a) mod 2^16, in the time base of cycle x. A
// PROBE_REPLY reported in cycle e sets the port's delay from cycle e + 2 to
// (r(reply arrival) - r(probe commit) - turnaround - far drift - own drift at
// the reply arrival) >>> 1.
module nbk_timing (
    clk,
    rst,
    now,
    epoch,
    res_time,
    edge_time,
    edge_epoch,
    edge_fine,
    force_fire,
    force_time,
    force_epoch,
    force_fine,
    inject_fire,
    inject_time,
    inject_epoch,
    inject_fine,
    fine_active,
    m_tmark_valid,
    m_tmark_stamp,
    m_tmark_epoch,
    m_smark_valid,
    m_smark_delta,
    m_smark_seq,
    m_smark_epoch,
    sync_load,
    sync_delta,
    m_trig_valid,
    m_trig_id,
    m_trig_time,
    m_trig_age,
    port_delay,
    port_stale,
    drift_status,
    last_delta,
    sync_count_event,
    kg_valid,
    kg_type,
    kg_value,
    kg_id,
    kg_arrival,
    kg_drift,
    port_drift,
    port_up,
    port_reset,
    probe_commit_valid,
    probe_commit_time,
    failover_mask,
    command_mask,
    probe_request,
    probe_all_request,
    period,
    src_periodic,
    inj_time,
    src_inject,
    sync_base,
    mode_fine,
    m_sync_valid,
    m_sync_ready,
    m_sync_age,
    m_sync_arrival,
    m_sync_id,
    m_trig_req_valid,
    m_trig_req_ready,
    m_trig_req_age,
    m_trig_req_arrival,
    m_trig_req_id,
    m_reply_valid,
    m_reply_ready,
    m_reply_arrival,
    m_reply_drift,
    m_probe_valid,
    m_probe_ready,
    m_probe_all_valid,
    m_probe_all_ready
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer PORTS = NBK_NUM_PORTS;
  localparam integer TIME_W = NBK_TIME_W;
  localparam integer RES_W = NBK_RES_W;
  localparam integer EPOCH_W = NBK_EPOCH_W;
  localparam integer VALUE_W = NBK_FIELD_VALUE_W;
  localparam integer ID_W = NBK_FIELD_ID_W;
  localparam integer DELAY_STATUS_W = VALUE_W + 2;

  input wire clk;
  input wire rst;

  // Time
  output wire [TIME_W-1:0] now;
  output wire [EPOCH_W-1:0] epoch;
  output wire [RES_W-1:0] res_time;
  output wire [TIME_W-1:0] edge_time;
  output wire [EPOCH_W-1:0] edge_epoch;
  output wire edge_fine;

  // Periodic and injection triggers
  output wire force_fire;
  output wire [TIME_W-1:0] force_time;
  output wire [EPOCH_W-1:0] force_epoch;
  output wire force_fine;
  output wire inject_fire;
  output wire [TIME_W-1:0] inject_time;
  output wire [EPOCH_W-1:0] inject_epoch;
  output wire inject_fine;

  // MODE.fine in force
  output wire fine_active;

  // Markers
  output wire m_tmark_valid;
  output wire [TIME_W-1:0] m_tmark_stamp;
  output wire [EPOCH_W-1:0] m_tmark_epoch;
  output wire m_smark_valid;
  output wire [TIME_W-1:0] m_smark_delta;
  output wire [ID_W-1:0] m_smark_seq;
  output wire [EPOCH_W-1:0] m_smark_epoch;
  output wire sync_load;
  output wire [TIME_W-1:0] sync_delta;

  // New trigger to the matcher
  output wire m_trig_valid;
  output wire [NBK_TRIG_ID_W-1:0] m_trig_id;
  output wire [TIME_W-1:0] m_trig_time;
  output wire [VALUE_W-1:0] m_trig_age;

  // Status
  output wire [PORTS*DELAY_STATUS_W-1:0] port_delay;
  output wire [PORTS-1:0] port_stale;
  output wire [PORTS*NBK_DRIFT_W-1:0] drift_status;
  output wire [TIME_W-1:0] last_delta;
  output wire sync_count_event;

  // Receiver reports
  input wire [PORTS-1:0] kg_valid;
  input wire [PORTS*NBK_KGROUP_W-1:0] kg_type;
  input wire [PORTS*VALUE_W-1:0] kg_value;
  input wire [PORTS*ID_W-1:0] kg_id;
  input wire [PORTS*RES_W-1:0] kg_arrival;
  input wire [PORTS*NBK_DRIFT_W-1:0] kg_drift;
  input wire [PORTS*NBK_DRIFT_W-1:0] port_drift;
  input wire [PORTS-1:0] port_up;
  input wire [PORTS-1:0] port_reset;
  input wire [PORTS-1:0] probe_commit_valid;
  input wire [PORTS*RES_W-1:0] probe_commit_time;

  // Configuration
  input wire [PORTS-1:0] failover_mask;
  input wire [PORTS-1:0] command_mask;
  input wire [PORTS-1:0] probe_request;
  input wire probe_all_request;
  input wire [TIME_W-1:0] period;
  input wire src_periodic;
  input wire [TIME_W-1:0] inj_time;
  input wire src_inject;
  input wire [TIME_W-1:0] sync_base;
  input wire mode_fine;

  // Transmitter requests
  output wire [PORTS-1:0] m_sync_valid;
  input wire [PORTS-1:0] m_sync_ready;
  output wire [PORTS*VALUE_W-1:0] m_sync_age;
  output wire [PORTS*RES_W-1:0] m_sync_arrival;
  output wire [PORTS*ID_W-1:0] m_sync_id;
  output wire [PORTS-1:0] m_trig_req_valid;
  input wire [PORTS-1:0] m_trig_req_ready;
  output wire [PORTS*VALUE_W-1:0] m_trig_req_age;
  output wire [PORTS*RES_W-1:0] m_trig_req_arrival;
  output wire [PORTS*ID_W-1:0] m_trig_req_id;
  output wire [PORTS-1:0] m_reply_valid;
  input wire [PORTS-1:0] m_reply_ready;
  output wire [PORTS*RES_W-1:0] m_reply_arrival;
  output wire [PORTS*ID_W-1:0] m_reply_drift;
  output wire [PORTS-1:0] m_probe_valid;
  input wire [PORTS-1:0] m_probe_ready;
  output wire [PORTS-1:0] m_probe_all_valid;
  input wire [PORTS-1:0] m_probe_all_ready;

  // The filters register a group one cycle after its report, and the next
  // step works out the residence since arrival for the edge two cycles later,
  // where the load or the trigger time lands.
  localparam [RES_W-1:0] LAND_AHEAD = 2;
  localparam integer OFFSET_W = VALUE_W + 1;
  localparam integer BLOCK_LO = NBK_MARKER_SHIFT;
  localparam integer HOLDOFF_W = $clog2(NBK_PROBE_ALL_HOLDOFF);
  localparam integer HOLDOFF_LAST = NBK_PROBE_ALL_HOLDOFF - 1;
  localparam [HOLDOFF_W-1:0] HOLDOFF_LOAD = HOLDOFF_LAST[HOLDOFF_W-1:0];
  localparam [TIME_W-1:0] TIME_ONE = 1;

  // Counters
  reg     [       TIME_W-1:0] now_reg;
  reg     [       TIME_W-1:0] now_next;
  reg     [      EPOCH_W-1:0] epoch_reg;
  reg     [      EPOCH_W-1:0] epoch_next;
  reg     [        RES_W-1:0] res_reg;
  reg     [       TIME_W-1:0] edge_delay_reg;
  reg     [      EPOCH_W-1:0] edge_delay_epoch_reg;
  reg     [       TIME_W-1:0] edge_time_reg;
  reg     [      EPOCH_W-1:0] edge_epoch_reg;
  reg                         edge_delay_fine_reg;
  reg                         edge_fine_reg;

  // Sync load
  reg     [       TIME_W-1:0] base_reg;
  reg                         fine_base_reg;
  wire                        sync_accept;
  wire    [         ID_W-1:0] sync_seq;
  wire    [      VALUE_W-1:0] sync_age;
  wire    [        RES_W-1:0] sync_arrival;
  reg                         load_pending_reg;
  reg     [       TIME_W-1:0] load_value_reg;
  reg     [         ID_W-1:0] load_seq_reg;
  reg                         load_fine_reg;
  reg                         fine_active_reg;
  reg                         sync_load_reg;
  reg     [       TIME_W-1:0] delta_reg;
  reg     [         ID_W-1:0] smark_seq_reg;

  // Trigger time
  wire                        trig_accept;
  wire    [         ID_W-1:0] trig_id;
  wire    [      VALUE_W-1:0] trig_age;
  wire    [        RES_W-1:0] trig_arrival;
  reg                         trig_step_reg;
  reg     [     OFFSET_W-1:0] trig_offset_reg;
  reg     [       OFFSET_W:0] trig_offset_less_reg;
  reg     [         ID_W-1:0] trig_step_id_reg;
  reg     [      VALUE_W-1:0] trig_step_age_reg;
  reg                         trig_valid_reg;
  reg     [       TIME_W-1:0] trig_time_reg;
  reg     [         ID_W-1:0] trig_id_reg;
  reg     [      VALUE_W-1:0] trig_age_reg;

  // Markers, periodic and injection
  reg                         marker_reg;
  reg     [       TIME_W-1:0] period_count_reg;
  reg     [       TIME_W-1:0] period_count_next;
  reg                         force_reg;
  reg                         inject_reg;

  // PROBE_ALL
  reg     [    HOLDOFF_W-1:0] holdoff_reg;
  reg                         probe_all_accept_reg;

  // Per-port wiring
  wire    [PORTS*VALUE_W-1:0] kg_age;
  wire    [        PORTS-1:0] probe_start;
  wire    [        PORTS-1:0] sync_forward;
  wire    [        PORTS-1:0] trig_forward;
  wire    [        PORTS-1:0] probe_all_forward;
  reg     [        PORTS-1:0] probe_all_seen;
  integer                     p;

  genvar port;

  // Ports
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      nbk_timing_port u_port (
          .clk               (clk),
          .rst               (rst),
          .kg_valid          (kg_valid[port]),
          .kg_type           (kg_type[port*NBK_KGROUP_W+:NBK_KGROUP_W]),
          .kg_value          (kg_value[port*VALUE_W+:VALUE_W]),
          .kg_id             (kg_id[port*ID_W+:ID_W]),
          .kg_arrival        (kg_arrival[port*RES_W+:RES_W]),
          .kg_drift          (kg_drift[port*NBK_DRIFT_W+:NBK_DRIFT_W]),
          .kg_age            (kg_age[port*VALUE_W+:VALUE_W]),
          .port_up           (port_up[port]),
          .port_reset        (port_reset[port]),
          .port_drift        (port_drift[port*NBK_DRIFT_W+:NBK_DRIFT_W]),
          .probe_commit_valid(probe_commit_valid[port]),
          .probe_commit_time (probe_commit_time[port*RES_W+:RES_W]),
          .probe_start       (probe_start[port]),
          .sync_forward      (sync_forward[port]),
          .trig_forward      (trig_forward[port]),
          .probe_all_forward (probe_all_forward[port]),
          .m_sync_valid      (m_sync_valid[port]),
          .m_sync_ready      (m_sync_ready[port]),
          .m_trig_req_valid  (m_trig_req_valid[port]),
          .m_trig_req_ready  (m_trig_req_ready[port]),
          .m_reply_valid     (m_reply_valid[port]),
          .m_reply_ready     (m_reply_ready[port]),
          .m_reply_arrival   (m_reply_arrival[port*RES_W+:RES_W]),
          .m_reply_drift     (m_reply_drift[port*ID_W+:ID_W]),
          .m_probe_valid     (m_probe_valid[port]),
          .m_probe_ready     (m_probe_ready[port]),
          .m_probe_all_valid (m_probe_all_valid[port]),
          .m_probe_all_ready (m_probe_all_ready[port]),
          .port_delay        (port_delay[port*DELAY_STATUS_W+:DELAY_STATUS_W]),
          .port_stale        (port_stale[port]),
          .drift_status      (drift_status[port*NBK_DRIFT_W+:NBK_DRIFT_W])
      );

      // The forwarded copy of a SYNC or TRIG is the one last accepted, so
      // every port shares it.
      assign m_sync_age[port*VALUE_W+:VALUE_W]     = sync_age;
      assign m_sync_arrival[port*RES_W+:RES_W]     = sync_arrival;
      assign m_sync_id[port*ID_W+:ID_W]            = sync_seq;
      assign m_trig_req_age[port*VALUE_W+:VALUE_W] = trig_age;
      assign m_trig_req_arrival[port*RES_W+:RES_W] = trig_arrival;
      assign m_trig_req_id[port*ID_W+:ID_W]        = trig_id;
    end
  endgenerate

  // First copies
  nbk_timing_filter #(
      .KIND(NBK_KGROUP_SYNC)
  ) u_sync_filter (
      .clk           (clk),
      .rst           (rst),
      .kg_valid      (kg_valid),
      .kg_type       (kg_type),
      .kg_id         (kg_id),
      .kg_arrival    (kg_arrival),
      .kg_age        (kg_age),
      .failover_mask (failover_mask),
      .accept        (sync_accept),
      .accept_id     (sync_seq),
      .accept_age    (sync_age),
      .accept_arrival(sync_arrival)
  );

  nbk_timing_filter #(
      .KIND(NBK_KGROUP_TRIG)
  ) u_trig_filter (
      .clk           (clk),
      .rst           (rst),
      .kg_valid      (kg_valid),
      .kg_type       (kg_type),
      .kg_id         (kg_id),
      .kg_arrival    (kg_arrival),
      .kg_age        (kg_age),
      .failover_mask (failover_mask),
      .accept        (trig_accept),
      .accept_id     (trig_id),
      .accept_age    (trig_age),
      .accept_arrival(trig_arrival)
  );

  assign sync_forward = {PORTS{sync_accept}} & command_mask;
  assign trig_forward = {PORTS{trig_accept}} & command_mask;

  // Tile time and epoch
  always @* begin
    if (load_pending_reg) begin
      now_next   = load_value_reg;
      epoch_next = epoch_reg + 1'b1;
    end else begin
      now_next   = now_reg + TIME_ONE;
      epoch_next = epoch_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      now_reg              <= {TIME_W{1'b0}};
      epoch_reg            <= {EPOCH_W{1'b0}};
      res_reg              <= {RES_W{1'b0}};
      edge_delay_reg       <= {TIME_W{1'b0}};
      edge_delay_epoch_reg <= {EPOCH_W{1'b0}};
      edge_time_reg        <= {TIME_W{1'b0}};
      edge_epoch_reg       <= {EPOCH_W{1'b0}};
      fine_active_reg      <= 1'b0;
      edge_delay_fine_reg  <= 1'b0;
      edge_fine_reg        <= 1'b0;
    end else begin
      now_reg              <= now_next;
      epoch_reg            <= epoch_next;
      res_reg              <= res_reg + 1'b1;
      edge_delay_reg       <= now_reg;
      edge_delay_epoch_reg <= epoch_reg;
      edge_time_reg        <= edge_delay_reg;
      edge_epoch_reg       <= edge_delay_epoch_reg;
      if (load_pending_reg) begin
        fine_active_reg <= load_fine_reg;
      end
      edge_delay_fine_reg <= fine_active_reg;
      edge_fine_reg       <= edge_delay_fine_reg;
    end
  end

  // Sync load value, then the jump. SYNC_BASE and MODE.fine are registered
  // here, away from the configuration unit, and SYNC_BASE is added in the
  // same step as the age.
  wire [RES_W-1:0] sync_elapsed = res_reg + LAND_AHEAD - sync_arrival;
  wire [  TIME_W-1:0] sync_land =
      base_reg + {{(TIME_W - VALUE_W) {1'b0}}, sync_age} +
      {{(TIME_W - RES_W) {1'b0}}, sync_elapsed};

  always @(posedge clk) begin
    if (rst) begin
      base_reg      <= {TIME_W{1'b0}};
      fine_base_reg <= 1'b0;
    end else begin
      base_reg      <= sync_base;
      fine_base_reg <= mode_fine;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      load_pending_reg <= 1'b0;
      load_value_reg   <= {TIME_W{1'b0}};
      load_seq_reg     <= {ID_W{1'b0}};
      load_fine_reg    <= 1'b0;
      sync_load_reg    <= 1'b0;
      delta_reg        <= {TIME_W{1'b0}};
      smark_seq_reg    <= {ID_W{1'b0}};
    end else begin
      load_pending_reg <= sync_accept;
      if (sync_accept) begin
        load_value_reg <= sync_land;
        load_seq_reg   <= sync_seq;
        load_fine_reg  <= fine_base_reg;
      end

      sync_load_reg <= load_pending_reg;
      if (load_pending_reg) begin
        delta_reg     <= load_value_reg + ~now_reg;
        smark_seq_reg <= load_seq_reg;
      end
    end
  end

  // Trigger time, taken from the counter's next value so that a sync landing
  // at the same edge is already applied. The load and count cases are
  // subtracted separately and chosen after, to keep the load select out of
  // the 32-bit subtraction. The count side takes offset - 1 from now, not
  // offset from now + 1, so the two share no operand and synthesis does not
  // merge them back.
  wire [RES_W-1:0] trig_elapsed = res_reg + LAND_AHEAD - trig_arrival;
  wire [TIME_W-1:0] trig_on_load = load_value_reg - {{(TIME_W - OFFSET_W) {1'b0}}, trig_offset_reg};
  wire [TIME_W-1:0] trig_on_count =
      now_reg - {{(TIME_W - OFFSET_W - 1) {trig_offset_less_reg[OFFSET_W]}}, trig_offset_less_reg};

  always @(posedge clk) begin
    if (rst) begin
      trig_step_reg        <= 1'b0;
      trig_offset_reg      <= {OFFSET_W{1'b0}};
      trig_offset_less_reg <= {(OFFSET_W + 1) {1'b0}};
      trig_step_id_reg     <= {ID_W{1'b0}};
      trig_step_age_reg    <= {VALUE_W{1'b0}};
      trig_valid_reg       <= 1'b0;
      trig_time_reg        <= {TIME_W{1'b0}};
      trig_id_reg          <= {ID_W{1'b0}};
      trig_age_reg         <= {VALUE_W{1'b0}};
    end else begin
      trig_step_reg <= trig_accept;
      if (trig_accept) begin
        trig_offset_reg      <= {1'b0, trig_age} + {1'b0, trig_elapsed};
        trig_offset_less_reg <= {2'b00, trig_age} + {2'b00, trig_elapsed} - 1'b1;
        trig_step_id_reg     <= trig_id;
        trig_step_age_reg    <= trig_age;
      end

      trig_valid_reg <= trig_step_reg;
      if (trig_step_reg) begin
        trig_time_reg <= load_pending_reg ? trig_on_load : trig_on_count;
        trig_id_reg   <= trig_step_id_reg;
        trig_age_reg  <= trig_step_age_reg;
      end
    end
  end

  // Time markers, periodic and injection triggers, all for the next cycle
  wire [TIME_W-1:0] period_mask = period - TIME_ONE;
  wire period_power_of_two = (period & period_mask) == {TIME_W{1'b0}};
  wire marker_next = (now_next[BLOCK_LO-1:0] == {BLOCK_LO{1'b0}}) ||
      (load_pending_reg && (load_value_reg[TIME_W-1:BLOCK_LO] != now_reg[TIME_W-1:BLOCK_LO]));

  // A power-of-two firing also empties the counter, so a later value that is
  // not a power of two counts from the last firing of either kind.
  wire period_aligned_due = period_power_of_two && ((now_next & period_mask) == {TIME_W{1'b0}});

  always @* begin
    if (load_pending_reg) begin
      period_count_next = period;
    end else if (period_aligned_due) begin
      period_count_next = {TIME_W{1'b0}};
    end else if (period_count_reg == {TIME_W{1'b0}}) begin
      period_count_next = period_mask;
    end else begin
      period_count_next = period_count_reg - TIME_ONE;
    end
  end

  wire period_due = period_power_of_two ? period_aligned_due :
                                          (period_count_next == {TIME_W{1'b0}});

  // The marker flop resets to 1 so that tile time 0 gets its marker in the
  // first cycle after reset.
  always @(posedge clk) begin
    if (rst) begin
      marker_reg       <= 1'b1;
      period_count_reg <= {TIME_W{1'b0}};
      force_reg        <= 1'b0;
      inject_reg       <= 1'b0;
    end else begin
      marker_reg       <= marker_next;
      period_count_reg <= period_count_next;
      force_reg        <= src_periodic && period_due;
      inject_reg       <= src_inject && (now_next == inj_time);
    end
  end

  // PROBE_ALL acceptance and hold-off
  always @* begin
    for (p = 0; p < PORTS; p = p + 1) begin
      probe_all_seen[p] = kg_valid[p] && failover_mask[p] &&
          (kg_type[p*NBK_KGROUP_W+:NBK_KGROUP_W] == NBK_KGROUP_PROBE_ALL);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      holdoff_reg          <= {HOLDOFF_W{1'b0}};
      probe_all_accept_reg <= 1'b0;
    end else begin
      probe_all_accept_reg <= 1'b0;
      if (|probe_all_seen && (holdoff_reg == {HOLDOFF_W{1'b0}})) begin
        probe_all_accept_reg <= 1'b1;
        holdoff_reg          <= HOLDOFF_LOAD;
      end else if (holdoff_reg != {HOLDOFF_W{1'b0}}) begin
        holdoff_reg <= holdoff_reg - 1'b1;
      end
    end
  end

  assign probe_start       = probe_request | ({PORTS{probe_all_accept_reg}} & failover_mask);
  assign probe_all_forward = {PORTS{probe_all_accept_reg || probe_all_request}} & command_mask;

  // Outputs
  assign now               = now_reg;
  assign epoch             = epoch_reg;
  assign res_time          = res_reg;
  assign edge_time         = edge_time_reg;
  assign edge_epoch        = edge_epoch_reg;
  assign edge_fine         = edge_fine_reg;
  assign fine_active       = fine_active_reg;

  assign force_fire        = force_reg;
  assign force_time        = now_reg;
  assign force_epoch       = epoch_reg;
  assign force_fine        = fine_active_reg;
  assign inject_fire       = inject_reg;
  assign inject_time       = now_reg;
  assign inject_epoch      = epoch_reg;
  assign inject_fine       = fine_active_reg;

  assign m_tmark_valid     = marker_reg && !rst;
  assign m_tmark_stamp     = {now_reg[TIME_W-1:BLOCK_LO], {BLOCK_LO{1'b0}}};
  assign m_tmark_epoch     = epoch_reg;
  assign m_smark_valid     = sync_load_reg;
  assign m_smark_delta     = delta_reg;
  assign m_smark_seq       = smark_seq_reg;
  assign m_smark_epoch     = epoch_reg;
  assign sync_load         = sync_load_reg;
  assign sync_delta        = delta_reg;

  assign m_trig_valid      = trig_valid_reg;
  assign m_trig_id         = trig_id_reg;
  assign m_trig_time       = trig_time_reg;
  assign m_trig_age        = trig_age_reg;

  assign last_delta        = delta_reg;
  assign sync_count_event  = sync_load_reg;

endmodule
