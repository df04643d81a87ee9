// Request driver for one transmitter: queued packets and K-group requests,
// each held valid until its ready
module nbk_link_txdrv (
    input  logic        clk,
    input  logic [15:0] res_time,
    output logic        s_pkt_valid,
    input  logic        s_pkt_ready,
    output logic [63:0] s_pkt_data,
    output logic [ 1:0] s_pkt_kind,
    output logic        s_sync_valid,
    input  logic        s_sync_ready,
    output logic [15:0] s_sync_age,
    output logic [15:0] s_sync_arrival,
    output logic [ 6:0] s_sync_id,
    output logic        s_trig_valid,
    input  logic        s_trig_ready,
    output logic [15:0] s_trig_age,
    output logic [15:0] s_trig_arrival,
    output logic [ 6:0] s_trig_id,
    output logic        s_reply_valid,
    input  logic        s_reply_ready,
    output logic [15:0] s_reply_arrival,
    output logic [ 6:0] s_reply_drift,
    output logic        s_probe_valid,
    input  logic        s_probe_ready,
    output logic        s_probe_all_valid,
    input  logic        s_probe_all_ready
);

  typedef struct {
    bit [63:0] data;
    bit [1:0] kind;
  } packet_t;

  typedef struct {
    bit [15:0] age;
    bit [15:0] arrival;
    bit [6:0] id;
  } group_t;

  packet_t packet_q[$];
  group_t sync_q[$];
  group_t trig_q[$];
  group_t reply_q[$];
  int probe_count = 0;
  int probe_all_count = 0;

  initial begin
    s_pkt_valid = 0;
    s_pkt_data = 0;
    s_pkt_kind = 0;
    s_sync_valid = 0;
    s_sync_age = 0;
    s_sync_arrival = 0;
    s_sync_id = 0;
    s_trig_valid = 0;
    s_trig_age = 0;
    s_trig_arrival = 0;
    s_trig_id = 0;
    s_reply_valid = 0;
    s_reply_arrival = 0;
    s_reply_drift = 0;
    s_probe_valid = 0;
    s_probe_all_valid = 0;
  end

  task automatic send_packet(bit [63:0] data, bit [1:0] kind);
    packet_t item;
    item.data = data;
    item.kind = kind;
    packet_q.push_back(item);
  endtask

  task automatic request_sync(bit [15:0] age, bit [15:0] arrival, bit [6:0] id);
    sync_q.push_back('{age, arrival, id});
  endtask

  task automatic request_trig(bit [15:0] age, bit [15:0] arrival, bit [6:0] id);
    trig_q.push_back('{age, arrival, id});
  endtask

  task automatic request_reply(bit [15:0] arrival, bit [6:0] drift);
    reply_q.push_back('{16'd0, arrival, drift});
  endtask

  task automatic request_probe();
    probe_count++;
  endtask

  task automatic request_probe_all();
    probe_all_count++;
  endtask

  function automatic bit busy();
    return packet_q.size() > 0 || sync_q.size() > 0 || trig_q.size() > 0 || reply_q.size() > 0 ||
        probe_count > 0 || probe_all_count > 0 || s_pkt_valid || s_sync_valid || s_trig_valid ||
        s_reply_valid || s_probe_valid || s_probe_all_valid;
  endfunction

  function automatic int pending_packets();
    return packet_q.size() + s_pkt_valid;
  endfunction

  task automatic clear();
    packet_q.delete();
    sync_q.delete();
    trig_q.delete();
    reply_q.delete();
    probe_count = 0;
    probe_all_count = 0;
  endtask

  always @(posedge clk) begin
    if (!s_pkt_valid || s_pkt_ready) begin
      if (packet_q.size() > 0) begin
        automatic packet_t item = packet_q.pop_front();
        s_pkt_valid <= 1;
        s_pkt_data <= item.data;
        s_pkt_kind <= item.kind;
      end else s_pkt_valid <= 0;
    end
    if (!s_sync_valid || s_sync_ready) begin
      if (sync_q.size() > 0) begin
        automatic group_t item = sync_q.pop_front();
        s_sync_valid <= 1;
        s_sync_age <= item.age;
        s_sync_arrival <= item.arrival;
        s_sync_id <= item.id;
      end else s_sync_valid <= 0;
    end
    if (!s_trig_valid || s_trig_ready) begin
      if (trig_q.size() > 0) begin
        automatic group_t item = trig_q.pop_front();
        s_trig_valid <= 1;
        s_trig_age <= item.age;
        s_trig_arrival <= item.arrival;
        s_trig_id <= item.id;
      end else s_trig_valid <= 0;
    end
    if (!s_reply_valid || s_reply_ready) begin
      if (reply_q.size() > 0) begin
        automatic group_t item = reply_q.pop_front();
        s_reply_valid <= 1;
        s_reply_arrival <= item.arrival;
        s_reply_drift <= item.id;
      end else s_reply_valid <= 0;
    end
    if (!s_probe_valid || s_probe_ready) begin
      if (probe_count > 0) begin
        probe_count--;
        s_probe_valid <= 1;
      end else s_probe_valid <= 0;
    end
    if (!s_probe_all_valid || s_probe_all_ready) begin
      if (probe_all_count > 0) begin
        probe_all_count--;
        s_probe_all_valid <= 1;
      end else s_probe_all_valid <= 0;
    end
  end

endmodule
