// Hit records through the trigger matcher, as concurrent assertions: a hit
// leaves at most once and in buffer order, and exactly once in streaming and
// combined modes. Hits are told apart by channel, stamp, code and sample.
module nbk_matcher_props #(
    parameter int DEPTH = 64
) (
    input logic        clk,
    input logic        rst,
    input logic [ 1:0] readout,
    input logic        s_rec_valid,
    input logic        s_rec_ready,
    input logic [63:0] s_rec_data,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [ 1:0] m_evt_kind,
    input logic [43:0] m_evt_body
);

  `include "nbk_defs.vh"

  localparam int INDEX_W = $clog2(DEPTH);
  localparam int KEY_W = 6 + 24 + 8 + 2;

  // Hits read and not yet passed, oldest first, each with the mode it was
  // read in
  logic [  KEY_W-1:0] key_reg       [DEPTH];
  logic               judged_reg    [DEPTH];
  logic [INDEX_W-1:0] head_reg;
  logic [  INDEX_W:0] count_reg;

  wire read_hit = s_rec_valid && s_rec_ready &&
      (s_rec_data[NBK_REC_KIND_HI:NBK_REC_KIND_LO] == NBK_REC_HIT);
  wire [KEY_W-1:0] read_key = {
    s_rec_data[NBK_REC_CHANNEL_HI:NBK_REC_CHANNEL_LO],
    s_rec_data[NBK_REC_STAMP_LO+:24],
    s_rec_data[NBK_REC_CODE_HI:NBK_REC_CODE_LO],
    s_rec_data[NBK_REC_SAMPLE_HI:NBK_REC_SAMPLE_LO]
  };

  wire left_hit = m_evt_valid && m_evt_ready &&
      ((m_evt_kind == NBK_KIND_HIT) || (m_evt_kind == NBK_KIND_TAG));
  wire [KEY_W-1:0] left_key = {
    m_evt_body[NBK_HIT_CHANNEL_HI-8:NBK_HIT_CHANNEL_LO-8],
    m_evt_body[NBK_HIT_STAMP_HI-8:NBK_HIT_STAMP_LO-8],
    m_evt_body[NBK_HIT_CODE_HI-8:NBK_HIT_CODE_LO-8],
    m_evt_body[NBK_HIT_SAMPLE_HI-8:NBK_HIT_SAMPLE_LO-8]
  };

  // Where the leaving hit sits among those waiting, and whether every hit
  // it passes could have been left out
  logic             found;
  logic [INDEX_W:0] position;
  logic             passed_judged;

  always_comb begin
    found         = 1'b0;
    position      = '0;
    passed_judged = 1'b1;
    for (int k = 0; k < DEPTH; k++) begin
      if (!found && k < count_reg) begin
        if (key_reg[INDEX_W'(head_reg+k)] == left_key) begin
          found    = 1'b1;
          position = (INDEX_W + 1)'(k);
        end else begin
          passed_judged = passed_judged && judged_reg[INDEX_W'(head_reg+k)];
        end
      end
    end
  end

  // A hit that may stay behind in triggered mode is forgotten once the
  // record is full, so the oldest one goes first
  wire [INDEX_W:0] drop = (left_hit && found) ? position + 1'b1 : '0;
  wire full = (count_reg - drop) == DEPTH;
  wire evict = read_hit && full;

  always_ff @(posedge clk) begin
    if (rst) begin
      head_reg  <= '0;
      count_reg <= '0;
    end else begin
      // A mode change while a hit waits lets it stay behind
      if (readout == NBK_READOUT_TRIGGERED) begin
        for (int k = 0; k < DEPTH; k++) judged_reg[k] <= 1'b1;
      end
      if (read_hit) begin
        key_reg[INDEX_W'(head_reg+count_reg)]    <= read_key;
        judged_reg[INDEX_W'(head_reg+count_reg)] <= readout == NBK_READOUT_TRIGGERED;
      end
      head_reg  <= head_reg + INDEX_W'(drop) + INDEX_W'(evict);
      count_reg <= count_reg + {{INDEX_W{1'b0}}, read_hit} - drop - {{INDEX_W{1'b0}}, evict};
    end
  end

  assert property (@(posedge clk) disable iff (rst) left_hit |-> found)
  else $error("nbk_matcher_props: hit 'h%h left that is not waiting", left_key);

  assert property (@(posedge clk) disable iff (rst) left_hit && found |-> passed_judged)
  else $error("nbk_matcher_props: hit 'h%h passed %0d hits that must leave", left_key, position);

  assert property (@(posedge clk) disable iff (rst) evict |-> judged_reg[INDEX_W'(head_reg+drop)])
  else $error("nbk_matcher_props: more than %0d hits waiting to leave", DEPTH);

endmodule
