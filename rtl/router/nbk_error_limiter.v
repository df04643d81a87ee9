// Per-class error counting and report limit
//
// Every class counts its events since its last report (saturating) and keeps
// the source of the first one. A class with events may report once
// NBK_ERR_HOLDOFF_CYCLES have passed since its last report and either the
// packet builder has sent EVENT_HOLDOFF event packets since then or has no
// event packet waiting. The lowest such class is offered, and it is taken in
// the cycle it leaves the packet builder. FAILOVER is held by neither rule.
module nbk_error_limiter (
    input wire clk,
    input wire rst,

    input wire [ 15:0] err_valid,
    input wire [ 95:0] err_source,
    input wire [111:0] err_count,

    input wire event_sent,
    input wire event_waiting,

    output reg         m_report_valid,
    input  wire        m_report_ready,
    output reg  [ 3:0] m_report_class,
    output reg  [ 5:0] m_report_source,
    output reg  [15:0] m_report_count
);

  `include "nbk_defs.vh"

  // Event packets a class lets pass between two of its reports while events
  // are backed up
  localparam integer EVENT_HOLDOFF = 32;

  localparam integer CLASSES = NBK_NUM_ERR_CLASSES;
  localparam integer TIMER_W = $clog2(NBK_ERR_HOLDOFF_CYCLES);
  localparam integer SENT_W = $clog2(EVENT_HOLDOFF) + 1;
  localparam integer EVENT_W = NBK_ERR_EVENT_W;
  localparam integer HOLDOFF_LAST = NBK_ERR_HOLDOFF_CYCLES - 1;
  localparam [TIMER_W-1:0] TIMER_START = HOLDOFF_LAST[TIMER_W-1:0];
  localparam [SENT_W-1:0] SENT_DONE = EVENT_HOLDOFF[SENT_W-1:0];
  localparam [NBK_ERR_COUNT_W-1:0] COUNT_MAX = {NBK_ERR_COUNT_W{1'b1}};

  reg [ NBK_ERR_COUNT_W-1:0] count_reg  [0:CLASSES-1];
  reg [NBK_ERR_SOURCE_W-1:0] source_reg [0:CLASSES-1];
  reg [         TIMER_W-1:0] timer_reg  [0:CLASSES-1];
  reg [          SENT_W-1:0] sent_reg   [0:CLASSES-1];
  reg [ NBK_ERR_COUNT_W-1:0] count_next [0:CLASSES-1];
  reg [NBK_ERR_SOURCE_W-1:0] source_next[0:CLASSES-1];
  reg [         CLASSES-1:0] eligible;
  reg [ NBK_ERR_COUNT_W-1:0] base_count;
  reg [   NBK_ERR_COUNT_W:0] sum;

  // Classes allowed to report
  always @* begin : eligible_classes
    integer class_index;
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      eligible[class_index] = (count_reg[class_index] != {NBK_ERR_COUNT_W{1'b0}}) &&
          ((class_index[NBK_ERR_CLASS_W-1:0] == NBK_ERR_FAILOVER) ||
           ((timer_reg[class_index] == {TIMER_W{1'b0}}) &&
            ((sent_reg[class_index] == SENT_DONE) || !event_waiting)));
    end
  end

  // Lowest eligible class
  always @* begin : report_pick
    integer class_index;
    m_report_valid  = 1'b0;
    m_report_class  = {NBK_ERR_CLASS_W{1'b0}};
    m_report_source = source_reg[0];
    m_report_count  = count_reg[0];
    for (class_index = CLASSES - 1; class_index >= 0; class_index = class_index - 1) begin
      if (eligible[class_index]) begin
        m_report_valid  = 1'b1;
        m_report_class  = class_index[NBK_ERR_CLASS_W-1:0];
        m_report_source = source_reg[class_index];
        m_report_count  = count_reg[class_index];
      end
    end
  end

  wire taken = m_report_valid && m_report_ready;

  // New events on top of what is left after a report
  always @* begin : class_updates
    integer class_index;
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      base_count = (taken && (m_report_class == class_index[NBK_ERR_CLASS_W-1:0])) ?
          {NBK_ERR_COUNT_W{1'b0}} : count_reg[class_index];
      sum = {1'b0, base_count};
      source_next[class_index] = source_reg[class_index];
      if (err_valid[class_index]) begin
        sum = sum + {{(NBK_ERR_COUNT_W + 1 - EVENT_W) {1'b0}}, err_count[class_index*EVENT_W+:EVENT_W]};
        if (base_count == {NBK_ERR_COUNT_W{1'b0}}) begin
          source_next[class_index] = err_source[class_index*NBK_ERR_SOURCE_W+:NBK_ERR_SOURCE_W];
        end
      end
      count_next[class_index] = sum[NBK_ERR_COUNT_W] ? COUNT_MAX : sum[NBK_ERR_COUNT_W-1:0];
    end
  end

  // Both hold-offs start at the report and count as run out after reset
  always @(posedge clk) begin : class_registers
    integer class_index;
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      if (rst) begin
        count_reg[class_index]  <= {NBK_ERR_COUNT_W{1'b0}};
        source_reg[class_index] <= {NBK_ERR_SOURCE_W{1'b0}};
        timer_reg[class_index]  <= {TIMER_W{1'b0}};
        sent_reg[class_index]   <= SENT_DONE;
      end else begin
        count_reg[class_index]  <= count_next[class_index];
        source_reg[class_index] <= source_next[class_index];
        if (taken && (m_report_class == class_index[NBK_ERR_CLASS_W-1:0])) begin
          timer_reg[class_index] <= TIMER_START;
          sent_reg[class_index]  <= {SENT_W{1'b0}};
        end else begin
          if (timer_reg[class_index] != {TIMER_W{1'b0}}) begin
            timer_reg[class_index] <= timer_reg[class_index] - 1'b1;
          end
          if (event_sent && (sent_reg[class_index] != SENT_DONE)) begin
            sent_reg[class_index] <= sent_reg[class_index] + 1'b1;
          end
        end
      end
    end
  end

endmodule
