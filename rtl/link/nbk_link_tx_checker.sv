// Assertions for nbk_link_tx, bound into every instance
module nbk_link_tx_checker (
    input logic        clk,
    input logic        rst,
    input logic        link_tx,
    input logic [15:0] res_time,
    input logic        boundary,
    input logic        char_k,
    input logic [ 7:0] char_data,
    input logic        test_mode,
    input logic        s_pkt_valid,
    input logic        s_pkt_ready,
    input logic [63:0] s_pkt_data,
    input logic [ 1:0] s_pkt_kind,
    input logic [ 4:0] request_ready,
    input logic        probe_commit_valid,
    input logic        group_open,
    input logic        packet_open,
    input logic [ 2:0] loop_count,
    input logic [ 1:0] port_mode
);

  localparam logic [1:0] KIND_LAST = 2'd2;
  localparam logic [1:0] MODE_LOOPBACK = 2'd1;
  localparam logic [1:0] GRID_PHASE = 2'd1;
  localparam logic [7:0] K_IDLE = 8'hBC;

  // The first edge only starts the reset, so the level checks wait for it
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // Set from a reset to the first character boundary after it
  logic first_char;
  always @(posedge clk) begin
    if (rst) first_char <= 1'b1;
    else if (boundary) first_char <= 1'b0;
  end

  // Serializer grid and reset level
  //
  // res_time is sampled after the edge that moved link_tx, so a change on the
  // grid is seen with res_time at 1 modulo 4. Only the fall at the start of a
  // reset may leave the grid.
  assert property (@(posedge clk) disable iff (!reset_seen) !rst && !$past(
      rst
  ) && $changed(
      link_tx
  ) |-> res_time[1:0] == GRID_PHASE)
  else $error("nbk_link_tx: link_tx changed off the bit grid (res_time %h)", res_time);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$past(
      rst
  ) |-> res_time == $past(
      res_time
  ) + 16'd1)
  else $error("nbk_link_tx: residence counter did not step by one");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) boundary && first_char |-> char_k && char_data == K_IDLE)
  else $error("nbk_link_tx: first character after a reset is not IDLE");

  assert property (@(posedge clk) reset_seen && $past(rst) |-> !link_tx)
  else $error("nbk_link_tx: link_tx high after a reset cycle");

  // Packet input protocol
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      s_pkt_valid && !s_pkt_ready |=> s_pkt_valid && $stable(
      s_pkt_data
  ) && $stable(
      s_pkt_kind
  ))
  else $error("nbk_link_tx: packet changed or withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_pkt_valid |-> s_pkt_kind <= KIND_LAST)
  else $error("nbk_link_tx: packet kind %0d", s_pkt_kind);

  // At most one group starts per boundary, and only at a boundary
  assert property (@(posedge clk) disable iff (rst || !reset_seen || test_mode) $onehot0(
      request_ready
  ))
  else $error("nbk_link_tx: two K-group requests taken at once");

  assert property (@(posedge clk) disable iff (rst || !reset_seen || test_mode) |request_ready |-> boundary)
  else $error("nbk_link_tx: K-group request taken off a character boundary");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) probe_commit_valid |-> $past(
      boundary
  ))
  else $error("nbk_link_tx: probe commit off a character boundary");

  // Test modes never hold a packet or group
  assert property (@(posedge clk) disable iff (rst || !reset_seen) test_mode |-> !group_open && !packet_open)
  else $error("nbk_link_tx: test mode inside a packet or group");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) loop_count != 3'd0 |-> $past(
      port_mode
  ) == MODE_LOOPBACK)
  else $error("nbk_link_tx: loopback buffer kept outside loopback mode");

endmodule

bind nbk_link_tx nbk_link_tx_checker u_link_tx_checker (
    .clk(clk),
    .rst(rst),
    .link_tx(link_tx),
    .res_time(res_time),
    .boundary(boundary),
    .char_k(char_k),
    .char_data(char_data),
    .test_mode(test_mode),
    .s_pkt_valid(s_pkt_valid),
    .s_pkt_ready(s_pkt_ready),
    .s_pkt_data(s_pkt_data),
    .s_pkt_kind(s_pkt_kind),
    .request_ready({s_sync_ready, s_trig_ready, s_reply_ready, s_probe_ready, s_probe_all_ready}),
    .probe_commit_valid(probe_commit_valid),
    .group_open(group_open_reg),
    .packet_open(packet_open_reg),
    .loop_count(loop_count),
    .port_mode(port_mode)
);
