// Configuration side: router registers, command execution and replies
module nbk_router_config_model (
    input  logic        clk,
    input  logic        rst,
    input  logic        cmd_valid,
    output logic        cmd_ready,
    input  logic [63:0] cmd_data,
    input  logic [ 1:0] cmd_port,
    input  logic        upstream_change,
    input  logic [ 1:0] upstream_old,
    input  logic [ 1:0] upstream_new,
    output logic [ 6:0] chip_id,
    output logic [ 3:0] failover_mask,
    output logic        hold,
    output logic        route_write,
    output logic [ 3:0] command_mask,
    output logic [ 3:0] cmd_enable,
    output logic [31:0] weight,
    output logic [ 4:0] hop_limit,
    output logic        reply_valid,
    output logic [63:0] reply_data,
    output logic [ 1:0] reply_port,
    output logic        reply_hold_mark
);

  import nbk_router_tb_pkg::*;
  `include "nbk_defs.vh"
  `include "nbk_tb.svh"

  typedef struct {
    int unsigned due;
    logic [63:0] data;
    logic [1:0] port;
    bit hold_mark;
  } reply_t;

  reply_t pending[$];
  logic [39:0] direct[$];  // {address, value} written by the test

  // Knobs set by the test
  int ready_percent = 100;
  int reply_delay = 6;  // cycles from execution to the reply at the local source
  logic [31:0] scratch = 0;

  int unsigned cycle = 0;
  int unsigned executed = 0;
  logic last_valid = 0;
  logic last_ready = 0;
  logic [65:0] last_command;

  initial begin
    chip_id         = NBK_CHIP_ID_DEFAULT;
    failover_mask   = 0;
    hold            = 0;
    route_write     = 0;
    command_mask    = 0;
    cmd_enable      = NBK_RST_CMD_ENABLE[3:0];
    weight          = NBK_RST_WEIGHT;
    hop_limit       = NBK_RST_HOP_LIMIT[4:0];
    cmd_ready       = 0;
    reply_valid     = 0;
    reply_data      = 0;
    reply_port      = 0;
    reply_hold_mark = 0;
  end

  function automatic logic [31:0] read_value(logic [7:0] address);
    case (address)
      NBK_REG_CHIP_ID:      return 32'(chip_id);
      NBK_REG_ROUTE:        return {23'd0, hold, 4'd0, failover_mask};
      NBK_REG_COMMAND_MASK: return 32'(command_mask);
      NBK_REG_CMD_ENABLE:   return 32'(cmd_enable);
      NBK_REG_WEIGHT:       return weight;
      NBK_REG_HOP_LIMIT:    return 32'(hop_limit);
      NBK_REG_SCRATCH:      return scratch;
      default:              return 0;
    endcase
  endfunction

  function automatic bit known(logic [7:0] address);
    return address inside {NBK_REG_CHIP_ID, NBK_REG_ROUTE, NBK_REG_COMMAND_MASK, NBK_REG_CMD_ENABLE,
                           NBK_REG_WEIGHT, NBK_REG_HOP_LIMIT, NBK_REG_SCRATCH};
  endfunction

  // Register write from the test, applied at the next edge
  task automatic write_now(logic [7:0] address, logic [31:0] value);
    direct.push_back({address, value});
    @(posedge clk);
    #1;
  endtask

  task automatic write_reg(logic [7:0] address, logic [31:0] value);
    case (address)
      NBK_REG_CHIP_ID:      chip_id <= value[6:0];
      NBK_REG_ROUTE: begin
        failover_mask <= value[3:0];
        hold          <= value[8];
        route_write   <= 1;
      end
      NBK_REG_COMMAND_MASK: command_mask <= value[3:0];
      NBK_REG_CMD_ENABLE:   cmd_enable <= value[3:0];
      NBK_REG_WEIGHT:       weight <= value;
      NBK_REG_HOP_LIMIT:    hop_limit <= value[4:0];
      NBK_REG_SCRATCH:      scratch <= value;
      default:              ;
    endcase
  endtask

  // Commands from the router
  always @(posedge clk) begin
    cycle       <= cycle + 1;
    route_write <= 0;
    reply_valid <= 0;

    if (direct.size() != 0) begin
      logic [39:0] request;
      request = direct.pop_front();
      write_reg(request[39:32], request[31:0]);
    end

    if (!rst && cmd_valid && cmd_ready) begin
      logic   [ 7:0] address;
      logic   [31:0] value;
      reply_t        reply;
      address = cmd_data[NBK_CMD_ADDR_HI:NBK_CMD_ADDR_LO];
      value   = cmd_data[NBK_CMD_DATA_HI:NBK_CMD_DATA_LO];
      executed++;
      if (cmd_data[NBK_CMD_WRITE]) write_reg(address, value);
      reply.due = cycle + reply_delay;
      reply.data = make_reply(
        address == NBK_REG_CHIP_ID && cmd_data[NBK_CMD_WRITE] ? value[6:0] : chip_id,
        address,
        cmd_data[NBK_CMD_WRITE] && known(
          address
        ) ? value : read_value(
          address
        ),
        !known(
          address)
      );
      reply.port = cmd_port;
      reply.hold_mark = cmd_data[NBK_CMD_WRITE] && address == NBK_REG_ROUTE && value[8];
      pending.push_back(reply);
    end
    cmd_ready <= $urandom_range(99, 0) < ready_percent;

    if (pending.size() != 0 && int'(cycle - pending[0].due) >= 0) begin
      reply_t reply;
      reply = pending.pop_front();
      reply_valid     <= 1;
      reply_data      <= reply.data;
      reply_port      <= reply.port;
      reply_hold_mark <= reply.hold_mark;
    end

    // The command-enable bit follows the upstream port
    if (upstream_change && cmd_enable[upstream_old]) begin
      logic [3:0] moved;
      moved               = cmd_enable;
      moved[upstream_old] = 0;
      moved[upstream_new] = 1;
      cmd_enable <= moved;
    end

    if (last_valid && !last_ready) begin
      `NBK_CHECK((cmd_valid && ({cmd_port, cmd_data} === last_command)),
                 "m_cmd command withdrawn or changed before it was taken");
    end
    last_valid   <= cmd_valid === 1'b1 && !rst;
    last_ready   <= cmd_ready;
    last_command <= {cmd_port, cmd_data};
  end

endmodule
