// Timing state of one port: the probed link delay, the age of each field group
// at its arrival edge, and the K-group requests to the port's transmitter. The
// delay is taken from a PROBE_REPLY only while our own probe is outstanding,
// so a reply to a probe we never sent cannot spoil it, and no new probe is
// sent before the last one is answered or has timed out.
module nbk_timing_port (
    clk,
    rst,
    kg_valid,
    kg_type,
    kg_value,
    kg_id,
    kg_arrival,
    kg_drift,
    kg_age,
    port_up,
    port_reset,
    port_drift,
    probe_commit_valid,
    probe_commit_time,
    probe_start,
    sync_forward,
    trig_forward,
    probe_all_forward,
    m_sync_valid,
    m_sync_ready,
    m_trig_req_valid,
    m_trig_req_ready,
    m_reply_valid,
    m_reply_ready,
    m_reply_arrival,
    m_reply_drift,
    m_probe_valid,
    m_probe_ready,
    m_probe_all_valid,
    m_probe_all_ready,
    port_delay,
    port_stale,
    drift_status
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer DELAY_STATUS_W = NBK_FIELD_VALUE_W + 2;

  input wire clk;
  input wire rst;

  // Receiver report
  input wire kg_valid;
  input wire [NBK_KGROUP_W-1:0] kg_type;
  input wire [NBK_FIELD_VALUE_W-1:0] kg_value;
  input wire [NBK_FIELD_ID_W-1:0] kg_id;
  input wire [NBK_RES_W-1:0] kg_arrival;
  input wire [NBK_DRIFT_W-1:0] kg_drift;
  output wire [NBK_FIELD_VALUE_W-1:0] kg_age;

  input wire port_up;
  input wire port_reset;
  input wire [NBK_DRIFT_W-1:0] port_drift;
  input wire probe_commit_valid;
  input wire [NBK_RES_W-1:0] probe_commit_time;

  // Requests from the timing unit
  input wire probe_start;
  input wire sync_forward;
  input wire trig_forward;
  input wire probe_all_forward;

  // Transmitter requests
  output wire m_sync_valid;
  input wire m_sync_ready;
  output wire m_trig_req_valid;
  input wire m_trig_req_ready;
  output wire m_reply_valid;
  input wire m_reply_ready;
  output wire [NBK_RES_W-1:0] m_reply_arrival;
  output wire [NBK_FIELD_ID_W-1:0] m_reply_drift;
  output wire m_probe_valid;
  input wire m_probe_ready;
  output wire m_probe_all_valid;
  input wire m_probe_all_ready;

  output wire [DELAY_STATUS_W-1:0] port_delay;
  output wire port_stale;
  output wire [NBK_DRIFT_W-1:0] drift_status;

  localparam integer VALUE_W = NBK_FIELD_VALUE_W;
  localparam integer AGE_SUM_W = VALUE_W + 2;
  localparam integer FAR_DRIFT_W = NBK_FIELD_ID_W;

  // A reply comes back well within this many cycles of the probe's commit
  // edge, even behind the SYNC, TRIG and flow-control traffic that outranks it.
  localparam integer PROBE_WAIT_CYCLES = 4096;
  localparam integer WAIT_W = $clog2(PROBE_WAIT_CYCLES);
  localparam integer WAIT_LAST = PROBE_WAIT_CYCLES - 1;
  localparam [WAIT_W-1:0] WAIT_LOAD = WAIT_LAST[WAIT_W-1:0];

  // A turnaround never reaches 2^15, so its top bit carries the replier's
  // stale flag
  localparam integer TURNAROUND_W = VALUE_W - 1;
  localparam [NBK_RES_W-1:0] STALE_FLAG = {1'b1, {(NBK_RES_W - 1) {1'b0}}};

  // Link delay
  reg signed [VALUE_W-1:0] delay_reg;
  reg asym_reg;
  reg delay_valid_reg;

  // Probe in flight
  reg [NBK_RES_W-1:0] commit_reg;
  reg [WAIT_W-1:0] wait_reg;
  reg outstanding_reg;

  // Reply arithmetic, two steps
  reg reply_step_reg;
  reg reply_keep_reg;
  reg reply_adopt_reg;
  reg [VALUE_W-1:0] reply_span_reg;
  reg [VALUE_W-1:0] reply_drift_reg;
  reg [NBK_DRIFT_W-1:0] reply_offset_reg;

  // Drift as the rest of the chip sees it is the picker's count plus this
  // offset, which a probe after a relock or reset sets
  reg [NBK_DRIFT_W-1:0] offset_reg;
  reg stale_reg;
  reg up_reg;

  // Requests
  reg sync_pending_reg;
  reg trig_pending_reg;
  reg reply_pending_reg;
  reg [NBK_RES_W-1:0] reply_arrival_reg;
  reg [FAR_DRIFT_W-1:0] reply_far_drift_reg;
  reg reply_stale_reg;
  reg probe_pending_reg;
  reg probe_all_pending_reg;

  wire is_probe = kg_valid && (kg_type == NBK_KGROUP_PROBE);
  wire is_reply = kg_valid && (kg_type == NBK_KGROUP_PROBE_REPLY) && outstanding_reg;
  wire [NBK_DRIFT_W-1:0] own_drift = kg_drift + offset_reg;

  // Age at the arrival edge, clamped to the 16-bit field
  wire signed [AGE_SUM_W-1:0] age_sum = $signed(
      {2'b00, kg_value}
  ) + $signed(
      {{(AGE_SUM_W - VALUE_W) {delay_reg[VALUE_W-1]}}, delay_reg}
  ) + $signed(
      {{(AGE_SUM_W - NBK_DRIFT_W) {own_drift[NBK_DRIFT_W-1]}}, own_drift}
  );

  assign kg_age = age_sum[AGE_SUM_W-1] ? {VALUE_W{1'b0}} :
                  age_sum[AGE_SUM_W-2] ? NBK_AGE_MAX : age_sum[VALUE_W-1:0];

  // Round trip less turnaround, and the two drift terms. Both ends' counts
  // share a zero only while neither has been stale since it was set, so a
  // stale end takes the other end's count as its own and a replier that is
  // stale leaves a good delay alone.
  wire [VALUE_W-1:0] turnaround = {1'b0, kg_value[TURNAROUND_W-1:0]};
  wire far_stale = kg_value[TURNAROUND_W];
  wire [VALUE_W-1:0] span_next = kg_arrival - commit_reg - turnaround;
  wire [VALUE_W-1:0] far_term = {{(VALUE_W - FAR_DRIFT_W) {kg_id[FAR_DRIFT_W-1]}}, kg_id};
  wire [VALUE_W-1:0] own_term = {{(VALUE_W - NBK_DRIFT_W) {own_drift[NBK_DRIFT_W-1]}}, own_drift};
  wire reply_keep = !stale_reg && far_stale && delay_valid_reg;
  wire reply_adopt = stale_reg && !far_stale;
  wire reply_self = far_stale && !reply_keep;
  wire [VALUE_W-1:0] drift_next = reply_adopt ? {far_term[VALUE_W-2:0], 1'b0} :
                                  reply_self  ? {own_term[VALUE_W-2:0], 1'b0} :
                                                far_term + own_term;
  wire [NBK_DRIFT_W-1:0] adopt_offset = far_term[NBK_DRIFT_W-1:0] - kg_drift;
  wire [VALUE_W-1:0] round_sum = reply_span_reg - reply_drift_reg;

  always @(posedge clk) begin
    if (rst) begin
      reply_step_reg   <= 1'b0;
      reply_keep_reg   <= 1'b0;
      reply_adopt_reg  <= 1'b0;
      reply_span_reg   <= {VALUE_W{1'b0}};
      reply_drift_reg  <= {VALUE_W{1'b0}};
      reply_offset_reg <= {NBK_DRIFT_W{1'b0}};
      delay_reg        <= {VALUE_W{1'b0}};
      asym_reg         <= 1'b0;
      delay_valid_reg  <= 1'b0;
    end else begin
      reply_step_reg <= is_reply;
      if (is_reply) begin
        reply_keep_reg   <= reply_keep;
        reply_adopt_reg  <= reply_adopt;
        reply_span_reg   <= span_next;
        reply_drift_reg  <= drift_next;
        reply_offset_reg <= adopt_offset;
      end

      if (reply_step_reg && !reply_keep_reg) begin
        delay_reg       <= $signed(round_sum) >>> 1;
        asym_reg        <= round_sum[0];
        delay_valid_reg <= 1'b1;
      end
    end
  end

  // Stale from the port going down until a reply is taken. The offset
  // goes with the picker's count, so a soft link reset clears it.
  always @(posedge clk) begin
    if (rst) begin
      up_reg     <= 1'b0;
      stale_reg  <= 1'b0;
      offset_reg <= {NBK_DRIFT_W{1'b0}};
    end else begin
      up_reg <= port_up;
      if (up_reg && !port_up) begin
        stale_reg <= 1'b1;
      end else if (reply_step_reg) begin
        stale_reg <= 1'b0;
      end

      if (port_reset) begin
        offset_reg <= {NBK_DRIFT_W{1'b0}};
      end else if (reply_step_reg && reply_adopt_reg) begin
        offset_reg <= reply_offset_reg;
      end
    end
  end

  // Outstanding probe
  always @(posedge clk) begin
    if (rst) begin
      commit_reg      <= {NBK_RES_W{1'b0}};
      wait_reg        <= {WAIT_W{1'b0}};
      outstanding_reg <= 1'b0;
    end else begin
      if (probe_commit_valid) begin
        commit_reg      <= probe_commit_time;
        wait_reg        <= WAIT_LOAD;
        outstanding_reg <= 1'b1;
      end else if (is_reply || !port_up || (wait_reg == {WAIT_W{1'b0}})) begin
        wait_reg        <= {WAIT_W{1'b0}};
        outstanding_reg <= 1'b0;
      end else begin
        wait_reg <= wait_reg - 1'b1;
      end
    end
  end

  // Transmitter requests, dropped while the port is down
  always @(posedge clk) begin
    if (rst) begin
      sync_pending_reg      <= 1'b0;
      trig_pending_reg      <= 1'b0;
      reply_pending_reg     <= 1'b0;
      reply_arrival_reg     <= {NBK_RES_W{1'b0}};
      reply_far_drift_reg   <= {FAR_DRIFT_W{1'b0}};
      reply_stale_reg       <= 1'b0;
      probe_pending_reg     <= 1'b0;
      probe_all_pending_reg <= 1'b0;
    end else begin
      sync_pending_reg <= port_up && (sync_forward || (sync_pending_reg && !m_sync_ready));
      trig_pending_reg <= port_up && (trig_forward || (trig_pending_reg && !m_trig_req_ready));
      reply_pending_reg <= port_up && (is_probe || (reply_pending_reg && !m_reply_ready));
      probe_pending_reg <= port_up &&
          (probe_start || (probe_pending_reg && !(m_probe_valid && m_probe_ready)));
      probe_all_pending_reg <= port_up &&
          (probe_all_forward || (probe_all_pending_reg && !m_probe_all_ready));

      if (is_probe) begin
        reply_arrival_reg   <= kg_arrival;
        reply_far_drift_reg <= own_drift[FAR_DRIFT_W-1:0];
        reply_stale_reg     <= stale_reg;
      end
    end
  end

  assign m_sync_valid      = sync_pending_reg;
  assign m_trig_req_valid  = trig_pending_reg;
  assign m_reply_valid     = reply_pending_reg;
  // Moving the arrival back by 2^15 sets the turnaround's top bit
  assign m_reply_arrival   = reply_stale_reg ? reply_arrival_reg - STALE_FLAG : reply_arrival_reg;
  assign m_reply_drift     = reply_far_drift_reg;
  assign m_probe_valid     = probe_pending_reg && !outstanding_reg;
  assign m_probe_all_valid = probe_all_pending_reg;

  assign port_delay        = {delay_valid_reg, asym_reg, delay_reg};
  assign port_stale        = stale_reg;
  assign drift_status      = port_drift + offset_reg;

endmodule
