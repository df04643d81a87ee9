// Receive side of one port: the far end's packets as the link receiver reports them
module nbk_router_rx_model #(
    parameter int PORT = 0
) (
    input  logic        clk,
    input  logic        port_rst,
    input  logic        locked,
    input  logic        fc_xoff,
    output logic        sop_valid,
    output logic [ 1:0] sop_kind,
    output logic        pkt_valid,
    output logic [63:0] pkt_data,
    output logic [ 1:0] pkt_kind,
    output logic        pkt_crc_ok,
    output logic        pkt_abort,
    output logic        sop_lost
);

  import nbk_router_tb_pkg::*;
  `include "nbk_defs.vh"

  typedef struct {
    packet_t packet;
    bit bad_crc;
    bit abort;
    bit lost_sop;  // the start-of-packet arrives as a data character
  } item_t;

  item_t queue[$];

  // Knobs set by the test
  bit honour_xoff = 1;
  int xoff_delay = 100;  // cycles until the far end acts on our state
  int gap_max = 0;  // idle characters between packets
  int kchar_max = 0;  // K-groups inserted into a packet, 5 characters each
  bit random_data = 0;  // keep the queue filled with data packets
  int bad_crc_percent = 0;
  int abort_percent = 0;
  int command_percent = 0;  // commands for other chips among the generated packets
  int high_hop_percent = 0;  // hop counts drawn from 20 to 31
  int sop_lost_percent = 0;
  bit follow_lock = 0;  // send nothing while unlocked and cut the open packet at a loss of lock
  logic [6:0] command_chip = 7'd1;
  int seq = 0;

  int unsigned sent = 0;
  int unsigned cycle = 0;
  bit fc_history[1024];

  always @(posedge clk) begin
    fc_history[cycle%1024] <= fc_xoff;
    cycle                  <= cycle + 1;
  end

  function automatic bit far_xoff();
    return fc_history[(cycle-xoff_delay)%1024];
  endfunction

  function automatic void push(packet_t packet, bit bad_crc = 0, bit abort = 0, bit lost_sop = 0);
    item_t item;
    item.packet   = packet;
    item.bad_crc  = bad_crc;
    item.abort    = abort;
    item.lost_sop = lost_sop;
    queue.push_back(item);
  endfunction

  // Random data generator
  always @(posedge clk) begin
    if (random_data && queue.size() < 2) begin
      item_t       item;
      logic  [4:0] hop;
      hop = ($urandom_range(99, 0) < high_hop_percent) ? 5'($urandom_range(31, 20)) :
          5'($urandom_range(8, 0));
      if ($urandom_range(99, 0) < command_percent) begin
        item.packet = make_tagged_command(command_chip, hop, SRC_CMD + PORT, seq);
      end else begin
        item.packet = make_data(PORT, seq, 7'($urandom_range(125, 0)), hop);
      end
      seq++;
      item.bad_crc = $urandom_range(99, 0) < bad_crc_percent;
      item.abort    = !item.bad_crc && $urandom_range(99, 0) < abort_percent;
      item.lost_sop = !item.bad_crc && !item.abort && $urandom_range(99, 0) < sop_lost_percent;
      queue.push_back(item);
    end
  end

  initial begin
    sop_valid  = 0;
    sop_kind   = 0;
    pkt_valid  = 0;
    pkt_data   = 0;
    pkt_kind   = 0;
    pkt_crc_ok = 0;
    pkt_abort  = 0;
    sop_lost   = 0;
    forever begin
      @(posedge clk);
      if (queue.size() != 0 && !port_rst && !(follow_lock && !locked) &&
          !(honour_xoff && far_xoff()))
        send(queue.pop_front());
    end
  end

  // One packet: SOP, eight data characters (plus inserted K-groups), then the
  // end report. A soft link reset cuts it without a report.
  task automatic send(item_t item);
    int length;
    int cut;
    length = 8 * NBK_CLOCKS_PER_CHAR + 5 * NBK_CLOCKS_PER_CHAR * $urandom_range(kchar_max, 0);
    cut    = item.abort ? $urandom_range(length - 1, 1) : length;
    if (item.lost_sop) begin
      send_lost(length);
      return;
    end
    sop_valid <= 1;
    sop_kind  <= item.packet.kind;
    @(posedge clk);
    sop_valid <= 0;
    for (int i = 1; i < cut; i++) begin
      @(posedge clk);
      if (port_rst) return;
      if (follow_lock && !locked) begin
        abort_now();
        return;
      end
    end
    if (item.abort) begin
      pkt_abort <= 1;
    end else begin
      pkt_valid <= 1;
      pkt_kind <= item.packet.kind;
      pkt_data <= item.bad_crc ? item.packet.data ^ (64'd1 << $urandom_range(
          63, 0
      )) : item.packet.data;
      pkt_crc_ok <= !item.bad_crc;
    end
    @(posedge clk);
    pkt_valid <= 0;
    pkt_abort <= 0;
    pkt_data  <= {$urandom, $urandom};
    sent++;
    repeat (NBK_CLOCKS_PER_CHAR * (1 + $urandom_range(
        gap_max, 0
    )) - 1) begin
      @(posedge clk);
      if (port_rst) return;
    end
  endtask

  // The receiver reports the first data character of a packet whose
  // start-of-packet was lost, then the rest of it goes by unseen
  task automatic send_lost(int length);
    repeat (NBK_CLOCKS_PER_CHAR) begin
      @(posedge clk);
      if (port_rst) return;
    end
    sop_lost <= 1;
    @(posedge clk);
    sop_lost <= 0;
    sent++;
    repeat (length + NBK_CLOCKS_PER_CHAR * (1 + $urandom_range(gap_max, 0))) begin
      @(posedge clk);
      if (port_rst) return;
    end
  endtask

  task automatic abort_now(bit with_sop = 0, logic [1:0] kind = 0);
    pkt_abort <= 1;
    if (with_sop) begin
      sop_valid <= 1;
      sop_kind  <= kind;
    end
    @(posedge clk);
    pkt_abort <= 0;
    sop_valid <= 0;
  endtask

  task automatic sop_lost_now();
    sop_lost <= 1;
    @(posedge clk);
    sop_lost <= 0;
  endtask

  // Direct pulses for tests that place a start-of-packet on an exact cycle
  task automatic sop_now(logic [1:0] kind);
    sop_valid <= 1;
    sop_kind  <= kind;
    @(posedge clk);
    sop_valid <= 0;
  endtask

  task automatic end_now(packet_t packet);
    pkt_valid  <= 1;
    pkt_kind   <= packet.kind;
    pkt_data   <= packet.data;
    pkt_crc_ok <= 1;
    @(posedge clk);
    pkt_valid <= 0;
  endtask

endmodule
