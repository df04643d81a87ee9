// Assertions for nbk_timing, bound into every instance
module nbk_timing_checker (
    input logic        clk,
    input logic        rst,
    input logic [31:0] now,
    input logic [ 1:0] epoch,
    input logic [15:0] res_time,
    input logic [31:0] edge_time,
    input logic [ 1:0] edge_epoch,
    input logic        edge_fine,
    input logic        force_fire,
    input logic [31:0] force_time,
    input logic [ 1:0] force_epoch,
    input logic        force_fine,
    input logic        inject_fire,
    input logic [31:0] inject_time,
    input logic [ 1:0] inject_epoch,
    input logic        inject_fine,
    input logic [31:0] inj_time,
    input logic        mode_fine,
    input logic        fine_active,
    input logic        m_tmark_valid,
    input logic [31:0] m_tmark_stamp,
    input logic [ 1:0] m_tmark_epoch,
    input logic        m_smark_valid,
    input logic [ 1:0] m_smark_epoch,
    input logic        sync_load,
    input logic [31:0] sync_delta,
    input logic        sync_count_event,
    input logic        m_trig_valid,
    input logic [ 6:0] m_trig_id,
    input logic [71:0] port_delay,
    input logic [ 3:0] port_up,
    input logic [ 3:0] m_sync_valid,
    input logic [ 3:0] m_sync_ready,
    input logic [ 3:0] m_trig_req_valid,
    input logic [ 3:0] m_trig_req_ready,
    input logic [ 3:0] m_reply_valid,
    input logic [ 3:0] m_reply_ready,
    input logic [ 3:0] m_probe_valid,
    input logic [ 3:0] m_probe_ready,
    input logic [ 3:0] m_probe_all_valid,
    input logic [ 3:0] m_probe_all_ready
);

  // Nothing is checked before the first reset edge, because the state
  // before it is whatever power-up left
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  localparam int PORTS = 4;
  localparam int MARKER_SHIFT = 24;
  localparam int DELAY_STATUS_W = 18;

  // Counters
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) |-> res_time == $past(
      res_time
  ) + 16'd1)
  else $error("nbk_timing: residence counter did not count");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && !sync_load |-> now == $past(
      now
  ) + 32'd1 && epoch == $past(
      epoch
  ))
  else $error("nbk_timing: tile time moved without a sync");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && sync_load |-> now == $past(
      now
  ) + 32'd1 + sync_delta && epoch == $past(
      epoch
  ) + 2'd1)
  else $error("nbk_timing: sync load %h does not match delta %h", now, sync_delta);

  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst, 1
  ) && $past(
      !rst, 2
  ) |-> edge_time == $past(
      now, 2
  ) && edge_epoch == $past(
      epoch, 2
  ))
  else $error("nbk_timing: edge_time %h is not the tile time two cycles back", edge_time);

  // Fine time in force, taken at the load from MODE.fine three cycles before
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && !sync_load |-> fine_active == $past(
      fine_active
  ))
  else $error("nbk_timing: fine_active changed without a sync load");

  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst, 1
  ) && $past(
      !rst, 2
  ) && $past(
      !rst, 3
  ) && sync_load |-> fine_active == $past(
      mode_fine, 3
  ))
  else
    $error(
        "nbk_timing: fine_active %b at the load, MODE.fine was %b three cycles before",
        fine_active,
        $past(
            mode_fine, 3
        )
    );

  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst, 1
  ) && $past(
      !rst, 2
  ) |-> edge_fine == $past(
      fine_active, 2
  ))
  else $error("nbk_timing: edge_fine %b is not fine_active two cycles back", edge_fine);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      force_fine == fine_active && inject_fine == fine_active)
  else $error("nbk_timing: periodic or injection fine bit differs from fine_active");

  // Markers
  assert property (@(posedge clk) disable iff (rst || !reset_seen) now[MARKER_SHIFT-1:0] == '0 |-> m_tmark_valid)
  else $error("nbk_timing: no time marker at %h", now);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_tmark_valid |-> m_tmark_stamp[MARKER_SHIFT-1:0] == '0 &&
          m_tmark_stamp[31:MARKER_SHIFT] == now[31:MARKER_SHIFT] && m_tmark_epoch == epoch)
  else $error("nbk_timing: time marker stamp %h at %h", m_tmark_stamp, now);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_tmark_valid && !(now[MARKER_SHIFT-1:0] == '0) |-> sync_load)
  else $error("nbk_timing: time marker off a block boundary without a sync");

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_smark_valid == sync_load && sync_count_event == sync_load &&
          (!m_smark_valid || m_smark_epoch == epoch))
  else $error("nbk_timing: sync marker and sync load disagree");

  // Periodic and injection
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      force_fire |-> force_time == now && force_epoch == epoch)
  else $error("nbk_timing: periodic trigger time %h at %h", force_time, now);

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      inject_fire |-> inject_time == now && inject_epoch == epoch && now == $past(
      inj_time
  ))
  else $error("nbk_timing: injection at %h", now);

  // Triggers are new
  logic       trig_seen;
  logic [6:0] trig_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      trig_seen <= 1'b0;
      trig_last <= '0;
    end else if (m_trig_valid) begin
      trig_seen <= 1'b1;
      trig_last <= m_trig_id;
    end
  end

  wire [6:0] trig_ahead = m_trig_id - trig_last;

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_trig_valid && trig_seen |-> trig_ahead != '0 && !trig_ahead[6])
  else $error("nbk_timing: trigger %0d is not new after %0d", m_trig_id, trig_last);

  // Per port
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
        !rst
    ) && $past(
        port_delay[p*DELAY_STATUS_W+DELAY_STATUS_W-1]
    ) |-> port_delay[p*DELAY_STATUS_W+DELAY_STATUS_W-1])
    else $error("nbk_timing: port %0d delay lost its valid bit", p);

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_sync_valid[p] && !m_sync_ready[p] && port_up[p] |=> m_sync_valid[p])
    else $error("nbk_timing: SYNC request to port %0d dropped", p);

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_trig_req_valid[p] && !m_trig_req_ready[p] && port_up[p] |=> m_trig_req_valid[p])
    else $error("nbk_timing: TRIG request to port %0d dropped", p);

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_reply_valid[p] && !m_reply_ready[p] && port_up[p] |=> m_reply_valid[p])
    else $error("nbk_timing: reply request to port %0d dropped", p);

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_probe_valid[p] && !m_probe_ready[p] && port_up[p] |=> m_probe_valid[p])
    else $error("nbk_timing: probe request to port %0d dropped", p);

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_probe_all_valid[p] && !m_probe_all_ready[p] && port_up[p] |=> m_probe_all_valid[p])
    else $error("nbk_timing: PROBE_ALL request to port %0d dropped", p);

    assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
        !rst
    ) && (m_sync_valid[p] || m_trig_req_valid[p] || m_reply_valid[p] || m_probe_valid[p] ||
          m_probe_all_valid[p]) |-> $past(
        port_up[p]
    ))
    else $error("nbk_timing: request to port %0d while it was down", p);
  end

