// Queue of summaries that leave at once: one entry per new trigger that
// skipped IDs or was refused. An entry gives a summary flagged missed for
// each skipped ID, in ID order, then the late or busy summary of the trigger.
// A full queue loses the entry, which only a long output hold can cause.
module nbk_matcher_summary #(
    parameter integer DEPTH = 16
) (
    clk,
    rst,
    s_valid,
    s_first_missed,
    s_missed,
    s_id,
    s_late,
    s_busy,
    m_valid,
    m_ready,
    m_id,
    m_late,
    m_busy,
    m_missed
);

  // Shared constants, most of them unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MISSED_W = 6;
  localparam integer ENTRY_W = 2 * NBK_TRIG_ID_W + MISSED_W + 2;
  localparam integer COUNT_W = $clog2(DEPTH + 1);

  input wire clk;
  input wire rst;

  input wire s_valid;
  input wire [NBK_TRIG_ID_W-1:0] s_first_missed;
  input wire [MISSED_W-1:0] s_missed;
  input wire [NBK_TRIG_ID_W-1:0] s_id;
  input wire s_late;
  input wire s_busy;

  output wire m_valid;
  input wire m_ready;
  output wire [NBK_TRIG_ID_W-1:0] m_id;
  output wire m_late;
  output wire m_busy;
  output wire m_missed;

  wire [ENTRY_W-1:0] head;
  wire pop;

  // A full queue drops the request, so ready and count are read only by the
  // bound checker, which reports the loss
  // verilator lint_off UNUSEDSIGNAL
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-net"
  wire queue_ready;
  wire [COUNT_W-1:0] queue_count;
`pragma diagnostic pop
  // verilator lint_on UNUSEDSIGNAL

  nbk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .clear  (1'b0),
      .s_valid(s_valid),
      .s_ready(queue_ready),
      .s_data ({s_first_missed, s_missed, s_id, s_late, s_busy}),
      .m_valid(m_valid),
      .m_ready(pop),
      .m_data (head),
      .count  (queue_count)
  );

  wire [NBK_TRIG_ID_W-1:0] head_first_missed = head[ENTRY_W-1-:NBK_TRIG_ID_W];
  wire [MISSED_W-1:0] head_missed = head[2+NBK_TRIG_ID_W+:MISSED_W];
  wire [NBK_TRIG_ID_W-1:0] head_id = head[2+:NBK_TRIG_ID_W];
  wire head_late = head[1];
  wire head_busy = head[0];

  // Missed summaries given so far for the head entry
  reg [MISSED_W-1:0] done_reg;

  wire in_missed = done_reg != head_missed;
  wire own = head_late || head_busy;
  wire last = in_missed ? ((done_reg + 1'b1 == head_missed) && !own) : 1'b1;

  assign pop = m_valid && m_ready && last;

  always @(posedge clk) begin
    if (rst) begin
      done_reg <= {MISSED_W{1'b0}};
    end else if (pop) begin
      done_reg <= {MISSED_W{1'b0}};
    end else if (m_valid && m_ready) begin
      done_reg <= done_reg + 1'b1;
    end
  end

  assign m_id = in_missed ? head_first_missed + {{(NBK_TRIG_ID_W - MISSED_W) {1'b0}}, done_reg} :
      head_id;
  assign m_late = !in_missed && head_late;
  assign m_busy = !in_missed && head_busy;
  assign m_missed = in_missed;

endmodule
