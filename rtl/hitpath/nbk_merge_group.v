// Eight channels of the merge tree: four registered leaf pairs, then two
// levels of nodes into one group register. The quad level is not registered,
// because two compares fit in a cycle.
module nbk_merge_group (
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

  localparam integer SIZE = 8;
  localparam integer PAIRS = SIZE / 2;
  localparam integer ENT_W = NBK_ENT_FINE_W;
  localparam integer DATA_W = INDEX_W + ENT_W;

  input wire clk;
  input wire rst;
  input wire [NBK_EPOCH_W-1:0] epoch;
  input wire [NBK_EPOCH_W-1:0] release_epoch;
  input wire [NBK_TIME_W-1:0] release_stamp;

  input wire [SIZE-1:0] s_head_valid;
  output wire [SIZE-1:0] s_head_ready;
  input wire [SIZE*ENT_W-1:0] s_head_data;

  output wire m_real;
  output wire [DATA_W-1:0] m_data;
  input wire m_take;

  genvar i;

  // Leaf pairs
  wire [       PAIRS-1:0] pair_real;
  wire [PAIRS*DATA_W-1:0] pair_data;
  wire [       PAIRS-1:0] pair_take;

  generate
    for (i = 0; i < PAIRS; i = i + 1) begin : g_pair
      nbk_merge_select #(
          .INDEX_W(INDEX_W)
      ) pair (
          .clk          (clk),
          .rst          (rst),
          .epoch        (epoch),
          .release_epoch(release_epoch),
          .release_stamp(release_stamp),
          .s_head_valid (s_head_valid[2*i+:2]),
          .s_head_ready (s_head_ready[2*i+:2]),
          .s_head_data  (s_head_data[2*i*ENT_W+:2*ENT_W]),
          .m_real       (pair_real[i]),
          .m_data       (pair_data[i*DATA_W+:DATA_W]),
          .m_take       (pair_take[i])
      );
    end
  endgenerate

  // Quads
  wire [         1:0] quad_real;
  wire [2*DATA_W-1:0] quad_data;
  wire [         1:0] quad_take;

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_quad
      nbk_merge_min #(
          .INDEX_W   (INDEX_W),
          .CHOICE_BIT(1),
          .REGISTERED(0)
      ) quad (
          .clk         (clk),
          .rst         (rst),
          .epoch       (epoch),
          .s_left_real (pair_real[2*i]),
          .s_left_data (pair_data[2*i*DATA_W+:DATA_W]),
          .s_left_take (pair_take[2*i]),
          .s_right_real(pair_real[2*i+1]),
          .s_right_data(pair_data[(2*i+1)*DATA_W+:DATA_W]),
          .s_right_take(pair_take[2*i+1]),
          .m_real      (quad_real[i]),
          .m_data      (quad_data[i*DATA_W+:DATA_W]),
          .m_take      (quad_take[i])
      );
    end
  endgenerate

  // Group register
  nbk_merge_min #(
      .INDEX_W   (INDEX_W),
      .CHOICE_BIT(2),
      .REGISTERED(1)
  ) octet (
      .clk         (clk),
      .rst         (rst),
      .epoch       (epoch),
      .s_left_real (quad_real[0]),
      .s_left_data (quad_data[0+:DATA_W]),
      .s_left_take (quad_take[0]),
      .s_right_real(quad_real[1]),
      .s_right_data(quad_data[DATA_W+:DATA_W]),
      .s_right_take(quad_take[1]),
      .m_real      (m_real),
      .m_data      (m_data),
      .m_take      (m_take)
  );

endmodule
