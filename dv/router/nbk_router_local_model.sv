// Local source in place of the packet builder: replies first, then data
module nbk_router_local_model (
    input  logic        clk,
    input  logic        rst,
    input  logic [ 6:0] chip_id,
    input  logic        reply_valid,
    input  logic [63:0] reply_data,
    input  logic [ 1:0] reply_port,
    input  logic        reply_hold_mark,
    output logic        valid,
    input  logic        ready,
    output logic [63:0] data,
    output logic [ 1:0] kind,
    output logic        port_valid,
    output logic [ 1:0] port,
    output logic        hold_mark
);

  import nbk_router_tb_pkg::*;
  `include "nbk_defs.vh"

  typedef struct {
    packet_t packet;
    bit port_valid;
    logic [1:0] port;
    bit hold_mark;
  } item_t;

  item_t       replies         [$];
  item_t       items           [$];

  // Knobs set by the test
  bit          random_data = 0;
  int          gap_max = 0;
  int          seq = 0;

  int          gap = 0;
  int unsigned sent = 0;

  function automatic void push(packet_t packet, bit port_valid = 0, logic [1:0] port = 0);
    item_t item;
    item.packet     = packet;
    item.port_valid = port_valid;
    item.port       = port;
    item.hold_mark  = 0;
    items.push_back(item);
  endfunction

  always @(posedge clk) begin
    if (reply_valid) begin
      item_t item;
      item.packet.kind = NBK_KIND_CTRL;
      item.packet.data = reply_data;
      item.port_valid  = 1;
      item.port        = reply_port;
      item.hold_mark   = reply_hold_mark;
      replies.push_back(item);
    end
    if (random_data && items.size() < 2) begin
      item_t item;
      item.packet     = make_data(SRC_LOCAL, seq, chip_id, 5'd0);
      item.port_valid = 1'($urandom_range(1, 0));
      item.port       = 2'($urandom_range(3, 0));
      item.hold_mark  = 0;
      items.push_back(item);
      seq++;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid <= 0;
      gap   <= 0;
    end else begin
      if (valid && ready) sent++;
      if (!valid || ready) begin
        item_t item;
        bit    found;
        found = 0;
        if (replies.size() != 0) begin
          item  = replies.pop_front();
          found = 1;
        end else if (items.size() != 0 && gap == 0) begin
          item  = items.pop_front();
          found = 1;
          gap <= $urandom_range(gap_max, 0);
        end else if (gap > 0) begin
          gap <= gap - 1;
        end
        valid <= found;
        if (found) begin
          data       <= item.packet.data;
          kind       <= item.packet.kind;
          port_valid <= item.port_valid;
          port       <= item.port;
          hold_mark  <= item.hold_mark;
        end
      end
    end
  end

endmodule