endmodule

bind nbk_timing nbk_timing_checker u_timing_checker (
    .clk              (clk),
    .rst              (rst),
    .now              (now),
    .epoch            (epoch),
    .res_time         (res_time),
    .edge_time        (edge_time),
    .edge_epoch       (edge_epoch),
    .edge_fine        (edge_fine),
    .force_fire       (force_fire),
    .force_time       (force_time),
    .force_epoch      (force_epoch),
    .force_fine       (force_fine),
    .inject_fire      (inject_fire),
    .inject_time      (inject_time),
    .inject_epoch     (inject_epoch),
    .inject_fine      (inject_fine),
    .inj_time         (inj_time),
    .mode_fine        (mode_fine),
    .fine_active      (fine_active),
    .m_tmark_valid    (m_tmark_valid),
    .m_tmark_stamp    (m_tmark_stamp),
    .m_tmark_epoch    (m_tmark_epoch),
    .m_smark_valid    (m_smark_valid),
    .m_smark_epoch    (m_smark_epoch),
    .sync_load        (sync_load),
    .sync_delta       (sync_delta),
    .sync_count_event (sync_count_event),
    .m_trig_valid     (m_trig_valid),
    .m_trig_id        (m_trig_id),
    .port_delay       (port_delay),
    .port_up          (port_up),
    .m_sync_valid     (m_sync_valid),
    .m_sync_ready     (m_sync_ready),
    .m_trig_req_valid (m_trig_req_valid),
    .m_trig_req_ready (m_trig_req_ready),
    .m_reply_valid    (m_reply_valid),
    .m_reply_ready    (m_reply_ready),
    .m_probe_valid    (m_probe_valid),
    .m_probe_ready    (m_probe_ready),
    .m_probe_all_valid(m_probe_all_valid),
    .m_probe_all_ready(m_probe_all_ready)
);
