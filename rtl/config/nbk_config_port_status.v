// Status block of one link port: the counters and levels behind the
// sixteen per-port registers, with their read multiplexer
module nbk_config_port_status (
    input  wire        clk,
    input  wire        rst,
    input  wire        clear,
    input  wire        code_error_event,
    input  wire        disp_error_event,
    input  wire        crc_error_event,
    input  wire        field_error_event,
    input  wire        prbs_error_event,
    input  wire        pkt_in_event,
    input  wire        pkt_sent_event,
    input  wire        xoff_wait,
    input  wire        fifo_overflow_event,
    input  wire        hop_kill_event,
    input  wire        lock_lost_event,
    input  wire        abort_event,
    input  wire        kchar_sent_event,
    input  wire [17:0] port_delay,
    input  wire [ 7:0] port_drift,
    input  wire [ 3:0] fifo_level,
    input  wire [ 2:0] cmdq_level,
    input  wire [ 3:0] read_index,
    output reg  [31:0] read_data
);

  `include "nbk_defs.vh"

  localparam integer DELAY_W = NBK_RES_W + 2;
  localparam integer FIFO_LEVEL_W = 4;
  localparam integer CMDQ_LEVEL_W = 3;
  localparam integer CMDQ_LEVEL_LO = 4;

  wire [NBK_REG_W-1:0] code_error_count;
  wire [NBK_REG_W-1:0] disp_error_count;
  wire [NBK_REG_W-1:0] crc_error_count;
  wire [NBK_REG_W-1:0] field_error_count;
  wire [NBK_REG_W-1:0] prbs_error_count;
  wire [NBK_REG_W-1:0] pkt_in_count;
  wire [NBK_REG_W-1:0] pkt_out_count;
  wire [NBK_REG_W-1:0] xoff_time_count;
  wire [NBK_REG_W-1:0] fifo_overflow_count;
  wire [NBK_REG_W-1:0] hop_kill_count;
  wire [NBK_REG_W-1:0] lock_loss_count;
  wire [NBK_REG_W-1:0] abort_count;
  wire [NBK_REG_W-1:0] kchar_out_count;

  // Counters
  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_code_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(code_error_event),
      .value    (code_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_disp_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(disp_error_event),
      .value    (disp_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_crc_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(crc_error_event),
      .value    (crc_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_field_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(field_error_event),
      .value    (field_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_prbs_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(prbs_error_event),
      .value    (prbs_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_pkt_in (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(pkt_in_event),
      .value    (pkt_in_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_pkt_out (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(pkt_sent_event),
      .value    (pkt_out_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_xoff_time (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(xoff_wait),
      .value    (xoff_time_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_fifo_overflow (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(fifo_overflow_event),
      .value    (fifo_overflow_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_hop_kill (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(hop_kill_event),
      .value    (hop_kill_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_lock_loss (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(lock_lost_event),
      .value    (lock_loss_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_abort (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(abort_event),
      .value    (abort_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_kchar_out (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .increment(kchar_sent_event),
      .value    (kchar_out_count)
  );

  // Read multiplexer
  always @* begin
    read_data = {NBK_REG_W{1'b0}};
    case (read_index)
      NBK_PREG_CODE_ERR:      read_data = code_error_count;
      NBK_PREG_DISP_ERR:      read_data = disp_error_count;
      NBK_PREG_CRC_ERR:       read_data = crc_error_count;
      NBK_PREG_FIELD_ERR:     read_data = field_error_count;
      NBK_PREG_PRBS_ERR:      read_data = prbs_error_count;
      NBK_PREG_PKT_IN:        read_data = pkt_in_count;
      NBK_PREG_PKT_OUT:       read_data = pkt_out_count;
      NBK_PREG_XOFF_TIME:     read_data = xoff_time_count;
      NBK_PREG_DELAY:         read_data[DELAY_W-1:0] = port_delay;
      NBK_PREG_DRIFT:         read_data[NBK_DRIFT_W-1:0] = port_drift;
      NBK_PREG_FIFO_OVERFLOW: read_data = fifo_overflow_count;
      NBK_PREG_HOP_KILL:      read_data = hop_kill_count;
      NBK_PREG_LOCK_LOSS:     read_data = lock_loss_count;
      NBK_PREG_ABORT:         read_data = abort_count;
      NBK_PREG_FIFO_LEVEL: begin
        read_data[FIFO_LEVEL_W-1:0]            = fifo_level;
        read_data[CMDQ_LEVEL_LO+:CMDQ_LEVEL_W] = cmdq_level;
      end
      NBK_PREG_KCHAR_OUT:     read_data = kchar_out_count;
      default:                read_data = {NBK_REG_W{1'b0}};
    endcase
  end

endmodule
