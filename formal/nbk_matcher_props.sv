// Hit records through the trigger matcher, as concurrent assertions: a hit
// leaves at most once and in buffer order, exactly once in streaming and
// combined modes, and a tagged hit carries the lowest matching ID, picked as
// exactly one of its matching slots. Hits are told apart by channel, stamp,
// code and sample.
module nbk_matcher_props #(
    parameter int DEPTH = 64
) (
    input logic        clk,
    input logic        rst,
    input logic [ 1:0] readout,
    input logic [12:0] pre,
    input logic [15:0] post,
    input logic        sync_load,
    input logic        s_trig_valid,
    input logic [ 6:0] s_trig_id,
    input logic [31:0] s_trig_time,
    input logic        trig_accepted_event,
    input logic        s_rec_valid,
    input logic        s_rec_ready,
    input logic [63:0] s_rec_data,
    input logic        m_evt_valid,
    input logic        m_evt_ready,
    input logic [ 1:0] m_evt_kind,
    input logic [43:0] m_evt_body,
    input logic        pick_hit,
    input logic [ 7:0] pick_match,
    input logic [ 7:0] pick_hot
);

  `include "nbk_defs.vh"

  localparam int INDEX_W = $clog2(DEPTH);
  localparam int KEY_W = 6 + 24 + 8 + 2;

  // Hits read and not yet passed, oldest first, each with the mode it was
  // read in
  logic [KEY_W-1:0] key_reg[DEPTH];
  logic judged_reg[DEPTH];
  logic [INDEX_W-1:0] head_reg;
  logic [INDEX_W:0] count_reg;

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
  logic found;
  logic [INDEX_W:0] position;
  logic passed_judged;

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

  // Accepted triggers, the last two of each slot with their IDs, in the
  // order they were accepted. A hit decided while a trigger was live can
  // leave after its slot has been filled again, but not after a second
  // refill. The matcher reports an acceptance in the cycle after the
  // trigger. Tags are checked up to the first sync, after which the stamps
  // move to a new base.
  localparam int SLOTS = NBK_TRIG_SLOTS;
  localparam int STAMP_W = 24;

  logic               trig_seen_reg;
  logic [        6:0] trig_id_reg;
  logic [STAMP_W-1:0] trig_time_reg;
  logic               synced_reg;
  logic [       31:0] accepted_reg;
  logic [  SLOTS-1:0] newer_valid_reg;
  logic [  SLOTS-1:0] older_valid_reg;
  logic [STAMP_W-1:0] newer_time_reg  [SLOTS];
  logic [STAMP_W-1:0] older_time_reg  [SLOTS];
  logic [        6:0] newer_id_reg    [SLOTS];
  logic [        6:0] older_id_reg    [SLOTS];
  logic [       31:0] newer_order_reg [SLOTS];
  logic [       31:0] older_order_reg [SLOTS];

  always_ff @(posedge clk) begin
    if (rst) begin
      synced_reg      <= 1'b0;
      accepted_reg    <= '0;
      newer_valid_reg <= '0;
      older_valid_reg <= '0;
    end else begin
      trig_id_reg   <= s_trig_id;
      trig_time_reg <= s_trig_time[STAMP_W-1:0];
      if (sync_load) synced_reg <= 1'b1;
      if (trig_accepted_event) begin
        older_valid_reg[trig_id_reg[2:0]] <= newer_valid_reg[trig_id_reg[2:0]];
        older_time_reg[trig_id_reg[2:0]]  <= newer_time_reg[trig_id_reg[2:0]];
        older_order_reg[trig_id_reg[2:0]] <= newer_order_reg[trig_id_reg[2:0]];
        older_id_reg[trig_id_reg[2:0]]    <= newer_id_reg[trig_id_reg[2:0]];
        newer_valid_reg[trig_id_reg[2:0]] <= 1'b1;
        newer_time_reg[trig_id_reg[2:0]]  <= trig_time_reg;
        newer_order_reg[trig_id_reg[2:0]] <= accepted_reg;
        newer_id_reg[trig_id_reg[2:0]]    <= trig_id_reg;
        accepted_reg                      <= accepted_reg + 1'b1;
      end
    end
  end

  // Windows of the leaving hit: matched, and not yet ended before it
  wire [STAMP_W-1:0] left_stamp = m_evt_body[NBK_HIT_STAMP_HI-8:NBK_HIT_STAMP_LO-8];
  wire [        2:0] left_trigger = m_evt_body[NBK_HIT_TRIG_HI-8:NBK_HIT_TRIG_LO-8];
  wire               left_multi = m_evt_body[NBK_HIT_MULTI-8];
  wire               left_tagged = left_hit && (m_evt_kind == NBK_KIND_TAG);

  function automatic logic [1:0] window_test(logic valid, logic [STAMP_W-1:0] trigger_time);
    logic [STAMP_W-1:0] from_start;
    logic [STAMP_W-1:0] to_end;
    from_start = left_stamp - (trigger_time - STAMP_W'(pre));
    to_end     = (trigger_time + STAMP_W'(post)) - left_stamp;
    return {valid && !to_end[STAMP_W-1], valid && !to_end[STAMP_W-1] && !from_start[STAMP_W-1]};
  endfunction

  // The expected tag is the matching trigger whose ID is the fewest steps
  // mod 128 after that of the oldest trigger not yet ended before the hit
  logic [SLOTS-1:0] matching;
  logic [      6:0] start_id;
  logic [      2:0] expected;
  logic             expected_found;

  always_comb begin
    logic [31:0] oldest_order;
    logic        any_open;
    logic [ 6:0] fewest_steps;
    matching     = '0;
    start_id     = '0;
    oldest_order = '0;
    any_open     = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      logic [1:0] newer_test;
      logic [1:0] older_test;
      newer_test  = window_test(newer_valid_reg[k], newer_time_reg[k]);
      older_test  = window_test(older_valid_reg[k], older_time_reg[k]);
      matching[k] = newer_test[0] || older_test[0];
      if (older_test[1] && (!any_open || older_order_reg[k] < oldest_order)) begin
        start_id     = older_id_reg[k];
        oldest_order = older_order_reg[k];
        any_open     = 1'b1;
      end
      if (newer_test[1] && (!any_open || newer_order_reg[k] < oldest_order)) begin
        start_id     = newer_id_reg[k];
        oldest_order = newer_order_reg[k];
        any_open     = 1'b1;
      end
    end
    expected       = '0;
    expected_found = 1'b0;
    fewest_steps   = '0;
    for (int k = 0; k < SLOTS; k++) begin
      logic [1:0] newer_test;
      logic [1:0] older_test;
      logic [6:0] newer_steps;
      logic [6:0] older_steps;
      newer_test  = window_test(newer_valid_reg[k], newer_time_reg[k]);
      older_test  = window_test(older_valid_reg[k], older_time_reg[k]);
      newer_steps = newer_id_reg[k] - start_id;
      older_steps = older_id_reg[k] - start_id;
      if (older_test[0] && (!expected_found || older_steps < fewest_steps)) begin
        expected       = older_id_reg[k][2:0];
        fewest_steps   = older_steps;
        expected_found = 1'b1;
      end
      if (newer_test[0] && (!expected_found || newer_steps < fewest_steps)) begin
        expected       = newer_id_reg[k][2:0];
        fewest_steps   = newer_steps;
        expected_found = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst || synced_reg) left_tagged |-> expected_found)
  else
    $error(
        "nbk_matcher_props: hit 'h%h tagged %0d matches no accepted trigger", left_key, left_trigger
    );

  assert property (@(posedge clk) disable iff (rst || synced_reg)
      left_tagged |-> left_trigger == expected)
  else
    $error(
        "nbk_matcher_props: hit 'h%h tagged %0d, lowest matching ID counted from %0d in slot %0d",
        left_key,
        left_trigger,
        start_id,
        expected
    );

  assert property (@(posedge clk) disable iff (rst || synced_reg)
      left_tagged |-> left_multi == ((matching & (matching - 1'b1)) != '0))
  else
    $error(
        "nbk_matcher_props: hit 'h%h multi-match %0d, matching slots %b",
        left_key,
        left_multi,
        matching
    );

  // Stage 4 takes exactly one of the slots a hit matches. The matching and
  // oldest live slots cannot retire while the hit waits there, because the
  // decided time is not newer than its stamp.
  assert property (@(posedge clk) disable iff (rst)
      pick_hit && (pick_match != '0) |-> $onehot(pick_hot) && ((pick_hot & ~pick_match) == '0))
  else $error("nbk_matcher_props: stage 4 picks %b of matching slots %b", pick_hot, pick_match);

endmodule
