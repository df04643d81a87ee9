// One node of the merge tree. Each side offers a token: a record that is
// already released, or a bound that every record still to come from that
// side is at least as new as. The node keeps the older token, the left one
// on a tie, and takes a record from a child only when it keeps it. In a
// registered node a record waits until the parent takes it, while a bound is
// replaced every cycle. An unregistered node only extends its parent's
// compare.
module nbk_merge_min (
    clk,
    rst,
    epoch,
    s_left_real,
    s_left_data,
    s_left_take,
    s_right_real,
    s_right_data,
    s_right_take,
    m_real,
    m_data,
    m_take
);

  // Token data is {index, entry}. The index names the channel below this
  // node, and this node sets bit CHOICE_BIT of it for its right child.
  parameter integer INDEX_W = 6;
  parameter integer CHOICE_BIT = 0;
  parameter integer REGISTERED = 1;

  // Most shared constants go unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ENT_W = NBK_ENT_FINE_W;
  localparam integer DATA_W = INDEX_W + ENT_W;
  localparam integer KEY_W = NBK_TIME_W + NBK_FINE_W;

  // An unregistered node has no use for its clock and reset
  // verilator lint_off UNUSEDSIGNAL
  input wire clk;
  input wire rst;
  // verilator lint_on UNUSEDSIGNAL
  input wire [NBK_EPOCH_W-1:0] epoch;

  input wire s_left_real;
  input wire [DATA_W-1:0] s_left_data;
  output wire s_left_take;

  input wire s_right_real;
  input wire [DATA_W-1:0] s_right_data;
  output wire s_right_take;

  output wire m_real;
  output wire [DATA_W-1:0] m_data;
  input wire m_take;

  // Keys: epoch age, then stamp and fine time as one number
  wire [NBK_EPOCH_W-1:0] left_age = epoch - s_left_data[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
  wire [NBK_EPOCH_W-1:0] right_age = epoch - s_right_data[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
  wire [KEY_W-1:0] left_key = {
    s_left_data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO], s_left_data[NBK_ENT_Q_HI:NBK_ENT_Q_LO]
  };
  wire [KEY_W-1:0] right_key = {
    s_right_data[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO], s_right_data[NBK_ENT_Q_HI:NBK_ENT_Q_LO]
  };
  wire [KEY_W-1:0] difference = right_key - left_key;
  wire right_older = (left_age != right_age) ? (right_age > left_age) : difference[KEY_W-1];

  // Older token, left on a tie
  reg [DATA_W-1:0] chosen;

  always @* begin
    chosen = s_left_data;
    if (right_older) begin
      chosen                   = s_right_data;
      chosen[ENT_W+CHOICE_BIT] = 1'b1;
    end
  end

  wire chosen_real = right_older ? s_right_real : s_left_real;
  wire load;

  generate
    if (REGISTERED != 0) begin : g_register
      reg              real_reg;
      reg [DATA_W-1:0] data_reg;

      always @(posedge clk) begin
        if (rst) begin
          real_reg <= 1'b0;
        end else if (load) begin
          real_reg <= chosen_real;
        end
      end

      // Bounds follow the time base in reset too
      always @(posedge clk) begin
        if (load || rst) begin
          data_reg <= chosen;
        end
      end

      assign load   = !real_reg || m_take;
      assign m_real = real_reg;
      assign m_data = data_reg;
    end else begin : g_through
      assign load   = m_take;
      assign m_real = chosen_real;
      assign m_data = chosen;
    end
  endgenerate

  assign s_left_take  = load && !right_older;
  assign s_right_take = load && right_older;

endmodule
