// Link transmitter, one per port
//
// At every character boundary one character is chosen by the fixed priority
// (field characters of a started group, SYNC, TRIG, XON/XOFF, PROBE_REPLY,
// PROBE, PROBE_ALL, packet character, new packet, IDLE), encoded and loaded
// into a serializer that moves link_tx every four cycles, on a grid taken from
// the residence counter so that only the chip reset places it. A field group
// takes its request in the cycle that ends with the K-character's commit edge
// and computes the field from the residence counter in the next cycle, 40
// cycles before d0 is due. Loopback and PRBS modes replace the normal choice
// between packets and groups, and take effect only outside them.
module nbk_link_tx #(
    parameter integer LOOP_DEPTH = 4
) (
    input  wire        clk,
    input  wire        rst,
    output wire        link_tx,
    input  wire [15:0] res_time,
    input  wire [ 1:0] port_mode,
    input  wire        s_pkt_valid,
    output wire        s_pkt_ready,
    input  wire [63:0] s_pkt_data,
    input  wire [ 1:0] s_pkt_kind,
    input  wire        s_pkt_pending,
    input  wire        far_xoff,
    input  wire        local_xoff,
    input  wire        local_resend,
    input  wire        s_sync_valid,
    output wire        s_sync_ready,
    input  wire [15:0] s_sync_age,
    input  wire [15:0] s_sync_arrival,
    input  wire [ 6:0] s_sync_id,
    input  wire        s_trig_valid,
    output wire        s_trig_ready,
    input  wire [15:0] s_trig_age,
    input  wire [15:0] s_trig_arrival,
    input  wire [ 6:0] s_trig_id,
    input  wire        s_reply_valid,
    output wire        s_reply_ready,
    input  wire [15:0] s_reply_arrival,
    input  wire [ 6:0] s_reply_drift,
    input  wire        s_probe_valid,
    output wire        s_probe_ready,
    input  wire        s_probe_all_valid,
    output wire        s_probe_all_ready,
    output wire        probe_commit_valid,
    output wire [15:0] probe_commit_time,
    input  wire        s_loop_valid,
    input  wire [ 8:0] s_loop_char,
    output wire        pkt_sent_event,
    output wire        kchar_sent_event,
    output wire        xoff_wait
);

  `include "nbk_defs.vh"

  localparam [1:0] LOAD_PHASE = 2'd0;
  localparam [3:0] LAST_BIT = NBK_BITS_PER_CHAR[3:0] - 4'd1;
  localparam [2:0] LAST_PACKET_CHAR = NBK_CHARS_PER_PACKET[2:0] - 3'd2;
  localparam [1:0] LAST_FIELD_CHAR = NBK_FIELD_CHARS[1:0] - 2'd1;
  localparam [1:0] FIELD_D2 = 2'd2;
  localparam [6:0] FC_REFRESH_LAST = NBK_FC_REFRESH_CHARS[6:0] - 7'd1;
  localparam [6:0] PRBS_SEED = 7'h7F;
  localparam [3:0] PRBS_IDLE_SLOT = 4'd0;
  localparam integer LOOP_COUNT_W = $clog2(LOOP_DEPTH + 1);

  // Serializer
  reg [3:0] bit_count_reg;
  reg [8:0] shift_reg;
  reg link_tx_reg;
  reg rd_reg;

  // Effective mode, changed only outside packets and groups
  reg [NBK_PORT_MODE_W-1:0] mode_reg;

  // Field group
  reg group_open_reg;
  reg [1:0] group_index_reg;
  reg [2:0] group_type_reg;
  reg [7:0] group_k_reg;
  reg [15:0] group_age_reg;
  reg [15:0] group_arrival_reg;
  reg [6:0] group_id_reg;
  reg [15:0] group_commit_reg;
  reg group_compute_reg;
  reg [15:0] group_value_reg;
  reg [7:0] group_d2_reg;
  reg [7:0] group_crc_reg;

  // Packets
  reg packet_open_reg;
  reg packet_on_line_reg;
  reg out_of_reset_reg;
  reg [2:0] packet_count_reg;
  reg [NBK_PACKET_W-1:0] packet_data_reg;

  // Flow control
  reg fc_state_reg;
  reg fc_resend_reg;
  reg [6:0] fc_count_reg;

  // PRBS
  reg [6:0] prbs_state_reg;
  reg [3:0] prbs_slot_reg;

  // Status
  reg probe_commit_valid_reg;
  reg [15:0] probe_commit_time_reg;
  reg pkt_sent_reg;
  reg kchar_sent_reg;

  // Choice at the boundary
  reg [NBK_PORT_MODE_W-1:0] mode_now;
  reg pick_field;
  reg pick_sync;
  reg pick_trig;
  reg pick_fc;
  reg pick_reply;
  reg pick_probe;
  reg pick_probe_all;
  reg pick_packet;
  reg pick_sop;
  reg sop_open;
  reg pick_loop;
  reg pick_prbs;
  reg char_k;
  reg [7:0] char_data;
  reg [15:0] field_value;
  reg [16:0] age_sum;

  wire [9:0] char_code;
  wire rd_next;
  wire [7:0] prbs_data;
  wire [6:0] prbs_state_next;
  wire [7:0] field_crc;
  wire loop_head_valid;
  wire [8:0] loop_head;
  wire loop_space;

  // The loopback buffer level is read only by the checker
  // verilator lint_off UNUSEDSIGNAL
  wire [LOOP_COUNT_W-1:0] loop_count;
  // verilator lint_on UNUSEDSIGNAL

  // A bit starts at the edge that ends a cycle with res_time at 0 modulo 4.
  // The residence counter is cleared only by the chip reset, so a soft link
  // reset or a mode change leaves this grid where it was.
  wire bit_load = (res_time[1:0] == LOAD_PHASE);
  wire boundary = bit_load && (bit_count_reg == LAST_BIT);
  wire [15:0] commit_time = res_time + 16'd1;
  wire test_mode = (mode_reg != NBK_PORT_MODE_NORMAL);
  wire drop_requests = rst || test_mode;
  wire fc_due = (local_xoff != fc_state_reg) || fc_resend_reg || (fc_count_reg == FC_REFRESH_LAST);
  wire starts_group = pick_sync || pick_trig || pick_reply;

  // Character choice
  always @* begin
    mode_now = mode_reg;
    if (!group_open_reg && !packet_open_reg) begin
      if (port_mode == NBK_PORT_MODE_LOOPBACK || port_mode == NBK_PORT_MODE_PRBS) begin
        mode_now = port_mode;
      end else begin
        mode_now = NBK_PORT_MODE_NORMAL;
      end
    end

    pick_field     = 1'b0;
    pick_sync      = 1'b0;
    pick_trig      = 1'b0;
    pick_fc        = 1'b0;
    pick_reply     = 1'b0;
    pick_probe     = 1'b0;
    pick_probe_all = 1'b0;
    pick_packet    = 1'b0;
    pick_sop       = 1'b0;
    sop_open       = 1'b0;
    pick_loop      = 1'b0;
    pick_prbs      = 1'b0;
    char_k         = 1'b1;
    char_data      = NBK_K_IDLE;

    if (!out_of_reset_reg) begin
      char_data = NBK_K_IDLE;
    end else if (mode_now == NBK_PORT_MODE_NORMAL) begin
      if (group_open_reg) begin
        pick_field = 1'b1;
        char_k     = 1'b0;
        case (group_index_reg)
          2'd0:    char_data = group_value_reg[7:0];
          2'd1:    char_data = group_value_reg[15:8];
          2'd2:    char_data = {local_xoff, group_id_reg};
          default: char_data = group_crc_reg;
        endcase
      end else if (s_sync_valid) begin
        pick_sync = 1'b1;
        char_data = NBK_K_SYNC;
      end else if (s_trig_valid) begin
        pick_trig = 1'b1;
        char_data = NBK_K_TRIG;
      end else if (fc_due) begin
        pick_fc   = 1'b1;
        char_data = local_xoff ? NBK_K_XOFF : NBK_K_XON;
      end else if (s_reply_valid) begin
        pick_reply = 1'b1;
        char_data  = NBK_K_PROBE_REPLY;
      end else if (s_probe_valid) begin
        pick_probe = 1'b1;
        char_data  = NBK_K_PROBE;
      end else if (s_probe_all_valid) begin
        pick_probe_all = 1'b1;
        char_data      = NBK_K_PROBE_ALL;
      end else if (packet_open_reg) begin
        pick_packet = 1'b1;
        char_k      = 1'b0;
        char_data   = packet_data_reg[NBK_PACKET_W-1-:8];
      end else if (!far_xoff) begin
        sop_open = 1'b1;
        if (s_pkt_valid) begin
          pick_sop = 1'b1;
          case (s_pkt_kind)
            NBK_KIND_HIT: char_data = NBK_K_SOP_HIT;
            NBK_KIND_TAG: char_data = NBK_K_SOP_TAG;
            default:      char_data = NBK_K_SOP_CTRL;
          endcase
        end
      end
    end else if (mode_now == NBK_PORT_MODE_LOOPBACK) begin
      if (loop_head_valid) begin
        pick_loop = 1'b1;
        char_k    = loop_head[8];
        char_data = loop_head[7:0];
      end
    end else if (mode_reg == NBK_PORT_MODE_PRBS && prbs_slot_reg != PRBS_IDLE_SLOT) begin
      pick_prbs = 1'b1;
      char_k    = 1'b0;
      char_data = prbs_data;
    end
  end

  nbk_8b10b_enc u_encoder (
      .data  (char_data),
      .k     (char_k),
      .rd_in (rd_reg),
      .code  (char_code),
      .rd_out(rd_next)
  );

  // Serializer
  always @(posedge clk) begin
    if (rst) begin
      bit_count_reg <= LAST_BIT;
      shift_reg     <= 9'h000;
      link_tx_reg   <= 1'b0;
      rd_reg        <= 1'b0;
    end else begin
      if (bit_load) begin
        if (bit_count_reg == LAST_BIT) begin
          bit_count_reg <= 4'd0;
          link_tx_reg   <= char_code[9];
          shift_reg     <= char_code[8:0];
          rd_reg        <= rd_next;
        end else begin
          bit_count_reg <= bit_count_reg + 4'd1;
          link_tx_reg   <= shift_reg[8];
          shift_reg     <= {shift_reg[7:0], 1'b0};
        end
      end
    end
  end

  // Mode
  always @(posedge clk) begin
    if (rst) begin
      mode_reg       <= NBK_PORT_MODE_NORMAL;
      prbs_state_reg <= PRBS_SEED;
      prbs_slot_reg  <= PRBS_IDLE_SLOT;
    end else if (boundary) begin
      mode_reg <= mode_now;
      if (mode_now != NBK_PORT_MODE_PRBS || mode_reg != NBK_PORT_MODE_PRBS) begin
        prbs_state_reg <= PRBS_SEED;
        prbs_slot_reg  <= (mode_now == NBK_PORT_MODE_PRBS) ? PRBS_IDLE_SLOT + 4'd1 : PRBS_IDLE_SLOT;
      end else begin
        prbs_slot_reg <= prbs_slot_reg + 4'd1;
        if (pick_prbs) begin
          prbs_state_reg <= prbs_state_next;
        end
      end
    end
  end

  nbk_prbs7 u_prbs (
      .state     (prbs_state_reg),
      .data      (prbs_data),
      .state_next(prbs_state_next)
  );

  // Field group
  always @* begin
    age_sum = {1'b0, group_age_reg} + {1'b0, group_commit_reg - group_arrival_reg};
    if (group_type_reg == NBK_KGROUP_PROBE_REPLY) begin
      field_value = group_commit_reg - group_arrival_reg;
    end else if (age_sum[16]) begin
      field_value = NBK_AGE_MAX;
    end else begin
      field_value = age_sum[15:0];
    end
  end

  nbk_crc8 #(
      .DATA_W(32)
  ) u_field_crc (
      .data({group_k_reg, group_value_reg[7:0], group_value_reg[15:8], group_d2_reg}),
      .crc (field_crc)
  );

  always @(posedge clk) begin
    if (rst) begin
      group_open_reg    <= 1'b0;
      group_index_reg   <= 2'd0;
      group_type_reg    <= NBK_KGROUP_SYNC;
      group_k_reg       <= 8'h00;
      group_age_reg     <= 16'h0000;
      group_arrival_reg <= 16'h0000;
      group_id_reg      <= 7'h00;
      group_commit_reg  <= 16'h0000;
      group_compute_reg <= 1'b0;
      group_value_reg   <= 16'h0000;
      group_d2_reg      <= 8'h00;
      group_crc_reg     <= 8'h00;
    end else begin
      group_compute_reg <= 1'b0;
      group_crc_reg     <= field_crc;

      if (boundary && starts_group) begin
        group_open_reg    <= 1'b1;
        group_index_reg   <= 2'd0;
        group_k_reg       <= char_data;
        group_commit_reg  <= commit_time;
        group_compute_reg <= 1'b1;
        if (pick_sync) begin
          group_type_reg    <= NBK_KGROUP_SYNC;
          group_age_reg     <= s_sync_age;
          group_arrival_reg <= s_sync_arrival;
          group_id_reg      <= s_sync_id;
        end else if (pick_trig) begin
          group_type_reg    <= NBK_KGROUP_TRIG;
          group_age_reg     <= s_trig_age;
          group_arrival_reg <= s_trig_arrival;
          group_id_reg      <= s_trig_id;
        end else begin
          group_type_reg    <= NBK_KGROUP_PROBE_REPLY;
          group_age_reg     <= 16'h0000;
          group_arrival_reg <= s_reply_arrival;
          group_id_reg      <= s_reply_drift;
        end
      end

      if (group_compute_reg) begin
        group_value_reg <= field_value;
      end

      if (boundary && pick_field) begin
        group_index_reg <= group_index_reg + 2'd1;
        if (group_index_reg == FIELD_D2) begin
          group_d2_reg <= char_data;
        end
        if (group_index_reg == LAST_FIELD_CHAR) begin
          group_open_reg <= 1'b0;
        end
      end
    end
  end

  // Packets
  always @(posedge clk) begin
    if (rst) begin
      packet_open_reg    <= 1'b0;
      packet_on_line_reg <= 1'b0;
      out_of_reset_reg   <= 1'b0;
      packet_count_reg   <= 3'd0;
      packet_data_reg    <= {NBK_PACKET_W{1'b0}};
    end else begin
      // The first boundary can come up to four cycles after the release, and
      // the choice is IDLE until it has passed
      if (boundary) begin
        out_of_reset_reg <= 1'b1;
      end

      // The last data character is still on the line after the packet closes
      if (boundary) begin
        packet_on_line_reg <= pick_sop || pick_packet;
      end

      // A packet is taken only in the cycle its start-of-packet is chosen,
      // so the router can still move it until it is on the line
      if (boundary && pick_sop) begin
        packet_open_reg  <= 1'b1;
        packet_count_reg <= 3'd0;
        packet_data_reg  <= s_pkt_data;
      end

      if (boundary && pick_packet) begin
        packet_count_reg <= packet_count_reg + 3'd1;
        packet_data_reg  <= {packet_data_reg[NBK_PACKET_W-9:0], 8'h00};
        if (packet_count_reg == LAST_PACKET_CHAR) begin
          packet_open_reg <= 1'b0;
        end
      end
    end
  end

  // Flow control
  always @(posedge clk) begin
    if (rst) begin
      fc_state_reg  <= 1'b0;
      fc_resend_reg <= 1'b0;
      fc_count_reg  <= 7'd0;
    end else begin
      if (boundary && pick_fc) begin
        fc_state_reg  <= local_xoff;
        fc_resend_reg <= 1'b0;
        fc_count_reg  <= 7'd0;
      end else begin
        if (local_resend) begin
          fc_resend_reg <= 1'b1;
        end
        if (boundary && fc_count_reg != FC_REFRESH_LAST) begin
          fc_count_reg <= fc_count_reg + 7'd1;
        end
      end
    end
  end

  // Loopback characters, dropped when the buffer is full
  nbk_fifo #(
      .WIDTH(9),
      .DEPTH(LOOP_DEPTH)
  ) u_loop_fifo (
      .clk    (clk),
      .rst    (rst),
      .clear  (mode_now != NBK_PORT_MODE_LOOPBACK),
      .s_valid(s_loop_valid && loop_space && mode_now == NBK_PORT_MODE_LOOPBACK),
      .s_ready(loop_space),
      .s_data (s_loop_char),
      .m_valid(loop_head_valid),
      .m_ready(boundary && pick_loop),
      .m_data (loop_head),
      .count  (loop_count)
  );

  // Status
  always @(posedge clk) begin
    if (rst) begin
      probe_commit_valid_reg <= 1'b0;
      probe_commit_time_reg  <= 16'h0000;
      pkt_sent_reg           <= 1'b0;
      kchar_sent_reg         <= 1'b0;
    end else begin
      probe_commit_valid_reg <= boundary && pick_probe;
      if (boundary && pick_probe) begin
        probe_commit_time_reg <= commit_time;
      end
      pkt_sent_reg <= boundary && pick_packet && (packet_count_reg == LAST_PACKET_CHAR);
      kchar_sent_reg <= boundary && char_k && (char_data != NBK_K_IDLE) &&
          (char_data != NBK_K_SOP_CTRL) && (char_data != NBK_K_SOP_HIT) &&
          (char_data != NBK_K_SOP_TAG);
    end
  end

  assign link_tx = link_tx_reg;
  assign s_pkt_ready = !rst && boundary && sop_open;
  assign s_sync_ready = drop_requests || (boundary && pick_sync);
  assign s_trig_ready = drop_requests || (boundary && pick_trig);
  assign s_reply_ready = drop_requests || (boundary && pick_reply);
  assign s_probe_ready = drop_requests || (boundary && pick_probe);
  assign s_probe_all_ready = drop_requests || (boundary && pick_probe_all);
  assign probe_commit_valid = probe_commit_valid_reg;
  assign probe_commit_time = probe_commit_time_reg;
  assign pkt_sent_event = pkt_sent_reg;
  assign kchar_sent_event = kchar_sent_reg;
  assign xoff_wait = s_pkt_pending && far_xoff && !packet_open_reg && !packet_on_line_reg && !test_mode;

endmodule
