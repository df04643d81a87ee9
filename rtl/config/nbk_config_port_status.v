// Status block of one link port: the counters and levels behind the
// sixteen per-port registers, with their read multiplexer. The clear and the
// read index are registered here first, so a clear given in cycle n acts in
// cycle n + 1, and a read index given in cycle n samples in cycle n + 1 and
// shows its value on read_data in cycle n + 2.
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
    input  wire        port_stale,
    input  wire [ 7:0] port_drift,
    input  wire [ 3:0] fifo_level,
    input  wire [ 2:0] cmdq_level,
    input  wire [ 3:0] read_index,
    output wire [31:0] read_data
);

  `include "nbk_defs.vh"

  localparam integer DELAY_W = NBK_RES_W + 2;
  localparam integer FIFO_LEVEL_W = 4;
  localparam integer CMDQ_LEVEL_W = 3;
  localparam integer CMDQ_LEVEL_LO = 4;
  localparam integer COUNTERS = 13;
  localparam integer SOURCES = NBK_PORT_REG_STRIDE;

  // Clear bit of each counter
  localparam integer CLEAR_CODE_ERROR = 0;
  localparam integer CLEAR_DISP_ERROR = 1;
  localparam integer CLEAR_CRC_ERROR = 2;
  localparam integer CLEAR_FIELD_ERROR = 3;
  localparam integer CLEAR_PRBS_ERROR = 4;
  localparam integer CLEAR_PKT_IN = 5;
  localparam integer CLEAR_PKT_OUT = 6;
  localparam integer CLEAR_XOFF_TIME = 7;
  localparam integer CLEAR_FIFO_OVERFLOW = 8;
  localparam integer CLEAR_HOP_KILL = 9;
  localparam integer CLEAR_LOCK_LOSS = 10;
  localparam integer CLEAR_ABORT = 11;
  localparam integer CLEAR_KCHAR_OUT = 12;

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

  reg  [ COUNTERS-1:0] clear_reg;
  reg  [  SOURCES-1:0] pick_reg;
  reg  [NBK_REG_W-1:0] picked;
  reg  [NBK_REG_W-1:0] read_data_reg;

  // Read select
  always @(posedge clk) begin
    if (rst) begin
      pick_reg <= {SOURCES{1'b0}};
    end else begin
      pick_reg <= {{(SOURCES - 1) {1'b0}}, 1'b1} << read_index;
    end
  end

  // One clear flop for each counter. Synthesis would merge the equal flops
  // back into one, so each is kept.
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_clear
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          clear_reg[counter] <= 1'b0;
        end else begin
          clear_reg[counter] <= clear;
        end
      end
    end
  endgenerate

  // Counters
  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_code_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_CODE_ERROR]),
      .increment(code_error_event),
      .value    (code_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_disp_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_DISP_ERROR]),
      .increment(disp_error_event),
      .value    (disp_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_crc_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_CRC_ERROR]),
      .increment(crc_error_event),
      .value    (crc_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_field_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_FIELD_ERROR]),
      .increment(field_error_event),
      .value    (field_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_prbs_error (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_PRBS_ERROR]),
      .increment(prbs_error_event),
      .value    (prbs_error_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_pkt_in (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_PKT_IN]),
      .increment(pkt_in_event),
      .value    (pkt_in_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_pkt_out (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_PKT_OUT]),
      .increment(pkt_sent_event),
      .value    (pkt_out_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_xoff_time (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_XOFF_TIME]),
      .increment(xoff_wait),
      .value    (xoff_time_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_fifo_overflow (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_FIFO_OVERFLOW]),
      .increment(fifo_overflow_event),
      .value    (fifo_overflow_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_hop_kill (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_HOP_KILL]),
      .increment(hop_kill_event),
      .value    (hop_kill_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_lock_loss (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_LOCK_LOSS]),
      .increment(lock_lost_event),
      .value    (lock_loss_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_abort (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_ABORT]),
      .increment(abort_event),
      .value    (abort_count)
  );

  nbk_config_counter #(
      .WIDTH(NBK_REG_W)
  ) u_kchar_out (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear_reg[CLEAR_KCHAR_OUT]),
      .increment(kchar_sent_event),
      .value    (kchar_out_count)
  );

  // Read multiplexer
  always @* begin
    picked = {NBK_REG_W{1'b0}};
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_CODE_ERR]}} & code_error_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_DISP_ERR]}} & disp_error_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_CRC_ERR]}} & crc_error_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_FIELD_ERR]}} & field_error_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_PRBS_ERR]}} & prbs_error_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_PKT_IN]}} & pkt_in_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_PKT_OUT]}} & pkt_out_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_XOFF_TIME]}} & xoff_time_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_FIFO_OVERFLOW]}} & fifo_overflow_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_HOP_KILL]}} & hop_kill_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_LOCK_LOSS]}} & lock_loss_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_ABORT]}} & abort_count);
    picked = picked | ({NBK_REG_W{pick_reg[NBK_PREG_KCHAR_OUT]}} & kchar_out_count);
    if (pick_reg[NBK_PREG_DELAY]) begin
      picked[DELAY_W-1:0]     = picked[DELAY_W-1:0] | port_delay;
      picked[NBK_DELAY_STALE] = port_stale;
    end
    if (pick_reg[NBK_PREG_DRIFT]) begin
      picked[NBK_DRIFT_W-1:0] = picked[NBK_DRIFT_W-1:0] | port_drift;
    end
    if (pick_reg[NBK_PREG_FIFO_LEVEL]) begin
      picked[FIFO_LEVEL_W-1:0]            = picked[FIFO_LEVEL_W-1:0] | fifo_level;
      picked[CMDQ_LEVEL_LO+:CMDQ_LEVEL_W] = picked[CMDQ_LEVEL_LO+:CMDQ_LEVEL_W] | cmdq_level;
    end
  end

  always @(posedge clk) begin
    read_data_reg <= picked;
  end

  assign read_data = read_data_reg;

endmodule
