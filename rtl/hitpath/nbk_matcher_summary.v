// Late, busy and missed summaries, kept as one two-bit flag per trigger ID.
// Every new trigger writes the flags from the ID after the last one taken up
// to its own ID, so the flags always describe the last 128 IDs and nothing can
// overflow. Flags leave one a cycle in ring order from the ID after the last
// one written, which is the order in which they arose.
module nbk_matcher_summary (
    clk,
    rst,
    s_valid,
    s_first,
    s_id,
    s_missed,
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

  localparam integer ID_W = NBK_TRIG_ID_W;
  localparam integer IDS = 1 << ID_W;
  localparam integer FLAG_W = 2;

  localparam [FLAG_W-1:0] FLAG_NONE = 2'd0;
  localparam [FLAG_W-1:0] FLAG_LATE = 2'd1;
  localparam [FLAG_W-1:0] FLAG_BUSY = 2'd2;
  localparam [FLAG_W-1:0] FLAG_MISSED = 2'd3;

  localparam [IDS-1:0] ALL_IDS = {IDS{1'b1}};
  localparam [IDS-1:0] ID_ZERO = {{(IDS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst;

  input wire s_valid;
  input wire [ID_W-1:0] s_first;
  input wire [ID_W-1:0] s_id;
  input wire s_missed;
  input wire s_late;
  input wire s_busy;

  output wire m_valid;
  input wire m_ready;
  output wire [ID_W-1:0] m_id;
  output wire m_late;
  output wire m_busy;
  output wire m_missed;

  // Write stage
  reg              write_valid_reg;
  reg [  ID_W-1:0] write_first_reg;
  reg [  ID_W-1:0] write_id_reg;
  reg [FLAG_W-1:0] write_gap_reg;
  reg [FLAG_W-1:0] write_own_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
      write_first_reg <= {ID_W{1'b0}};
      write_id_reg    <= {ID_W{1'b0}};
      write_gap_reg   <= FLAG_NONE;
      write_own_reg   <= FLAG_NONE;
    end else begin
      write_valid_reg <= s_valid;
      write_first_reg <= s_first;
      write_id_reg    <= s_id;
      write_gap_reg   <= s_missed ? FLAG_MISSED : FLAG_NONE;
      write_own_reg   <= s_late ? FLAG_LATE : s_busy ? FLAG_BUSY : FLAG_NONE;
    end
  end

  // IDs written, first to own ID round the ring
  wire [IDS-1:0] from_first = ALL_IDS << write_first_reg;
  wire [IDS-1:0] through_own = ALL_IDS >> (~write_id_reg);
  wire [IDS-1:0] own_hot = ID_ZERO << write_id_reg;
  wire write_wraps = write_id_reg < write_first_reg;
  wire [IDS-1:0] span = write_wraps ? (from_first | through_own) : (from_first & through_own);
  wire [IDS-1:0] covered = write_valid_reg ? span : {IDS{1'b0}};

  // Flags
  reg [FLAG_W*IDS-1:0] flags_reg;
  reg [ID_W-1:0] start_reg;

  wire [FLAG_W*IDS-1:0] flags_next;
  wire [IDS-1:0] waiting;
  wire [IDS-1:0] code_low;
  wire [IDS-1:0] code_high;
  wire [IDS-1:0] send_hot;

  genvar id;
  generate
    for (id = 0; id < IDS; id = id + 1) begin : g_flag
      wire [FLAG_W-1:0] flag = flags_reg[FLAG_W*id+:FLAG_W];
      wire [FLAG_W-1:0] written = own_hot[id] ? write_own_reg : write_gap_reg;

      // A write wins over a send of the same ID, which took the old summary
      assign flags_next[FLAG_W*id+:FLAG_W] = covered[id] ? written :
          send_hot[id] ? FLAG_NONE : flag;
      assign waiting[id] = flag != FLAG_NONE;
      assign code_low[id] = flag[0];
      assign code_high[id] = flag[1];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      flags_reg <= {(FLAG_W * IDS) {1'b0}};
      start_reg <= {ID_W{1'b0}};
    end else begin
      flags_reg <= flags_next;
      if (write_valid_reg) begin
        start_reg <= write_id_reg + 1'b1;
      end
    end
  end

  // First waiting flag in ring order from the start
  wire [IDS-1:0] ahead = waiting & (ALL_IDS << start_reg);
  wire [IDS-1:0] search = (ahead != {IDS{1'b0}}) ? ahead : waiting;

  // below[k][i] is set when a search bit under i within 2^k places is set
  wire [IDS-1:0] below                                             [0:ID_W];

  assign below[0] = search << 1;

  genvar step;
  generate
    for (step = 0; step < ID_W; step = step + 1) begin : g_below
      assign below[step+1] = below[step] | (below[step] << (1 << step));
    end
  endgenerate

  wire [IDS-1:0] first_hot = search & ~below[ID_W];

  // Index of the one-hot pick
  genvar index_bit;
  generate
    for (index_bit = 0; index_bit < ID_W; index_bit = index_bit + 1) begin : g_index
      wire [IDS-1:0] select;

      for (id = 0; id < IDS; id = id + 1) begin : g_select
        assign select[id] = ((id >> index_bit) % 2) == 1;
      end

      assign m_id[index_bit] = |(first_hot & select);
    end
  endgenerate

  wire [FLAG_W-1:0] send_flag = {|(first_hot & code_high), |(first_hot & code_low)};

  assign m_valid  = waiting != {IDS{1'b0}};
  assign m_late   = send_flag == FLAG_LATE;
  assign m_busy   = send_flag == FLAG_BUSY;
  assign m_missed = send_flag == FLAG_MISSED;

  assign send_hot = (m_valid && m_ready) ? first_hot : {IDS{1'b0}};

endmodule
