// K-group extraction
//
// Field groups (SYNC, TRIG, PROBE_REPLY) collect their four field characters
// and are reported once d3 matches the CRC-8 of {K, d0, d1, d2}. A K-character
// or a code error inside the field drops the group as a field error, and the
// K-character is then handled as if no group had been open. PROBE, PROBE_ALL,
// XON and XOFF are taken at once. Every other character is passed on to the
// deframer, so groups never reach a packet.
module nbk_kgroup_extract (
    input  wire        clk,
    input  wire        rst,
    input  wire        enable,
    input  wire        locked,
    input  wire        s_char_valid,
    input  wire        s_char_k,
    input  wire [ 7:0] s_char_data,
    input  wire        s_char_code_error,
    input  wire [15:0] s_char_arrival,
    input  wire [ 7:0] s_char_drift,
    output wire        m_kg_valid,
    output wire [ 2:0] m_kg_type,
    output wire [15:0] m_kg_value,
    output wire [ 6:0] m_kg_id,
    output wire [15:0] m_kg_arrival,
    output wire [ 7:0] m_kg_drift,
    output wire        field_error_event,
    output wire        far_xoff,
    output wire        m_char_valid,
    output wire        m_char_k,
    output wire [ 7:0] m_char_data,
    output wire        m_char_code_error
);

  `include "nbk_defs.vh"

  localparam [1:0] FIELD_D3 = 2'd3;
  localparam integer FLOW_BIT = 7;

  reg field_open_reg;
  reg [1:0] field_count_reg;
  reg [7:0] field_k_reg;
  reg [2:0] field_type_reg;
  reg [7:0] field_d0_reg;
  reg [7:0] field_d1_reg;
  reg [7:0] field_d2_reg;
  reg [15:0] field_arrival_reg;
  reg [7:0] field_drift_reg;

  reg kg_valid_reg;
  reg [2:0] kg_type_reg;
  reg [15:0] kg_value_reg;
  reg [6:0] kg_id_reg;
  reg [15:0] kg_arrival_reg;
  reg [7:0] kg_drift_reg;
  reg field_error_reg;
  reg far_xoff_reg;
  reg pass_valid_reg;
  reg pass_k_reg;
  reg [7:0] pass_data_reg;
  reg pass_code_error_reg;

  wire [7:0] field_crc;

  wire take = enable && s_char_valid;
  wire is_sync = s_char_k && (s_char_data == NBK_K_SYNC);
  wire is_trig = s_char_k && (s_char_data == NBK_K_TRIG);
  wire is_reply = s_char_k && (s_char_data == NBK_K_PROBE_REPLY);
  wire is_probe = s_char_k && (s_char_data == NBK_K_PROBE);
  wire is_probe_all = s_char_k && (s_char_data == NBK_K_PROBE_ALL);
  wire is_xon = s_char_k && (s_char_data == NBK_K_XON);
  wire is_xoff = s_char_k && (s_char_data == NBK_K_XOFF);
  wire opens_field = is_sync || is_trig || is_reply;

  // A field character in an open group, or a character that cuts it
  wire field_char = field_open_reg && !s_char_k && !s_char_code_error;
  wire field_cut = field_open_reg && (s_char_k || s_char_code_error);
  wire field_done = field_char && (field_count_reg == FIELD_D3);
  wire field_good = field_done && (s_char_data == field_crc);

  // Characters left for this stage when no group is open
  wire free_char = !field_open_reg || s_char_k;
  wire        consumed = field_char || (field_open_reg && s_char_code_error) ||
      (free_char && (opens_field || is_probe || is_probe_all || is_xon || is_xoff));

  nbk_crc8 #(
      .DATA_W(32)
  ) u_field_crc (
      .data({field_k_reg, field_d0_reg, field_d1_reg, field_d2_reg}),
      .crc (field_crc)
  );

  // Open group
  always @(posedge clk) begin
    if (rst) begin
      field_open_reg    <= 1'b0;
      field_count_reg   <= 2'd0;
      field_k_reg       <= 8'h00;
      field_type_reg    <= NBK_KGROUP_SYNC;
      field_d0_reg      <= 8'h00;
      field_d1_reg      <= 8'h00;
      field_d2_reg      <= 8'h00;
      field_arrival_reg <= 16'h0000;
      field_drift_reg   <= 8'h00;
    end else if (!enable) begin
      field_open_reg <= 1'b0;
    end else if (s_char_valid) begin
      if (field_char) begin
        field_count_reg <= field_count_reg + 2'd1;
        case (field_count_reg)
          2'd0:    field_d0_reg <= s_char_data;
          2'd1:    field_d1_reg <= s_char_data;
          2'd2:    field_d2_reg <= s_char_data;
          default: field_open_reg <= 1'b0;
        endcase
      end else if (field_cut && !s_char_k) begin
        field_open_reg <= 1'b0;
      end else if (free_char) begin
        field_open_reg <= opens_field;
        if (opens_field) begin
          field_count_reg   <= 2'd0;
          field_k_reg       <= s_char_data;
          field_arrival_reg <= s_char_arrival;
          field_drift_reg   <= s_char_drift;
          if (is_sync) begin
            field_type_reg <= NBK_KGROUP_SYNC;
          end else if (is_trig) begin
            field_type_reg <= NBK_KGROUP_TRIG;
          end else begin
            field_type_reg <= NBK_KGROUP_PROBE_REPLY;
          end
        end
      end
    end
  end

  // Reports and flow-control state
  always @(posedge clk) begin
    if (rst) begin
      kg_valid_reg    <= 1'b0;
      kg_type_reg     <= NBK_KGROUP_SYNC;
      kg_value_reg    <= 16'h0000;
      kg_id_reg       <= 7'h00;
      kg_arrival_reg  <= 16'h0000;
      kg_drift_reg    <= 8'h00;
      field_error_reg <= 1'b0;
      far_xoff_reg    <= 1'b0;
    end else begin
      kg_valid_reg    <= 1'b0;
      field_error_reg <= take && (field_cut || (field_done && !field_good));
      if (take && field_good) begin
        kg_valid_reg   <= 1'b1;
        kg_type_reg    <= field_type_reg;
        kg_value_reg   <= {field_d1_reg, field_d0_reg};
        kg_id_reg      <= field_d2_reg[NBK_FIELD_ID_W-1:0];
        kg_arrival_reg <= field_arrival_reg;
        kg_drift_reg   <= field_drift_reg;
        far_xoff_reg   <= field_d2_reg[FLOW_BIT];
      end else if (take && free_char && (is_probe || is_probe_all)) begin
        kg_valid_reg   <= 1'b1;
        kg_type_reg    <= is_probe ? NBK_KGROUP_PROBE : NBK_KGROUP_PROBE_ALL;
        kg_value_reg   <= 16'h0000;
        kg_id_reg      <= 7'h00;
        kg_arrival_reg <= s_char_arrival;
        kg_drift_reg   <= s_char_drift;
      end else if (take && free_char && (is_xon || is_xoff)) begin
        far_xoff_reg <= is_xoff;
      end

      // An unlocked line can no longer refresh the far-end state, so it
      // returns to XON rather than stranding the transmitter behind a stale XOFF
      if (!locked) begin
        far_xoff_reg <= 1'b0;
      end
    end
  end

  // Characters for the deframer
  always @(posedge clk) begin
    if (rst) begin
      pass_valid_reg      <= 1'b0;
      pass_k_reg          <= 1'b0;
      pass_data_reg       <= 8'h00;
      pass_code_error_reg <= 1'b0;
    end else begin
      pass_valid_reg <= take && !consumed;
      if (take) begin
        pass_k_reg          <= s_char_k;
        pass_data_reg       <= s_char_data;
        pass_code_error_reg <= s_char_code_error;
      end
    end
  end

  assign m_kg_valid        = kg_valid_reg;
  assign m_kg_type         = kg_type_reg;
  assign m_kg_value        = kg_value_reg;
  assign m_kg_id           = kg_id_reg;
  assign m_kg_arrival      = kg_arrival_reg;
  assign m_kg_drift        = kg_drift_reg;
  assign field_error_event = field_error_reg;
  assign far_xoff          = far_xoff_reg;
  assign m_char_valid      = pass_valid_reg;
  assign m_char_k          = pass_k_reg;
  assign m_char_data       = pass_data_reg;
  assign m_char_code_error = pass_code_error_reg;

endmodule
