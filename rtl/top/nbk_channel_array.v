// The channel controllers, the cross trigger between them and the held
// injection stamp they share. A channel's cross trigger is the registered OR
// of the edges seen by the enabled channels in the cycle before, with that
// cycle's edge time and the smallest q of those edges. While the self source
// is on, a channel's own edge is left out, because the channel started from
// that edge itself.
module nbk_channel_array #(
    parameter integer NUM_CHANNELS = 64
) (
    clk,
    rst,
    clk_phase,
    disc,
    adc_start,
    adc_done,
    adc_code,
    ch_enable,
    src_self,
    src_cross,
    src_periodic,
    src_inject,
    inj_mask,
    inj_code,
    inj_fine,
    samples,
    holdoff,
    conv_timeout,
    horizon,
    edge_time,
    edge_epoch,
    edge_fine,
    force_fire,
    force_time,
    force_epoch,
    force_fine,
    inject_fire,
    inject_time,
    inject_epoch,
    inject_fine,
    m_head_valid,
    m_head_ready,
    m_head_data,
    hit_event,
    drop_event,
    timeout_event,
    late_done_event,
    run_saturated_event,
    fine_event,
    fine_event_q
);

  `include "nbk_defs.vh"

  input wire clk;
  input wire rst;

  // Front end
  input wire [NBK_CLK_PHASE_W-1:0] clk_phase;
  input wire [NUM_CHANNELS-1:0] disc;
  output wire [NUM_CHANNELS-1:0] adc_start;
  input wire [NUM_CHANNELS-1:0] adc_done;
  input wire [NUM_CHANNELS*NBK_CODE_W-1:0] adc_code;

  // Configuration
  input wire [NUM_CHANNELS-1:0] ch_enable;
  input wire src_self;
  input wire src_cross;
  input wire src_periodic;
  input wire src_inject;
  input wire [NUM_CHANNELS-1:0] inj_mask;
  input wire [NBK_CODE_W-1:0] inj_code;
  input wire [NBK_FINE_W-1:0] inj_fine;
  input wire [NBK_SAMPLE_W-1:0] samples;
  input wire [7:0] holdoff;
  input wire [7:0] conv_timeout;
  input wire [NBK_H_W-1:0] horizon;

  // Time, each copy with the fine-time mode in force in its cycle
  input wire [NBK_TIME_W-1:0] edge_time;
  input wire [NBK_EPOCH_W-1:0] edge_epoch;
  input wire edge_fine;
  input wire force_fire;
  input wire [NBK_TIME_W-1:0] force_time;
  input wire [NBK_EPOCH_W-1:0] force_epoch;
  input wire force_fine;
  input wire inject_fire;
  input wire [NBK_TIME_W-1:0] inject_time;
  input wire [NBK_EPOCH_W-1:0] inject_epoch;
  input wire inject_fine;

  // FIFO heads to the merge
  output wire [NUM_CHANNELS-1:0] m_head_valid;
  input wire [NUM_CHANNELS-1:0] m_head_ready;
  output wire [NUM_CHANNELS*NBK_ENT_FINE_W-1:0] m_head_data;

  // Events
  output wire [NUM_CHANNELS-1:0] hit_event;
  output wire [NUM_CHANNELS-1:0] drop_event;
  output wire [NUM_CHANNELS-1:0] timeout_event;
  output wire [NUM_CHANNELS-1:0] late_done_event;
  output wire [NUM_CHANNELS-1:0] run_saturated_event;
  output wire [NUM_CHANNELS-1:0] fine_event;
  output wire [NUM_CHANNELS*NBK_FINE_W-1:0] fine_event_q;

  wire    [           NUM_CHANNELS-1:0] edge_seen;
  wire    [NUM_CHANNELS*NBK_FINE_W-1:0] edge_q;
  wire    [           NUM_CHANNELS-1:0] channel_hit;
  wire    [           NUM_CHANNELS-1:0] channel_drop;
  wire    [           NUM_CHANNELS-1:0] channel_timeout;
  wire    [           NUM_CHANNELS-1:0] channel_late_done;
  wire    [           NUM_CHANNELS-1:0] channel_run_saturated;
  wire    [           NUM_CHANNELS-1:0] channel_fine;
  wire    [NUM_CHANNELS*NBK_FINE_W-1:0] channel_fine_q;
  reg     [           NUM_CHANNELS-1:0] hit_event_reg;
  reg     [           NUM_CHANNELS-1:0] drop_event_reg;
  reg     [           NUM_CHANNELS-1:0] timeout_event_reg;
  reg     [           NUM_CHANNELS-1:0] late_done_event_reg;
  reg     [           NUM_CHANNELS-1:0] run_saturated_event_reg;
  reg     [           NUM_CHANNELS-1:0] fine_event_reg;
  reg     [NUM_CHANNELS*NBK_FINE_W-1:0] fine_event_q_reg;
  reg     [           NUM_CHANNELS-1:0] cross_fire_reg;
  reg     [             NBK_TIME_W-1:0] cross_time_reg;
  reg     [            NBK_EPOCH_W-1:0] cross_epoch_reg;
  reg     [             NBK_FINE_W-1:0] cross_q_reg;
  reg                                   cross_fine_reg;

  // Cross trigger: any edge, a second edge below any edge, and an edge at
  // each q below 3. The q trees sit beside the edge trees and end in the
  // same flops, so the smallest q is that of the edges seen in this cycle
  // and the channels take it with the trigger in the next.
  reg                                   edge_any;
  reg                                   edge_two;
  reg     [                        2:0] edge_at_q;
  reg     [             NBK_FINE_W-1:0] edge_q_min;
  integer                               channel_index;

  always @* begin
    edge_any  = 1'b0;
    edge_two  = 1'b0;
    edge_at_q = 3'b000;
    for (channel_index = 0; channel_index < NUM_CHANNELS; channel_index = channel_index + 1) begin
      edge_two = edge_two || (edge_any && edge_seen[channel_index]);
      edge_any = edge_any || edge_seen[channel_index];
      edge_at_q = edge_at_q | ({3{edge_seen[channel_index]}} &
          {edge_q[NBK_FINE_W*channel_index+:NBK_FINE_W] == 2'd2,
           edge_q[NBK_FINE_W*channel_index+:NBK_FINE_W] == 2'd1,
           edge_q[NBK_FINE_W*channel_index+:NBK_FINE_W] == 2'd0});
    end
  end

  always @* begin
    if (edge_at_q[0] || !edge_any) begin
      edge_q_min = 2'd0;
    end else if (edge_at_q[1]) begin
      edge_q_min = 2'd1;
    end else if (edge_at_q[2]) begin
      edge_q_min = 2'd2;
    end else begin
      edge_q_min = 2'd3;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cross_fire_reg  <= {NUM_CHANNELS{1'b0}};
      cross_time_reg  <= {NBK_TIME_W{1'b0}};
      cross_epoch_reg <= {NBK_EPOCH_W{1'b0}};
      cross_q_reg     <= {NBK_FINE_W{1'b0}};
      cross_fine_reg  <= 1'b0;
    end else begin
      cross_fire_reg  <= {NUM_CHANNELS{edge_two || (edge_any && !src_self)}} |
          ({NUM_CHANNELS{edge_any}} & ~edge_seen);
      cross_time_reg <= edge_time;
      cross_epoch_reg <= edge_epoch;
      cross_q_reg <= edge_q_min;
      cross_fine_reg <= edge_fine;
    end
  end

  // Injection stamp, code and fine time, held for the channels from the
  // cycle after inject_fire until the next one. INJ_CODE.fine applies only
  // with fine time in force in the injection cycle.
  reg [ NBK_TIME_W-1:0] inject_time_reg;
  reg [NBK_EPOCH_W-1:0] inject_epoch_reg;
  reg [ NBK_CODE_W-1:0] inject_code_reg;
  reg                   inject_fine_reg;
  reg [ NBK_FINE_W-1:0] inject_q_reg;

  always @(posedge clk) begin
    if (rst) begin
      inject_time_reg  <= {NBK_TIME_W{1'b0}};
      inject_epoch_reg <= {NBK_EPOCH_W{1'b0}};
      inject_code_reg  <= {NBK_CODE_W{1'b0}};
      inject_fine_reg  <= 1'b0;
      inject_q_reg     <= {NBK_FINE_W{1'b0}};
    end else if (inject_fire) begin
      inject_time_reg  <= inject_time;
      inject_epoch_reg <= inject_epoch;
      inject_code_reg  <= inj_code;
      inject_fine_reg  <= inject_fine;
      inject_q_reg     <= inject_fine ? inj_fine : {NBK_FINE_W{1'b0}};
    end
  end

  // Channels
  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      nbk_channel u_channel (
          .clk                (clk),
          .rst                (rst),
          .clk_phase          (clk_phase),
          .disc               (disc[channel]),
          .adc_start          (adc_start[channel]),
          .adc_done           (adc_done[channel]),
          .adc_code           (adc_code[NBK_CODE_W*channel+:NBK_CODE_W]),
          .enable             (ch_enable[channel]),
          .src_self           (src_self),
          .src_cross          (src_cross),
          .src_periodic       (src_periodic),
          .inject_enable      (src_inject && inj_mask[channel]),
          .samples            (samples),
          .holdoff            (holdoff),
          .conv_timeout       (conv_timeout),
          .horizon            (horizon),
          .edge_time          (edge_time),
          .edge_epoch         (edge_epoch),
          .edge_fine          (edge_fine),
          .cross_fire         (cross_fire_reg[channel]),
          .cross_time         (cross_time_reg),
          .cross_epoch        (cross_epoch_reg),
          .cross_q            (cross_q_reg),
          .cross_fine         (cross_fine_reg),
          .force_fire         (force_fire),
          .force_time         (force_time),
          .force_epoch        (force_epoch),
          .force_fine         (force_fine),
          .inject_fire        (inject_fire),
          .inject_time        (inject_time_reg),
          .inject_epoch       (inject_epoch_reg),
          .inject_fine        (inject_fine_reg),
          .inject_code        (inject_code_reg),
          .inject_q           (inject_q_reg),
          .edge_seen          (edge_seen[channel]),
          .edge_q             (edge_q[NBK_FINE_W*channel+:NBK_FINE_W]),
          .m_head_valid       (m_head_valid[channel]),
          .m_head_ready       (m_head_ready[channel]),
          .m_head_data        (m_head_data[NBK_ENT_FINE_W*channel+:NBK_ENT_FINE_W]),
          .hit_event          (channel_hit[channel]),
          .drop_event         (channel_drop[channel]),
          .timeout_event      (channel_timeout[channel]),
          .late_done_event    (channel_late_done[channel]),
          .run_saturated_event(channel_run_saturated[channel]),
          .fine_event         (channel_fine[channel]),
          .fine_event_q       (channel_fine_q[NBK_FINE_W*channel+:NBK_FINE_W])
      );
    end
  endgenerate

  // Counter and error events leave through flops, a cycle after the channel
  // decides them, because the channel's logic from adc_done to an event
  // takes most of the period and the counters sit in other units.
  always @(posedge clk) begin
    if (rst) begin
      hit_event_reg           <= {NUM_CHANNELS{1'b0}};
      drop_event_reg          <= {NUM_CHANNELS{1'b0}};
      timeout_event_reg       <= {NUM_CHANNELS{1'b0}};
      late_done_event_reg     <= {NUM_CHANNELS{1'b0}};
      run_saturated_event_reg <= {NUM_CHANNELS{1'b0}};
      fine_event_reg          <= {NUM_CHANNELS{1'b0}};
      fine_event_q_reg        <= {(NUM_CHANNELS * NBK_FINE_W) {1'b0}};
    end else begin
      hit_event_reg           <= channel_hit;
      drop_event_reg          <= channel_drop;
      timeout_event_reg       <= channel_timeout;
      late_done_event_reg     <= channel_late_done;
      run_saturated_event_reg <= channel_run_saturated;
      fine_event_reg          <= channel_fine;
      fine_event_q_reg        <= channel_fine_q;
    end
  end

  assign hit_event           = hit_event_reg;
  assign drop_event          = drop_event_reg;
  assign timeout_event       = timeout_event_reg;
  assign late_done_event     = late_done_event_reg;
  assign run_saturated_event = run_saturated_event_reg;
  assign fine_event          = fine_event_reg;
  assign fine_event_q        = fine_event_q_reg;

endmodule
