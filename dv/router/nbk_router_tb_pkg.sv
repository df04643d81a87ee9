// Packet helpers for the router testbench
package nbk_router_tb_pkg;

  `include "nbk_defs.vh"

  // Scoreboard streams: one per source, each with its own order
  localparam int SRC_LOCAL = 4;
  localparam int SRC_CMD = 5;  // commands arriving on port p use SRC_CMD + p
  localparam int NUM_SOURCES = 9;
  localparam int DEST_UP = 4;  // whichever port is upstream when the packet leaves
  localparam int NUM_DESTS = 5;

  // Tag carried in bits 39:16 of every packet the testbench makes
  localparam int TAG_SRC_HI = 39;
  localparam int TAG_SRC_LO = 36;
  localparam int TAG_SEQ_HI = 35;
  localparam int TAG_SEQ_LO = 16;

  typedef struct {
    logic [1:0]  kind;
    logic [63:0] data;
  } packet_t;

  // Bit-serial CRC-8 over {kind, packet[63:8]}, most significant bit first
  function automatic logic [7:0] crc8(logic [1:0] kind, logic [63:0] data);
    logic [57:0] bits;
    logic [ 7:0] crc;
    logic        feedback;
    bits = {kind, data[63:8]};
    crc  = NBK_CRC_INIT;
    for (int i = 57; i >= 0; i--) begin
      feedback = crc[7] ^ bits[i];
      crc      = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ NBK_CRC_POLY;
    end
    return crc;
  endfunction

  function automatic logic [63:0] seal(logic [1:0] kind, logic [63:0] data);
    return {data[63:8], crc8(kind, data)};
  endfunction

  function automatic bit crc_good(logic [1:0] kind, logic [63:0] data);
    return data[NBK_PKT_CRC_HI:NBK_PKT_CRC_LO] == crc8(kind, data);
  endfunction

  function automatic bit is_command(logic [1:0] kind, logic [63:0] data);
    return kind == NBK_KIND_CTRL && data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_COMMAND;
  endfunction

  function automatic logic [4:0] hop_of(logic [63:0] data);
    return data[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO];
  endfunction

  function automatic logic [6:0] chip_of(logic [63:0] data);
    return data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO];
  endfunction

  // The copy a forwarding router must send: hop count + 1 and a new CRC
  function automatic logic [63:0] forwarded(logic [1:0] kind, logic [63:0] data);
    logic [63:0] next;
    next                                = data;
    next[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] = data[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO] + 5'd1;
    return seal(kind, next);
  endfunction

  // Upstream-bound data packet of any kind other than a command
  function automatic packet_t make_data(int source, int seq, logic [6:0] chip, logic [4:0] hop,
                                        int pick = -1);
    packet_t        packet;
    logic    [63:0] data;
    data = {$urandom, $urandom};
    if (pick < 0) pick = $urandom_range(2, 0);
    packet.kind = pick == 0 ? NBK_KIND_CTRL : pick == 1 ? NBK_KIND_HIT : NBK_KIND_TAG;
    // Subtypes 0 to 3 only, so that replies, error reports, commands and flush
    // markers are always the ones a test sent on purpose
    if (packet.kind == NBK_KIND_CTRL)
      data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] = 3'($urandom_range(3, 0));
    data[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO]   = hop;
    data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = chip;
    data[TAG_SRC_HI:TAG_SRC_LO]           = 4'(source);
    data[TAG_SEQ_HI:TAG_SEQ_LO]           = 20'(seq);
    packet.data                           = seal(packet.kind, data);
    return packet;
  endfunction

  function automatic packet_t make_hit(int source, int seq, logic [6:0] chip, logic [4:0] hop);
    return make_data(source, seq, chip, hop, 1);
  endfunction

  function automatic packet_t make_command(logic [6:0] chip, logic [4:0] hop, bit write,
                                           logic [7:0] address, logic [31:0] value);
    packet_t        packet;
    logic    [63:0] data;
    data                                  = '0;
    data[NBK_PKT_HOP_HI:NBK_PKT_HOP_LO]   = hop;
    data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO] = chip;
    data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]   = NBK_SUB_COMMAND;
    data[NBK_CMD_WRITE]                   = write;
    data[NBK_CMD_ADDR_HI:NBK_CMD_ADDR_LO] = address;
    data[NBK_CMD_DATA_HI:NBK_CMD_DATA_LO] = value;
    packet.kind                           = NBK_KIND_CTRL;
    packet.data                           = seal(packet.kind, data);
    return packet;
  endfunction

  // Scratch write carrying a tag in its data, so every copy can be told apart
  function automatic packet_t make_tagged_command(logic [6:0] chip, logic [4:0] hop, int source,
                                                  int seq);
    logic [31:0] value;
    value                            = $urandom;
    value[TAG_SRC_HI-8:TAG_SRC_LO-8] = 4'(source);
    value[TAG_SEQ_HI-8:TAG_SEQ_LO-8] = 20'(seq);
    return make_command(chip, hop, 1'b1, NBK_REG_SCRATCH, value);
  endfunction

  function automatic logic [63:0] make_reply(logic [6:0] chip, logic [7:0] address,
                                             logic [31:0] value, bit error);
    logic [63:0] data;
    data                                      = '0;
    data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]     = chip;
    data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]       = NBK_SUB_REPLY;
    data[NBK_REPLY_ADDR_HI:NBK_REPLY_ADDR_LO] = address;
    data[NBK_REPLY_DATA_HI:NBK_REPLY_DATA_LO] = value;
    data[NBK_REPLY_ERROR]                     = error;
    return seal(NBK_KIND_CTRL, data);
  endfunction

  // Packets the router builds itself
  function automatic logic [63:0] make_flush(logic [6:0] chip, logic [1:0] old_port,
                                             logic [1:0] new_port);
    logic [63:0] data;
    data                                    = '0;
    data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]   = chip;
    data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]     = NBK_SUB_FLUSH;
    data[NBK_FLUSH_OLD_HI:NBK_FLUSH_OLD_LO] = old_port;
    data[NBK_FLUSH_NEW_HI:NBK_FLUSH_NEW_LO] = new_port;
    return seal(NBK_KIND_CTRL, data);
  endfunction

  function automatic logic [63:0] make_failover_report(logic [6:0] chip, logic [1:0] new_port,
                                                       logic [15:0] count);
    logic [63:0] data;
    data                                      = '0;
    data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]     = chip;
    data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]       = NBK_SUB_ERROR;
    data[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO]   = NBK_ERR_FAILOVER;
    data[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO] = 6'(new_port);
    data[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]   = count;
    return seal(NBK_KIND_CTRL, data);
  endfunction

  // Loss marker: an error report of this chip with the in-stream bit
  function automatic logic [63:0] make_marker(logic [6:0] chip, logic [3:0] cause, int port,
                                              int count);
    logic [63:0] data;
    data                                      = '0;
    data[NBK_PKT_CHIP_HI:NBK_PKT_CHIP_LO]     = chip;
    data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO]       = NBK_SUB_ERROR;
    data[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO]   = cause;
    data[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO] = 6'(port);
    data[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]   = count > 'hFFFF ? 16'hFFFF : 16'(count);
    data[NBK_ERR_IN_STREAM]                   = 1'b1;
    return seal(NBK_KIND_CTRL, data);
  endfunction

  function automatic bit is_marker(logic [1:0] kind, logic [63:0] data);
    return kind == NBK_KIND_CTRL && data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_ERROR &&
        data[NBK_ERR_IN_STREAM];
  endfunction

  function automatic int marker_count(logic [63:0] data);
    return int'(data[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO]);
  endfunction

  function automatic int marker_class(logic [63:0] data);
    return int'(data[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO]);
  endfunction

  function automatic string describe_marker(logic [63:0] data);
    return $sformatf(
        "marker chip %0d class %0d source %0d count %0d (%016h)",
        chip_of(data),
        data[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO],
        data[NBK_ERR_SOURCE_HI:NBK_ERR_SOURCE_LO],
        data[NBK_ERR_COUNT_HI:NBK_ERR_COUNT_LO],
        data
    );
  endfunction

  function automatic bit is_router_built(logic [1:0] kind, logic [63:0] data);
    return kind == NBK_KIND_CTRL && hop_of(data) == 0 &&
        (data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_FLUSH ||
         (data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO] == NBK_SUB_ERROR &&
          data[NBK_ERR_CLASS_HI:NBK_ERR_CLASS_LO] == NBK_ERR_FAILOVER));
  endfunction

  function automatic string describe(logic [1:0] kind, logic [63:0] data);
    return $sformatf(
        "kind %0d hop %0d chip %0d sub %0d tag %0d/%0d data %016h",
        kind,
        hop_of(
            data
        ),
        chip_of(
            data
        ),
        data[NBK_PKT_SUB_HI:NBK_PKT_SUB_LO],
        data[TAG_SRC_HI:TAG_SRC_LO],
        data[TAG_SEQ_HI:TAG_SEQ_LO],
        data
    );
  endfunction

endpackage
