// Link receiver, one per port
//
// The pin is oversampled four times a bit through the synchronizer wrapper,
// the phase picker turns the samples into bits stamped with their arrival
// edge, and commas set the word alignment for the 8b10b decoder. Decoded
// characters go to the K-group extractor and the deframer in normal mode, back
// out to the transmitter in loopback mode, or to the PRBS checker, and only
// while the receiver is locked.
module nbk_link_rx (
    input  wire        clk,
    input  wire        rst,
    input  wire        link_rx,
    input  wire [15:0] res_time,
    input  wire [ 1:0] port_mode,
    input  wire [ 7:0] lock_errors,
    input  wire [15:0] lock_window,
    input  wire [ 7:0] lock_commas,
    output wire        m_sop_valid,
    output wire [ 1:0] m_sop_kind,
    output wire        m_pkt_valid,
    output wire [63:0] m_pkt_data,
    output wire [ 1:0] m_pkt_kind,
    output wire        m_pkt_crc_ok,
    output wire        m_pkt_abort,
    output wire        m_sop_lost,
    output wire        m_kg_valid,
    output wire [ 2:0] m_kg_type,
    output wire [15:0] m_kg_value,
    output wire [ 6:0] m_kg_id,
    output wire [15:0] m_kg_arrival,
    output wire [ 7:0] m_kg_drift,
    output wire        far_xoff,
    output wire        m_loop_valid,
    output wire [ 8:0] m_loop_char,
    output wire        locked,
    output wire [ 7:0] drift,
    output wire        code_error_event,
    output wire        disp_error_event,
    output wire        field_error_event,
    output wire        prbs_error_event,
    output wire        lock_lost_event,
    output wire        abort_event
);

  `include "nbk_defs.vh"

  wire        sample;
  wire        lock_lost;

  wire        bit_valid;
  wire        bit_value;
  wire [15:0] bit_arrival;
  wire [ 7:0] bit_drift;

  wire        char_valid;
  wire [ 9:0] char_code;
  wire [15:0] char_arrival;
  wire [ 7:0] char_drift;
  wire        char_comma;
  wire        char_realign;

  wire        dec_valid;
  wire [ 7:0] dec_data;
  wire        dec_k;
  wire        dec_code_error;
  wire        dec_disp_error;

  reg  [15:0] dec_arrival_reg;
  reg  [ 7:0] dec_drift_reg;
  reg         dec_comma_reg;
  reg         dec_realign_reg;
  reg         loop_valid_reg;
  reg  [ 8:0] loop_char_reg;
  reg         code_error_reg;
  reg         disp_error_reg;

  wire        pass_valid;
  wire        pass_k;
  wire [ 7:0] pass_data;
  wire        pass_code_error;

  wire        normal_mode = (port_mode == NBK_PORT_MODE_NORMAL);
  wire        loop_mode = (port_mode == NBK_PORT_MODE_LOOPBACK);
  wire        prbs_mode = (port_mode == NBK_PORT_MODE_PRBS);

  // Oversampling
  nbk_sync_2ff #(
      .WIDTH(1)
  ) u_sync (
      .clk     (clk),
      .async_in(link_rx),
      .sync_out(sample)
  );

  nbk_phase_picker u_picker (
      .clk        (clk),
      .rst        (rst),
      .sample     (sample),
      .restart    (lock_lost),
      .count_moves(locked),
      .res_time   (res_time),
      .bit_valid  (bit_valid),
      .bit_value  (bit_value),
      .bit_arrival(bit_arrival),
      .bit_drift  (bit_drift),
      .drift      (drift)
  );

  // Alignment and decode
  nbk_word_align u_align (
      .clk           (clk),
      .rst           (rst),
      .restart       (lock_lost),
      .s_bit_valid   (bit_valid),
      .s_bit_value   (bit_value),
      .s_bit_arrival (bit_arrival),
      .s_bit_drift   (bit_drift),
      .m_char_valid  (char_valid),
      .m_char_code   (char_code),
      .m_char_arrival(char_arrival),
      .m_char_drift  (char_drift),
      .m_char_comma  (char_comma),
      .m_char_realign(char_realign)
  );

  nbk_8b10b_dec u_decoder (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (char_valid),
      .s_code      (char_code),
      .s_resync    (char_realign),
      .m_valid     (dec_valid),
      .m_data      (dec_data),
      .m_k         (dec_k),
      .m_code_error(dec_code_error),
      .m_disp_error(dec_disp_error)
  );

  // Character tags alongside the decoder
  always @(posedge clk) begin
    if (rst) begin
      dec_arrival_reg <= 16'h0000;
      dec_drift_reg   <= 8'h00;
      dec_comma_reg   <= 1'b0;
      dec_realign_reg <= 1'b0;
    end else if (char_valid) begin
      dec_arrival_reg <= char_arrival;
      dec_drift_reg   <= char_drift;
      dec_comma_reg   <= char_comma;
      dec_realign_reg <= char_realign;
    end
  end

  nbk_link_lock u_lock (
      .clk           (clk),
      .rst           (rst),
      .lock_errors   (lock_errors),
      .lock_window   (lock_window),
      .lock_commas   (lock_commas),
      .s_char_valid  (dec_valid),
      .s_char_comma  (dec_comma_reg),
      .s_char_realign(dec_realign_reg),
      .s_code_error  (dec_code_error),
      .s_disp_error  (dec_disp_error),
      .locked        (locked),
      .lock_lost     (lock_lost)
  );

  // Normal mode
  nbk_kgroup_extract u_kgroup (
      .clk              (clk),
      .rst              (rst),
      .enable           (locked && normal_mode),
      .locked           (locked),
      .s_char_valid     (dec_valid),
      .s_char_k         (dec_k),
      .s_char_data      (dec_data),
      .s_char_code_error(dec_code_error),
      .s_char_arrival   (dec_arrival_reg),
      .s_char_drift     (dec_drift_reg),
      .m_kg_valid       (m_kg_valid),
      .m_kg_type        (m_kg_type),
      .m_kg_value       (m_kg_value),
      .m_kg_id          (m_kg_id),
      .m_kg_arrival     (m_kg_arrival),
      .m_kg_drift       (m_kg_drift),
      .field_error_event(field_error_event),
      .far_xoff         (far_xoff),
      .m_char_valid     (pass_valid),
      .m_char_k         (pass_k),
      .m_char_data      (pass_data),
      .m_char_code_error(pass_code_error)
  );

  nbk_deframer u_deframer (
      .clk              (clk),
      .rst              (rst),
      .enable           (locked && normal_mode),
      .s_char_valid     (pass_valid),
      .s_char_k         (pass_k),
      .s_char_data      (pass_data),
      .s_char_code_error(pass_code_error),
      .m_sop_valid      (m_sop_valid),
      .m_sop_kind       (m_sop_kind),
      .m_pkt_valid      (m_pkt_valid),
      .m_pkt_data       (m_pkt_data),
      .m_pkt_kind       (m_pkt_kind),
      .m_pkt_crc_ok     (m_pkt_crc_ok),
      .m_pkt_abort      (m_pkt_abort),
      .m_sop_lost       (m_sop_lost)
  );

  // Test modes
  nbk_prbs_check u_prbs_check (
      .clk              (clk),
      .rst              (rst),
      .enable           (locked && prbs_mode),
      .s_char_valid     (dec_valid),
      .s_char_k         (dec_k),
      .s_char_data      (dec_data),
      .s_char_code_error(dec_code_error),
      .prbs_error_event (prbs_error_event)
  );

  always @(posedge clk) begin
    if (rst) begin
      loop_valid_reg <= 1'b0;
      loop_char_reg  <= 9'h000;
      code_error_reg <= 1'b0;
      disp_error_reg <= 1'b0;
    end else begin
      loop_valid_reg <= dec_valid && locked && loop_mode && !dec_code_error;
      if (dec_valid) begin
        loop_char_reg <= {dec_k, dec_data};
      end
      code_error_reg <= dec_valid && dec_code_error;
      disp_error_reg <= dec_valid && dec_disp_error;
    end
  end

  assign m_loop_valid     = loop_valid_reg;
  assign m_loop_char      = loop_char_reg;
  assign code_error_event = code_error_reg;
  assign disp_error_event = disp_error_reg;
  assign lock_lost_event  = lock_lost;
  assign abort_event      = m_pkt_abort;

endmodule
