// Leaf pair of the merge tree. The older of two channel FIFO heads by epoch,
// stamp and fine time, the lower channel on a tie, is taken into the pair
// register once its stamp is older than the release key, which is the
// threshold of the oldest epoch still open. Otherwise the register holds the
// release key itself as a bound with fine time 0, because neither head nor
// any later hit of these channels can be older.
module nbk_merge_select (
    clk,
    rst,
    epoch,
    release_epoch,
    release_stamp,
    s_head_valid,
    s_head_ready,
    s_head_data,
    m_real,
    m_data,
    m_take
);

  parameter integer INDEX_W = 6;

  // Most shared constants go unused here
  // verilator lint_off UNUSEDPARAM
  `include "nbk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ENT_W = NBK_ENT_FINE_W;
  localparam integer DATA_W = INDEX_W + ENT_W;
  localparam integer KEY_W = NBK_TIME_W + NBK_FINE_W;

  input wire clk;
  input wire rst;
  input wire [NBK_EPOCH_W-1:0] epoch;
  input wire [NBK_EPOCH_W-1:0] release_epoch;
  input wire [NBK_TIME_W-1:0] release_stamp;

  input wire [1:0] s_head_valid;
  output wire [1:0] s_head_ready;
  input wire [2*ENT_W-1:0] s_head_data;

  output wire m_real;
  output wire [DATA_W-1:0] m_data;
  input wire m_take;

  // Older head. Stamp and fine time compare as one number, with the fine
  // time below the stamp.
  wire [ENT_W-1:0] left = s_head_data[0+:ENT_W];
  wire [ENT_W-1:0] right = s_head_data[ENT_W+:ENT_W];
  wire [NBK_EPOCH_W-1:0] left_age = epoch - left[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
  wire [NBK_EPOCH_W-1:0] right_age = epoch - right[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO];
  wire [KEY_W-1:0] left_key = {
    left[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO], left[NBK_ENT_Q_HI:NBK_ENT_Q_LO]
  };
  wire [KEY_W-1:0] right_key = {
    right[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO], right[NBK_ENT_Q_HI:NBK_ENT_Q_LO]
  };
  wire [KEY_W-1:0] head_difference = right_key - left_key;
  wire right_key_older =
      (left_age != right_age) ? (right_age > left_age) : head_difference[KEY_W-1];
  wire right_chosen = s_head_valid[1] && (!s_head_valid[0] || right_key_older);

  wire [ENT_W-1:0] head = right_chosen ? right : left;

  // Release check
  wire [NBK_EPOCH_W-1:0] head_age = right_chosen ? right_age : left_age;
  wire [NBK_EPOCH_W-1:0] release_age = epoch - release_epoch;
  wire [NBK_TIME_W-1:0] release_difference =
      head[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO] - release_stamp;
  wire head_older =
      (head_age != release_age) ? (head_age > release_age) : release_difference[NBK_TIME_W-1];
  wire releasable = (|s_head_valid) && head_older;

  reg [DATA_W-1:0] chosen;

  always @* begin
    chosen        = {{INDEX_W{1'b0}}, head};
    chosen[ENT_W] = right_chosen;
    if (!releasable) begin
      chosen[NBK_ENT_EPOCH_HI:NBK_ENT_EPOCH_LO] = release_epoch;
      chosen[NBK_ENT_STAMP_HI:NBK_ENT_STAMP_LO] = release_stamp;
      chosen[NBK_ENT_Q_HI:NBK_ENT_Q_LO]         = {NBK_FINE_W{1'b0}};
    end
  end

  // Pair register
  reg               real_reg;
  reg  [DATA_W-1:0] data_reg;

  wire              load = !real_reg || m_take;

  always @(posedge clk) begin
    if (rst) begin
      real_reg <= 1'b0;
    end else if (load) begin
      real_reg <= releasable;
    end
  end

  // Bounds follow the time base in reset too
  always @(posedge clk) begin
    if (load || rst) begin
      data_reg <= chosen;
    end
  end

  assign s_head_ready = {2{load && releasable && !rst}} & {right_chosen, !right_chosen};
  assign m_real       = real_reg;
  assign m_data       = data_reg;

endmodule
